// ============================================================================
// kkp_ldpc_out.v : extrinsic LLRs, descrambler and CRC check
// ============================================================================

module kkp_ldpc_out #(
    parameter integer Z     = 384,
    parameter integer APP_W = 8,
    parameter integer CH_W  = 6,
    parameter integer COL_W = 7
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               dc_kill,
    input  wire               dc_init,
    input  wire [       31:0] dc_lba,
    input  wire [        2:0] dc_shift,
    // Unrotated APP and channel LLRs, stage 3
    input  wire               dc_vld_s3,
    input  wire [  COL_W-1:0] dc_col_s3,
    input  wire [Z*APP_W-1:0] dc_app_s3,
    input  wire [ Z*CH_W-1:0] dc_ch_s3,
    // Results, stage 4
    output reg                dc_vld_s4,
    output reg  [  COL_W-1:0] dc_col_s4,
    output reg  [ Z*CH_W-1:0] dc_ext_s4,
    output reg  [      Z-1:0] dc_info_s4,
    output reg                dc_crc_ok
);

  /* verilator lint_off UNUSEDPARAM */  // shared constant headers, each module uses a subset
  `include "kkp_defs.vh"
  `include "kkp_ldpc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SCR_W = 23;
  localparam integer CRC_W = 32;
  // Below the code's lift the user part shrinks in proportion, so that the
  // CRC still ends inside the last information column.
  localparam integer USER_BITS = KKP_USER_BITS * Z / KKP_Z;
  localparam integer TAIL_USER = USER_BITS - (KKP_INFO_COLS - 1) * Z;
  localparam integer CRC_COL_I = KKP_INFO_COLS - 1;
  localparam integer EXT_LO_I = -DC_EXT_MAX;
  localparam [COL_W-1:0] CRC_COL = CRC_COL_I[COL_W-1:0];
  // The scaled APP is saturated to NEAR_W bits before the channel LLR is
  // taken off. Every value past that range still clamps the same way, and the
  // subtractor stays as narrow as with no scaling.
  localparam integer SHIFT_MAX = 7;
  localparam integer WIDE_W = APP_W + SHIFT_MAX;
  localparam integer NEAR_W = CH_W + 1;
  localparam integer NEAR_MAX = (1 << (NEAR_W - 1)) - 1;
  localparam integer NEAR_MIN = -(1 << (NEAR_W - 1));
  localparam signed [WIDE_W-1:0] WIDE_HI = $signed(NEAR_MAX[WIDE_W-1:0]);
  localparam signed [WIDE_W-1:0] WIDE_LO = $signed(NEAR_MIN[WIDE_W-1:0]);
  localparam signed [NEAR_W:0] EXT_HI = $signed(DC_EXT_MAX[NEAR_W:0]);
  localparam signed [NEAR_W:0] EXT_LO = $signed(EXT_LO_I[NEAR_W:0]);

  // ===========================================================================
  // Scrambler over GF(2)
  // ===========================================================================
  // Entry n + 23 of the table is the mask of scrambler bit s[n] over the state
  // s[-1] to s[-23] (state bit j is s[n-1-j] ahead of bit n). One XOR per bit
  // keeps the constant function short enough for every elaborator.
  function [(Z+SCR_W)*SCR_W-1:0] scr_masks;
    input integer steps;
    integer n;
    begin
      scr_masks = 0;
      for (n = 0; n < SCR_W; n = n + 1) begin
        scr_masks[(SCR_W-1-n)*SCR_W+:SCR_W] = {{(SCR_W - 1) {1'b0}}, 1'b1} << n;
      end
      for (n = 0; n < steps; n = n + 1) begin
        scr_masks[(n+SCR_W)*SCR_W+:SCR_W] = scr_masks[(n+SCR_W-18)*SCR_W+:SCR_W] ^
            scr_masks[n*SCR_W+:SCR_W];
      end
    end
  endfunction

  localparam [(Z+SCR_W)*SCR_W-1:0] SCR_M = scr_masks(Z);

  // ===========================================================================
  // CRC-32 over GF(2)
  // ===========================================================================
  // With A the register's one-bit update, entry n - 1 of the table is
  // u(n) = A^n e31. After N bits, register bit j contributes u(N - 31 + j) and
  // data bit k contributes u(N - k), because each data bit enters at bit 31.
  function [CRC_W*Z-1:0] crc_powers;
    input integer steps;
    reg     [CRC_W-1:0] u;
    integer             n;
    begin
      crc_powers = 0;
      u = {1'b1, {(CRC_W - 1) {1'b0}}};
      for (n = 1; n <= steps; n = n + 1) begin
        u = {u[CRC_W-2:0], 1'b0} ^ (u[CRC_W-1] ? KKP_CRC_POLY : {CRC_W{1'b0}});
        crc_powers[(n-1)*CRC_W+:CRC_W] = u;
      end
    end
  endfunction

  localparam [CRC_W*Z-1:0] CRC_U = crc_powers(Z);

  // ===========================================================================
  // Stage 3: extrinsic LLRs, hard decisions, descrambling
  // ===========================================================================
  reg        [ SCR_W-1:0] scr_state;
  wire       [     Z-1:0] scr_seq;
  wire       [ SCR_W-1:0] scr_next;
  reg        [Z*CH_W-1:0] ext;
  reg        [     Z-1:0] hard;
  reg signed [WIDE_W-1:0] scaled;
  reg signed [NEAR_W-1:0] near;
  reg signed [  NEAR_W:0] diff;
  integer                 row;

  genvar m;
  genvar b;
  generate
    for (m = 0; m < Z; m = m + 1) begin : g_seq
      assign scr_seq[m] = ^(SCR_M[(m+SCR_W)*SCR_W+:SCR_W] & scr_state);
    end
    for (m = 0; m < SCR_W; m = m + 1) begin : g_next
      assign scr_next[m] = ^(SCR_M[(Z-1-m+SCR_W)*SCR_W+:SCR_W] & scr_state);
    end
  endgenerate

  always @(*) begin
    for (row = 0; row < Z; row = row + 1) begin
      scaled = $signed({{SHIFT_MAX{dc_app_s3[row*APP_W+APP_W-1]}}, dc_app_s3[row*APP_W+:APP_W]}) <<<
          dc_shift;
      if (scaled > WIDE_HI) begin
        near = WIDE_HI[NEAR_W-1:0];
      end else if (scaled < WIDE_LO) begin
        near = WIDE_LO[NEAR_W-1:0];
      end else begin
        near = scaled[NEAR_W-1:0];
      end
      diff = $signed({near[NEAR_W-1], near}) -
          $signed({{(NEAR_W + 1 - CH_W) {dc_ch_s3[row*CH_W+CH_W-1]}}, dc_ch_s3[row*CH_W+:CH_W]});
      if (diff > EXT_HI) begin
        ext[row*CH_W+:CH_W] = EXT_HI[CH_W-1:0];
      end else if (diff < EXT_LO) begin
        ext[row*CH_W+:CH_W] = EXT_LO[CH_W-1:0];
      end else begin
        ext[row*CH_W+:CH_W] = diff[CH_W-1:0];
      end
      hard[row] = ~dc_app_s3[row*APP_W+APP_W-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_vld_s4 <= 1'b0;
      scr_state <= {SCR_W{1'b1}};
    end else begin
      dc_vld_s4 <= dc_vld_s3 && !dc_kill;
      if (dc_init) begin
        scr_state <= {SCR_W{1'b1}};
      end else if (dc_vld_s3) begin
        scr_state <= scr_next;
      end
    end
  end

  always @(posedge clk) begin
    if (dc_vld_s3) begin
      dc_col_s4  <= dc_col_s3;
      dc_ext_s4  <= ext;
      dc_info_s4 <= hard ^ scr_seq;
    end
  end

  // ===========================================================================
  // Stage 4: CRC over the user bits, check against the stored CRC
  // ===========================================================================
  reg  [CRC_W-1:0] crc_reg;
  wire [CRC_W-1:0] crc_full;
  wire [CRC_W-1:0] crc_tail;
  wire [CRC_W-1:0] crc_rx;

  generate
    for (m = 0; m < CRC_W; m = m + 1) begin : g_crc
      wire [    CRC_W-1:0] full_reg;
      wire [        Z-1:0] full_data;
      wire [    CRC_W-1:0] tail_reg;
      wire [TAIL_USER-1:0] tail_data;

      for (b = 0; b < CRC_W; b = b + 1) begin : g_reg
        assign full_reg[b] = CRC_U[(Z-CRC_W+b)*CRC_W+m] & crc_reg[b];
        assign tail_reg[b] = CRC_U[(TAIL_USER-CRC_W+b)*CRC_W+m] & crc_reg[b];
      end
      for (b = 0; b < Z; b = b + 1) begin : g_full
        assign full_data[b] = CRC_U[(Z-1-b)*CRC_W+m] & dc_info_s4[b];
      end
      for (b = 0; b < TAIL_USER; b = b + 1) begin : g_tail
        assign tail_data[b] = CRC_U[(TAIL_USER-1-b)*CRC_W+m] & dc_info_s4[b];
      end
      assign crc_full[m] = ^{full_reg, full_data};
      assign crc_tail[m] = ^{tail_reg, tail_data};

      // Information bit 32768 + j holds CRC bit 31 - j
      assign crc_rx[CRC_W-1-m] = dc_info_s4[TAIL_USER+m];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_reg   <= {CRC_W{1'b0}};
      dc_crc_ok <= 1'b0;
    end else if (dc_init) begin
      crc_reg   <= ~dc_lba;
      dc_crc_ok <= 1'b0;
    end else if (dc_vld_s4) begin
      if (dc_col_s4 < CRC_COL) begin
        crc_reg <= crc_full;
      end else if (dc_col_s4 == CRC_COL) begin
        crc_reg   <= crc_tail;
        dc_crc_ok <= (crc_tail == crc_rx);
      end
    end
  end

endmodule
