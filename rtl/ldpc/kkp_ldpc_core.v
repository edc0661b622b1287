// ============================================================================
// kkp_ldpc_core.v : layered min-sum pipeline, APP and message stores
// ============================================================================

module kkp_ldpc_core #(
    parameter integer Z      = 384,
    parameter integer APP_W  = 8,
    parameter integer COL_W  = 7,
    parameter integer ITER_W = 4,
    parameter integer UNS_W  = 12
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               dc_kill,
    // Decoding and syndrome sweep
    input  wire               dc_dec_start,
    input  wire [ ITER_W-1:0] dc_dec_iters,
    output reg                dc_dec_done,
    output reg                dc_dec_ok,
    output reg  [ ITER_W-1:0] dc_dec_used,
    input  wire               dc_swp_start,
    output reg                dc_swp_done,
    output reg  [  UNS_W-1:0] dc_swp_unsat,
    // Channel LLR load
    input  wire               dc_ld_wen,
    input  wire [  COL_W-1:0] dc_ld_col,
    input  wire [Z*APP_W-1:0] dc_ld_app,
    // Unrotated APP reads
    input  wire               dc_out_ren_s0,
    input  wire [  COL_W-1:0] dc_out_col_s0,
    output wire [Z*APP_W-1:0] dc_app_s3
);

  /* verilator lint_off UNUSEDPARAM */  // shared constant headers, each module uses a subset
  `include "kkp_defs.vh"
  `include "kkp_ldpc_defs.vh"
  `include "kkp_ldpc_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NORM_W = DC_NORM_W;
  localparam integer LAST_EDGE_I = KKP_CIRCS - 1;
  localparam integer LAST_LAYER_I = KKP_ROWS - 1;
  localparam [DC_EDGE_W-1:0] LAST_EDGE = LAST_EDGE_I[DC_EDGE_W-1:0];
  localparam [DC_LAYER_W-1:0] LAST_LAYER = LAST_LAYER_I[DC_LAYER_W-1:0];
  localparam [3:0] CLEAN_STOP = KKP_ROWS[3:0];
  localparam [DC_SHIFT_W:0] Z_EXT = Z[DC_SHIFT_W:0];
  localparam integer GROUPS = Z / 16;
  localparam integer ROT_SLOTS = 1 << COL_W;
  localparam [DC_EDGE_W+4:0] EDGE_BITS = KKP_LDPC_EDGE_W[DC_EDGE_W+4:0];

  function [4:0] popcount16;
    input [15:0] bits;
    integer i;
    begin
      popcount16 = 5'd0;
      for (i = 0; i < 16; i = i + 1) begin
        popcount16 = popcount16 + {4'd0, bits[i]};
      end
    end
  endfunction

  // ===========================================================================
  // Read sequencer
  // ===========================================================================
  reg                  seq_act;
  reg                  seq_swp;
  reg  [DC_EDGE_W-1:0] seq_edge;
  reg  [   ITER_W-1:0] seq_iter;
  reg  [   ITER_W-1:0] seq_iters;
  wire                 halt;
  wire                 flush;

  assign flush = dc_kill | halt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_act   <= 1'b0;
      seq_swp   <= 1'b0;
      seq_edge  <= {DC_EDGE_W{1'b0}};
      seq_iter  <= {ITER_W{1'b0}};
      seq_iters <= {ITER_W{1'b0}};
    end else if (dc_kill) begin
      seq_act <= 1'b0;
    end else if (dc_dec_start || dc_swp_start) begin
      seq_act   <= 1'b1;
      seq_swp   <= dc_swp_start;
      seq_edge  <= {DC_EDGE_W{1'b0}};
      seq_iter  <= {ITER_W{1'b0}};
      seq_iters <= dc_swp_start ? {{(ITER_W - 1) {1'b0}}, 1'b1} : dc_dec_iters;
    end else if (halt) begin
      seq_act <= 1'b0;
    end else if (seq_act) begin
      if (seq_edge == LAST_EDGE) begin
        seq_edge <= {DC_EDGE_W{1'b0}};
        seq_iter <= seq_iter + 1'b1;
        if (seq_iter + 1'b1 == seq_iters) begin
          seq_act <= 1'b0;
        end
      end else begin
        seq_edge <= seq_edge + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage 0: edge fields, APP read
  // ===========================================================================
  reg                  rd_vld_s0;
  reg                  rd_swp_s0;
  reg                  rd_fresh_s0;
  reg [     COL_W-1:0] rd_col_s0;
  reg [DC_SHIFT_W-1:0] rd_shift_s0;
  reg [  DC_POS_W+1:0] rd_place_s0;
  reg [DC_LAYER_W-1:0] rd_layer_s0;
  reg [ DC_EDGE_W-1:0] rd_edge_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_vld_s0 <= 1'b0;
    end else begin
      rd_vld_s0 <= seq_act && !flush;
    end
  end

  // Edge word: [6:0] column, [15:7] shift, [22:16] place (position, first,
  // last), [26:23] layer
  wire [KKP_LDPC_EDGE_W-1:0] seq_word;

  assign seq_word = KKP_LDPC_EDGES[{5'd0, seq_edge}*EDGE_BITS+:KKP_LDPC_EDGE_W];

  always @(posedge clk) begin
    if (seq_act) begin
      rd_swp_s0   <= seq_swp;
      rd_fresh_s0 <= (seq_iter == {ITER_W{1'b0}});
      rd_col_s0   <= seq_word[6:0];
      rd_shift_s0 <= seq_word[15:7];
      rd_place_s0 <= seq_word[22:16];
      rd_layer_s0 <= seq_word[26:23];
      rd_edge_s0  <= seq_edge;
    end
  end

  // Stored rotation of each column's APP word
  // Every column address has an entry, so reads past column 95 stay defined
  reg  [DC_SHIFT_W-1:0] rot       [0:ROT_SLOTS-1];
  wire                  app_ren;
  wire [     COL_W-1:0] app_raddr;
  wire [DC_SHIFT_W-1:0] rot_want;
  wire [  DC_SHIFT_W:0] rot_diff;
  wire [DC_SHIFT_W-1:0] rot_delta;
  wire [   Z*APP_W-1:0] app_rdata;

  assign app_ren = rd_vld_s0 || dc_out_ren_s0;
  assign app_raddr = rd_vld_s0 ? rd_col_s0 : dc_out_col_s0;
  assign rot_want = rd_vld_s0 ? rd_shift_s0 : {DC_SHIFT_W{1'b0}};
  assign rot_diff = {1'b0, rot_want} - {1'b0, rot[app_raddr]};
  assign rot_delta = rot_diff[DC_SHIFT_W] ? (rot_diff[DC_SHIFT_W-1:0] + Z_EXT[DC_SHIFT_W-1:0]) :
      rot_diff[DC_SHIFT_W-1:0];

  // ===========================================================================
  // Stages 1 to 3: rotation, check-message store read
  // ===========================================================================
  reg [DC_SHIFT_W-1:0] rd_delta_s1;
  reg                  rd_vld_s1;
  reg                  rd_vld_s2;
  reg                  rd_vld_s3;
  reg                  rd_swp_s1;
  reg                  rd_swp_s2;
  reg                  rd_swp_s3;
  reg                  rd_fresh_s1;
  reg                  rd_fresh_s2;
  reg                  rd_fresh_s3;
  reg [  DC_POS_W+1:0] rd_place_s1;
  reg [  DC_POS_W+1:0] rd_place_s2;
  reg [  DC_POS_W+1:0] rd_place_s3;
  reg [DC_LAYER_W-1:0] rd_layer_s1;
  reg [DC_LAYER_W-1:0] rd_layer_s2;
  reg [DC_LAYER_W-1:0] rd_layer_s3;
  reg [ DC_EDGE_W-1:0] rd_edge_s1;
  reg [ DC_EDGE_W-1:0] rd_edge_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_vld_s1 <= 1'b0;
      rd_vld_s2 <= 1'b0;
      rd_vld_s3 <= 1'b0;
    end else begin
      rd_vld_s1 <= rd_vld_s0 && !flush;
      rd_vld_s2 <= rd_vld_s1 && !flush;
      rd_vld_s3 <= rd_vld_s2 && !flush;
    end
  end

  always @(posedge clk) begin
    rd_delta_s1 <= rot_delta;
    rd_swp_s1   <= rd_swp_s0;
    rd_swp_s2   <= rd_swp_s1;
    rd_swp_s3   <= rd_swp_s2;
    rd_fresh_s1 <= rd_fresh_s0;
    rd_fresh_s2 <= rd_fresh_s1;
    rd_fresh_s3 <= rd_fresh_s2;
    rd_place_s1 <= rd_place_s0;
    rd_place_s2 <= rd_place_s1;
    rd_place_s3 <= rd_place_s2;
    rd_layer_s1 <= rd_layer_s0;
    rd_layer_s2 <= rd_layer_s1;
    rd_layer_s3 <= rd_layer_s2;
    rd_edge_s1  <= rd_edge_s0;
    rd_edge_s2  <= rd_edge_s1;
  end

  kkp_ldpc_rot #(
      .Z (Z),
      .W (APP_W),
      .SW(DC_SHIFT_W)
  ) u_rot (
      .clk        (clk),
      .dc_delta_s1(rd_delta_s1),
      .dc_data_s1 (app_rdata),
      .dc_data_s3 (dc_app_s3)
  );

  wire                msg_ren;
  wire [       Z-1:0] sign_rdata;
  wire [Z*NORM_W-1:0] norm_rdata;

  assign msg_ren = rd_vld_s2 && !rd_swp_s2 && !rd_fresh_s2;

  // ===========================================================================
  // Check rows
  // ===========================================================================
  reg                   rd_vld_s4;
  reg                   rd_swp_s4;
  reg  [  DC_POS_W+1:0] rd_place_s4;
  reg  [DC_LAYER_W-1:0] rd_layer_s4;
  reg                   lyr_done_s5;
  reg                   lyr_swp_s5;
  reg  [DC_LAYER_W-1:0] lyr_layer_s5;
  reg                   acc_bank;
  reg                   mag_wen_s6;
  reg  [DC_LAYER_W-1:0] mag_layer_s6;
  reg                   mag_bank_s6;
  wire [   Z*APP_W-1:0] row_v_s4;
  wire [         Z-1:0] row_h_s4;
  wire [         Z-1:0] row_syn_s5;
  wire [  Z*NORM_W-1:0] row_norm;
  wire [   Z*APP_W-1:0] fifo_v_w1;
  wire [         Z-1:0] fifo_h_w1;
  wire [   Z*APP_W-1:0] row_app_w2;
  wire [         Z-1:0] row_sign_w2;
  wire [         Z-1:0] row_ch_w2;
  reg                   wr_vld_w1;
  reg  [  DC_POS_W+1:0] wr_place_w1;
  reg                   wr_bank_w1;

  genvar k;
  generate
    for (k = 0; k < Z; k = k + 1) begin : g_row
      kkp_ldpc_row #(
          .APP_W  (APP_W),
          .MAG_W  (DC_MAG_W),
          .POS_W  (DC_POS_W),
          .APP_MAX(DC_APP_MAX),
          .MAG_MAX(DC_MAG_MAX)
      ) u_row (
          .clk           (clk),
          .dc_en_s3      (rd_vld_s3),
          .dc_app_s3     (dc_app_s3[k*APP_W+:APP_W]),
          .dc_fresh_s3   (rd_fresh_s3 || rd_swp_s3),
          .dc_pos_s3     (rd_place_s3[DC_POS_W-1:0]),
          .dc_old_sign_s3(sign_rdata[k]),
          .dc_old_norm_s3(norm_rdata[k*NORM_W+:NORM_W]),
          .dc_v_s4       (row_v_s4[k*APP_W+:APP_W]),
          .dc_h_s4       (row_h_s4[k]),
          .dc_acc_en_s4  (rd_vld_s4),
          .dc_first_s4   (rd_place_s4[DC_POS_W]),
          .dc_pos_s4     (rd_place_s4[DC_POS_W-1:0]),
          .dc_syn_s5     (row_syn_s5[k]),
          .dc_fin_en_s5  (lyr_done_s5 && !lyr_swp_s5),
          .dc_fin_bank_s5(acc_bank),
          .dc_norm_bank  (mag_bank_s6),
          .dc_norm       (row_norm[k*NORM_W+:NORM_W]),
          .dc_en_w1      (wr_vld_w1),
          .dc_v_w1       (fifo_v_w1[k*APP_W+:APP_W]),
          .dc_h_w1       (fifo_h_w1[k]),
          .dc_pos_w1     (wr_place_w1[DC_POS_W-1:0]),
          .dc_bank_w1    (wr_bank_w1),
          .dc_app_w2     (row_app_w2[k*APP_W+:APP_W]),
          .dc_sign_w2    (row_sign_w2[k]),
          .dc_ch_w2      (row_ch_w2[k])
      );
    end
  endgenerate

  // ===========================================================================
  // Stage 4: variable FIFO write; stage 5: layer end
  // ===========================================================================
  reg                        wr_act;
  reg  [                1:0] wr_pend;
  reg  [      DC_EDGE_W-1:0] wr_edge;
  reg  [         ITER_W-1:0] wr_iter;
  reg                        wr_bank;
  wire                       wr_issue;
  wire                       wr_begin;
  wire [       DC_POS_W+1:0] wr_place;
  wire [KKP_LDPC_EDGE_W-1:0] wr_word;

  reg  [     DC_FIFO_AW-1:0] fifo_wptr;
  reg  [     DC_FIFO_AW-1:0] fifo_rptr;
  reg                        syn_flag  [0:1];
  wire                       lyr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_vld_s4   <= 1'b0;
      lyr_done_s5 <= 1'b0;
      mag_wen_s6  <= 1'b0;
      acc_bank    <= 1'b0;
    end else begin
      rd_vld_s4   <= rd_vld_s3 && !flush;
      lyr_done_s5 <= rd_vld_s4 && rd_place_s4[DC_POS_W+1] && !flush;
      mag_wen_s6  <= lyr_ready && !flush;
      if (dc_dec_start || flush) begin
        acc_bank <= 1'b0;
      end else if (lyr_ready) begin
        acc_bank <= ~acc_bank;
      end
    end
  end

  always @(posedge clk) begin
    rd_swp_s4    <= rd_swp_s3;
    rd_place_s4  <= rd_place_s3;
    rd_layer_s4  <= rd_layer_s3;
    lyr_swp_s5   <= rd_swp_s4;
    lyr_layer_s5 <= rd_layer_s4;
    mag_layer_s6 <= lyr_layer_s5;
    mag_bank_s6  <= acc_bank;
    if (lyr_ready) begin
      syn_flag[acc_bank] <= |row_syn_s5;
    end
  end

  assign lyr_ready = lyr_done_s5 && !lyr_swp_s5;

  kkp_ram_1r1w #(
      .WIDTH(Z * (APP_W + 1)),
      .DEPTH(KKP_LDPC_FIFO_DEPTH)
  ) u_var_fifo (
      .clk  (clk),
      .wen  (rd_vld_s4 && !rd_swp_s4),
      .waddr(fifo_wptr),
      .wdata({row_h_s4, row_v_s4}),
      .ren  (wr_issue),
      .raddr(fifo_rptr),
      .rdata({fifo_h_w1, fifo_v_w1})
  );

  // ===========================================================================
  // Write sequencer
  // ===========================================================================
  assign wr_begin = !wr_act && ((wr_pend != 2'd0) || lyr_ready);
  assign wr_issue = (wr_act || wr_begin) && !flush;
  assign wr_word  = KKP_LDPC_EDGES[{5'd0, wr_edge}*EDGE_BITS+:KKP_LDPC_EDGE_W];
  assign wr_place = wr_word[22:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_act    <= 1'b0;
      wr_pend   <= 2'd0;
      wr_edge   <= {DC_EDGE_W{1'b0}};
      wr_iter   <= {ITER_W{1'b0}};
      wr_bank   <= 1'b0;
      fifo_wptr <= {DC_FIFO_AW{1'b0}};
      fifo_rptr <= {DC_FIFO_AW{1'b0}};
    end else if (flush || dc_dec_start) begin
      wr_act    <= 1'b0;
      wr_pend   <= 2'd0;
      wr_edge   <= {DC_EDGE_W{1'b0}};
      wr_iter   <= {ITER_W{1'b0}};
      wr_bank   <= 1'b0;
      fifo_wptr <= {DC_FIFO_AW{1'b0}};
      fifo_rptr <= {DC_FIFO_AW{1'b0}};
    end else begin
      wr_pend <= wr_pend + {1'b0, lyr_ready} - {1'b0, wr_begin};
      if (rd_vld_s4 && !rd_swp_s4) begin
        fifo_wptr <= fifo_wptr + 1'b1;
      end
      if (wr_issue) begin
        fifo_rptr <= fifo_rptr + 1'b1;
        wr_act    <= !wr_place[DC_POS_W+1];
        if (wr_place[DC_POS_W+1]) begin
          wr_bank <= ~wr_bank;
        end
        if (wr_edge == LAST_EDGE) begin
          wr_edge <= {DC_EDGE_W{1'b0}};
          wr_iter <= wr_iter + 1'b1;
        end else begin
          wr_edge <= wr_edge + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Stages w1 and w2: new messages, APP write
  // ===========================================================================
  reg                  wr_vld_w2;
  reg [     COL_W-1:0] wr_col_w1;
  reg [     COL_W-1:0] wr_col_w2;
  reg [DC_SHIFT_W-1:0] wr_shift_w1;
  reg [DC_SHIFT_W-1:0] wr_shift_w2;
  reg [ DC_EDGE_W-1:0] wr_edge_w1;
  reg [ DC_EDGE_W-1:0] wr_edge_w2;
  reg [DC_LAYER_W-1:0] wr_layer_w1;
  reg [DC_LAYER_W-1:0] wr_layer_w2;
  reg [    ITER_W-1:0] wr_iter_w1;
  reg [    ITER_W-1:0] wr_iter_w2;
  reg                  wr_last_w2;
  reg                  wr_bank_w2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_vld_w1 <= 1'b0;
      wr_vld_w2 <= 1'b0;
    end else begin
      wr_vld_w1 <= wr_issue;
      wr_vld_w2 <= wr_vld_w1 && !flush;
    end
  end

  always @(posedge clk) begin
    wr_place_w1 <= wr_place;
    wr_bank_w1  <= wr_bank;
    wr_col_w1   <= wr_word[6:0];
    wr_shift_w1 <= wr_word[15:7];
    wr_edge_w1  <= wr_edge;
    wr_layer_w1 <= wr_word[26:23];
    wr_iter_w1  <= wr_iter;
    wr_col_w2   <= wr_col_w1;
    wr_shift_w2 <= wr_shift_w1;
    wr_edge_w2  <= wr_edge_w1;
    wr_layer_w2 <= wr_layer_w1;
    wr_iter_w2  <= wr_iter_w1;
    wr_last_w2  <= wr_place_w1[DC_POS_W+1];
    wr_bank_w2  <= wr_bank_w1;
  end

  // ===========================================================================
  // Stop rule and pass end
  // ===========================================================================
  reg        lyr_ch;
  reg  [3:0] clean_cnt;
  wire       ch_any;
  wire       lyr_end;
  wire       lyr_clean;
  wire [3:0] clean_next;
  wire       stop_now;
  wire       final_now;

  assign ch_any     = |row_ch_w2;
  assign lyr_end    = wr_vld_w2 && wr_last_w2;
  assign lyr_clean  = !lyr_ch && !ch_any && !syn_flag[wr_bank_w2];
  assign clean_next = lyr_clean ? clean_cnt + 1'b1 : 4'd0;
  assign stop_now   = lyr_end && (clean_next == CLEAN_STOP);
  assign final_now  = lyr_end && (wr_layer_w2 == LAST_LAYER) && (wr_iter_w2 + 1'b1 == seq_iters);
  assign halt       = stop_now || final_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lyr_ch      <= 1'b0;
      clean_cnt   <= 4'd0;
      dc_dec_done <= 1'b0;
      dc_dec_ok   <= 1'b0;
      dc_dec_used <= {ITER_W{1'b0}};
    end else begin
      dc_dec_done <= halt && !dc_kill;
      if (dc_dec_start) begin
        lyr_ch    <= 1'b0;
        clean_cnt <= 4'd0;
      end else if (wr_vld_w2) begin
        lyr_ch <= wr_last_w2 ? 1'b0 : (lyr_ch || ch_any);
        if (wr_last_w2) begin
          clean_cnt <= clean_next;
        end
      end
      if (halt) begin
        dc_dec_ok   <= stop_now;
        dc_dec_used <= wr_iter_w2 + 1'b1;
      end
    end
  end

  // ===========================================================================
  // APP store and rotations
  // ===========================================================================
  wire                app_wen;
  wire    [COL_W-1:0] app_waddr;
  integer             c;

  assign app_wen   = dc_ld_wen || wr_vld_w2;
  assign app_waddr = dc_ld_wen ? dc_ld_col : wr_col_w2;

  kkp_ram_1r1w #(
      .WIDTH(Z * APP_W),
      .DEPTH(KKP_COLS)
  ) u_app (
      .clk  (clk),
      .wen  (app_wen),
      .waddr(app_waddr),
      .wdata(dc_ld_wen ? dc_ld_app : row_app_w2),
      .ren  (app_ren),
      .raddr(app_raddr),
      .rdata(app_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < ROT_SLOTS; c = c + 1) begin
        rot[c] <= {DC_SHIFT_W{1'b0}};
      end
    end else if (dc_ld_wen) begin
      rot[dc_ld_col] <= {DC_SHIFT_W{1'b0}};
    end else if (wr_vld_w2) begin
      rot[wr_col_w2] <= wr_shift_w2;
    end
  end

  // ===========================================================================
  // Check-message stores
  // ===========================================================================
  kkp_ram_1r1w #(
      .WIDTH(Z),
      .DEPTH(KKP_CIRCS)
  ) u_sign (
      .clk  (clk),
      .wen  (wr_vld_w2),
      .waddr(wr_edge_w2),
      .wdata(row_sign_w2),
      .ren  (msg_ren),
      .raddr(rd_edge_s2),
      .rdata(sign_rdata)
  );

  kkp_ram_1r1w #(
      .WIDTH(Z * NORM_W),
      .DEPTH(KKP_ROWS)
  ) u_norm (
      .clk  (clk),
      .wen  (mag_wen_s6),
      .waddr(mag_layer_s6),
      .wdata(row_norm),
      .ren  (msg_ren),
      .raddr(rd_layer_s2),
      .rdata(norm_rdata)
  );

  // ===========================================================================
  // Syndrome sweep count
  // ===========================================================================
  reg     [GROUPS*5-1:0] pc_part_s6;
  reg                    pc_vld_s6;
  reg                    pc_last_s6;
  reg     [         8:0] pc_sum;
  integer                g;

  always @(posedge clk) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      pc_part_s6[g*5+:5] <= popcount16(row_syn_s5[g*16+:16]);
    end
    pc_last_s6 <= (lyr_layer_s5 == LAST_LAYER);
  end

  always @(*) begin
    pc_sum = 9'd0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      pc_sum = pc_sum + {4'd0, pc_part_s6[g*5+:5]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_vld_s6    <= 1'b0;
      dc_swp_done  <= 1'b0;
      dc_swp_unsat <= {UNS_W{1'b0}};
    end else begin
      pc_vld_s6   <= lyr_done_s5 && lyr_swp_s5 && !dc_kill;
      dc_swp_done <= pc_vld_s6 && pc_last_s6 && !dc_kill;
      if (dc_swp_start) begin
        dc_swp_unsat <= {UNS_W{1'b0}};
      end else if (pc_vld_s6) begin
        dc_swp_unsat <= dc_swp_unsat + {{(UNS_W - 9) {1'b0}}, pc_sum};
      end
    end
  end

endmodule
