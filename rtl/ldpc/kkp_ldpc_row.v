// ============================================================================
// kkp_ldpc_row.v : check-row arithmetic and min-sum state
// ============================================================================

module kkp_ldpc_row #(
    parameter integer APP_W   = 8,
    parameter integer MAG_W   = 5,
    parameter integer POS_W   = 5,
    parameter integer APP_MAX = 127,
    parameter integer MAG_MAX = 31
) (
    input  wire                     clk,
    // Variable message, stage 3
    input  wire                     dc_en_s3,
    input  wire [        APP_W-1:0] dc_app_s3,
    input  wire                     dc_fresh_s3,
    input  wire [        POS_W-1:0] dc_pos_s3,
    input  wire                     dc_old_sign_s3,
    input  wire [2*MAG_W+POS_W-1:0] dc_old_norm_s3,
    output reg  [        APP_W-1:0] dc_v_s4,
    output reg                      dc_h_s4,
    // Min finding, stage 4
    input  wire                     dc_acc_en_s4,
    input  wire                     dc_first_s4,
    input  wire [        POS_W-1:0] dc_pos_s4,
    output wire                     dc_syn_s5,
    // Layer end, stage 5
    input  wire                     dc_fin_en_s5,
    input  wire                     dc_fin_bank_s5,
    input  wire                     dc_norm_bank,
    output wire [2*MAG_W+POS_W-1:0] dc_norm,
    // New message and APP, stage w1
    input  wire                     dc_en_w1,
    input  wire [        APP_W-1:0] dc_v_w1,
    input  wire                     dc_h_w1,
    input  wire [        POS_W-1:0] dc_pos_w1,
    input  wire                     dc_bank_w1,
    output reg  [        APP_W-1:0] dc_app_w2,
    output reg                      dc_sign_w2,
    output reg                      dc_ch_w2
);

  localparam integer APP_LO_I = -APP_MAX;
  localparam signed [APP_W+1:0] APP_HI = $signed(APP_MAX[APP_W+1:0]);
  localparam signed [APP_W+1:0] APP_LO = $signed(APP_LO_I[APP_W+1:0]);
  localparam signed [APP_W+1:0] NO_MSG = $signed({(APP_W + 2) {1'b0}});
  localparam [MAG_W-1:0] MAG_TOP = MAG_MAX[MAG_W-1:0];

  function [APP_W-1:0] clamp_app;
    input signed [APP_W+1:0] value;
    begin
      if (value > APP_HI) begin
        clamp_app = APP_HI[APP_W-1:0];
      end else if (value < APP_LO) begin
        clamp_app = APP_LO[APP_W-1:0];
      end else begin
        clamp_app = value[APP_W-1:0];
      end
    end
  endfunction

  // Round half up of three quarters of the magnitude
  function [MAG_W-1:0] normalize;
    input [MAG_W-1:0] mag;
    /* verilator lint_off UNUSEDSIGNAL */  // fraction bits are rounded away, top bit is always zero
    reg [MAG_W+2:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      scaled    = {2'b00, mag, 1'b0} + {3'b000, mag} + 2;
      normalize = scaled[MAG_W+1:2];
    end
  endfunction

  // ===========================================================================
  // Variable message
  // ===========================================================================
  wire [MAG_W-1:0] old_min1;
  wire [MAG_W-1:0] old_min2;
  wire [POS_W-1:0] old_idx;
  wire [MAG_W-1:0] old_mag;
  wire signed [APP_W+1:0] old_ext;
  wire signed [APP_W+1:0] old_msg;
  wire signed [APP_W+1:0] var_sum;
  wire [APP_W-1:0] var_msg;
  wire [APP_W-1:0] var_abs;
  reg [MAG_W-1:0] dc_m_s4;

  assign {old_idx, old_min2, old_min1} = dc_old_norm_s3;
  assign old_mag = (dc_pos_s3 == old_idx) ? old_min2 : old_min1;
  assign old_ext = $signed({{(APP_W + 2 - MAG_W) {1'b0}}, old_mag});
  assign old_msg = dc_fresh_s3 ? NO_MSG : (dc_old_sign_s3 ? -old_ext : old_ext);
  assign var_sum = $signed({{2{dc_app_s3[APP_W-1]}}, dc_app_s3}) - old_msg;
  assign var_msg = clamp_app(var_sum);
  assign var_abs = var_msg[APP_W-1] ? (~var_msg + 1'b1) : var_msg;

  always @(posedge clk) begin
    if (dc_en_s3) begin
      dc_v_s4 <= var_msg;
      dc_h_s4 <= ~dc_app_s3[APP_W-1];
      dc_m_s4 <= (var_abs > {{(APP_W - MAG_W) {1'b0}}, MAG_TOP}) ? MAG_TOP : var_abs[MAG_W-1:0];
    end
  end

  // ===========================================================================
  // Min finding
  // ===========================================================================
  reg  [MAG_W-1:0] acc_min1;
  reg  [MAG_W-1:0] acc_min2;
  reg  [POS_W-1:0] acc_idx;
  reg              acc_par;
  reg              acc_syn;
  wire             vote_s4;

  assign vote_s4 = ~dc_v_s4[APP_W-1];

  always @(posedge clk) begin
    if (dc_acc_en_s4) begin
      if (dc_first_s4) begin
        acc_min1 <= dc_m_s4;
        acc_min2 <= MAG_TOP;
        acc_idx  <= dc_pos_s4;
        acc_par  <= vote_s4;
        acc_syn  <= dc_h_s4;
      end else begin
        if (dc_m_s4 < acc_min1) begin
          acc_min1 <= dc_m_s4;
          acc_min2 <= acc_min1;
          acc_idx  <= dc_pos_s4;
        end else if (dc_m_s4 < acc_min2) begin
          acc_min2 <= dc_m_s4;
        end
        acc_par <= acc_par ^ vote_s4;
        acc_syn <= acc_syn ^ dc_h_s4;
      end
    end
  end

  assign dc_syn_s5 = acc_syn;

  // ===========================================================================
  // Normalized layer state, two banks
  // ===========================================================================
  reg [2*MAG_W+POS_W-1:0] bank_norm[0:1];
  reg                     bank_par [0:1];

  always @(posedge clk) begin
    if (dc_fin_en_s5) begin
      bank_norm[dc_fin_bank_s5] <= {acc_idx, normalize(acc_min2), normalize(acc_min1)};
      bank_par[dc_fin_bank_s5]  <= acc_par;
    end
  end

  assign dc_norm = bank_norm[dc_norm_bank];

  // ===========================================================================
  // New check message and APP
  // ===========================================================================
  wire        [MAG_W-1:0] new_min1;
  wire        [MAG_W-1:0] new_min2;
  wire        [POS_W-1:0] new_idx;
  wire        [MAG_W-1:0] new_mag;
  wire                    new_neg;
  wire signed [APP_W+1:0] new_ext;
  wire signed [APP_W+1:0] new_msg;
  wire        [APP_W-1:0] app_new;

  assign {new_idx, new_min2, new_min1} = bank_norm[dc_bank_w1];
  assign new_mag = (dc_pos_w1 == new_idx) ? new_min2 : new_min1;

  // The message favours a one when the other edges' votes have odd parity
  assign new_neg = ~(bank_par[dc_bank_w1] ^ ~dc_v_w1[APP_W-1]);
  assign new_ext = $signed({{(APP_W + 2 - MAG_W) {1'b0}}, new_mag});
  assign new_msg = new_neg ? -new_ext : new_ext;
  assign app_new = clamp_app($signed({{2{dc_v_w1[APP_W-1]}}, dc_v_w1}) + new_msg);

  always @(posedge clk) begin
    if (dc_en_w1) begin
      dc_app_w2  <= app_new;
      dc_sign_w2 <= new_neg;
      dc_ch_w2   <= dc_h_w1 ^ ~app_new[APP_W-1];
    end
  end

endmodule
