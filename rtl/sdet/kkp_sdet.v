// ============================================================================
// kkp_sdet.v : noise-predictive max-log-MAP soft detector
// ============================================================================

module kkp_sdet #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    // packed stream
    input wire               pk_vld,
    input wire [        3:0] pk_cnt,
    input wire [LANES*8-1:0] pk_smp,
    input wire [  LANES-1:0] pk_era,
    input wire               pk_sof,
    input wire               pk_eof,
    input wire [       23:0] eq_tgt,
    input wire [LANES*6-1:0] sd_prior,

    // predictor table
    input wire        cfg_np_wr,
    input wire [31:0] cfg_np_idx,
    input wire [31:0] cfg_np_data,

    // LLR stream
    output reg               sd_vld,
    output reg [        3:0] sd_cnt,
    output reg [LANES*6-1:0] sd_llr,
    output reg               sd_sof,
    output reg               sd_eof
);

  localparam integer W = 32;
  localparam integer ENGINES = 8;
  localparam integer CW = 19;
  localparam integer EW = 15;
  localparam integer LAT = (LANES == 8) ? 128 : 148;
  localparam integer DL = LAT - 3;
  localparam integer PTR_W = $clog2(DL);
  localparam integer DEPTH = 1 << PTR_W;

  // ===========================================================================
  // Fragment position and window numbering
  // ===========================================================================
  reg         in_act;
  reg  [15:0] in_pos;
  reg  [ 4:0] in_win0;
  reg  [ 4:0] next_win;

  wire        grp = pk_vld && (pk_sof || in_act);
  wire [15:0] pos = pk_sof ? 16'd0 : in_pos;
  wire [10:0] blk = pos[15:5];
  wire [ 4:0] off = pos[4:0];
  wire [ 4:0] win0 = pk_sof ? next_win : in_win0;
  wire [ 4:0] win = win0 + blk[4:0];
  wire [ 5:0] fill = {1'b0, off} + {2'b00, pk_cnt};
  wire        blk_full = (fill == 6'd32);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_act   <= 1'b0;
      in_pos   <= 16'd0;
      in_win0  <= 5'd0;
      next_win <= 5'd0;
    end else if (grp) begin
      in_act  <= !pk_eof;
      in_pos  <= pos + {12'd0, pk_cnt};
      in_win0 <= win0;
      if (pk_eof) begin
        next_win <= win + 5'd1;
      end
    end
  end

  // ===========================================================================
  // Window dispatch
  // ===========================================================================
  // Window k leaves when block k+1 is complete. At the fragment end the window
  // before the last block and the last block's own window leave together.
  reg       da_vld;
  reg [4:0] da_win;
  reg       da_prev;
  reg [5:0] da_next;
  reg       db_vld;
  reg [4:0] db_win;
  reg       db_prev;
  reg [5:0] db_main;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_vld <= 1'b0;
      db_vld <= 1'b0;
    end else begin
      da_vld <= grp && (blk != 11'd0) && (blk_full || pk_eof);
      db_vld <= grp && pk_eof;
    end
  end

  always @(posedge clk) begin
    da_win  <= win - 5'd1;
    da_prev <= (blk > 11'd1);
    da_next <= fill;
    db_win  <= win;
    db_prev <= (blk != 11'd0);
    db_main <= fill;
  end

  // ===========================================================================
  // Window data broadcast
  // ===========================================================================
  reg                 wr_vld;
  reg  [         4:0] wr_win;
  reg  [         4:0] wr_off;
  reg                 wr_sof;
  reg                 wr_first;
  reg                 wr_tail;
  reg  [LANES*EW-1:0] wr_data;

  wire [LANES*EW-1:0] grp_data;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_pack
      assign grp_data[l*EW+:EW] = {sd_prior[l*6+:6], pk_era[l], pk_smp[l*8+:8]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_vld <= 1'b0;
    end else begin
      wr_vld <= grp;
    end
  end

  always @(posedge clk) begin
    wr_win   <= win;
    wr_off   <= off;
    wr_sof   <= pk_sof;
    wr_first <= (blk == 11'd0);
    wr_tail  <= ({1'b0, off} + LANES[5:0] == W[5:0]);
    wr_data  <= grp_data;
  end

  // ===========================================================================
  // Parameters
  // ===========================================================================
  wire [     63:0] prm_p1;
  wire [     63:0] prm_p2;
  wire [     63:0] prm_bias;
  wire [      2:0] prm_k;
  wire [      2:0] prm_r;
  wire [32*CW-1:0] prm_c;

  kkp_sdet_prm #(
      .CW(CW)
  ) u_prm (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_np_wr  (cfg_np_wr),
      .cfg_np_idx (cfg_np_idx),
      .cfg_np_data(cfg_np_data),
      .latch      (grp && pk_sof),
      .eq_tgt     (eq_tgt),
      .prm_p1     (prm_p1),
      .prm_p2     (prm_p2),
      .prm_bias   (prm_bias),
      .prm_k      (prm_k),
      .prm_r      (prm_r),
      .prm_c      (prm_c)
  );

  // ===========================================================================
  // Output timing line
  // ===========================================================================
  // Entry: first window [11:7], eof [6], sof [5], count [4:1], valid [0]
  reg [11:0] line_mem[0:DEPTH-1];
  reg [PTR_W-1:0] line_ptr;

  // A ring of a power-of-two depth, read DL entries behind the write
  wire [PTR_W-1:0] line_rd = line_ptr - DL[PTR_W-1:0];
  reg [11:0] line_s1;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        line_mem[i] <= 12'd0;
      end
      line_ptr <= {PTR_W{1'b0}};
      line_s1  <= 12'd0;
    end else begin
      line_s1            <= line_mem[line_rd];
      line_mem[line_ptr] <= {win0, pk_eof, pk_sof, pk_cnt, grp};
      line_ptr           <= line_ptr + 1'b1;
    end
  end

  // ===========================================================================
  // Output position and engine select
  // ===========================================================================
  reg  [15:0] out_pos;
  reg  [ 4:0] out_win0;
  reg         rd_vld_s2;
  reg  [ 3:0] rd_cnt_s2;
  reg         rd_sof_s2;
  reg         rd_eof_s2;
  reg  [ 2:0] rd_eng_s2;
  reg  [ 1:0] rd_gen_s2;
  reg  [ 4:0] rd_off_s2;

  wire        line_vld = line_s1[0];
  wire        line_sof = line_s1[5];
  wire [15:0] opos = line_sof ? 16'd0 : out_pos;
  wire [ 4:0] owin0 = line_sof ? line_s1[11:7] : out_win0;
  wire [ 4:0] owin = owin0 + opos[9:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos   <= 16'd0;
      out_win0  <= 5'd0;
      rd_vld_s2 <= 1'b0;
      rd_cnt_s2 <= 4'd0;
      rd_sof_s2 <= 1'b0;
      rd_eof_s2 <= 1'b0;
      rd_eng_s2 <= 3'd0;
      rd_gen_s2 <= 2'd0;
      rd_off_s2 <= 5'd0;
    end else begin
      if (line_vld) begin
        out_pos  <= opos + LANES[15:0];
        out_win0 <= owin0;
      end
      rd_vld_s2 <= line_vld;
      rd_cnt_s2 <= line_s1[4:1];
      rd_sof_s2 <= line_sof;
      rd_eof_s2 <= line_s1[6];
      rd_eng_s2 <= owin[2:0];
      rd_gen_s2 <= owin[4:3];
      rd_off_s2 <= opos[4:0];
    end
  end

  // ===========================================================================
  // Engines
  // ===========================================================================
  wire [ENGINES*LANES*6-1:0] eng_llr;

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      localparam [2:0] ENGINE_ID = e;

      kkp_sdet_engine #(
          .LANES(LANES),
          .CW   (CW)
      ) u_engine (
          .clk      (clk),
          .rst_n    (rst_n),
          .eng_id   (ENGINE_ID),
          .wr_vld   (wr_vld),
          .wr_win   (wr_win),
          .wr_off   (wr_off),
          .wr_sof   (wr_sof),
          .wr_first (wr_first),
          .wr_tail  (wr_tail),
          .wr_data  (wr_data),
          .disp_vld ((da_vld && (da_win[2:0] == e)) || (db_vld && (db_win[2:0] == e))),
          .disp_win ((da_vld && (da_win[2:0] == e)) ? da_win : db_win),
          .disp_prev((da_vld && (da_win[2:0] == e)) ? da_prev : db_prev),
          .disp_main((da_vld && (da_win[2:0] == e)) ? 6'd32 : db_main),
          .disp_next((da_vld && (da_win[2:0] == e)) ? da_next : 6'd0),
          .prm_p1   (prm_p1),
          .prm_p2   (prm_p2),
          .prm_bias (prm_bias),
          .prm_k    (prm_k),
          .prm_r    (prm_r),
          .prm_c    (prm_c),
          .rd_en    (rd_vld_s2 && (rd_eng_s2 == e)),
          .rd_gen   (rd_gen_s2),
          .rd_off   (rd_off_s2),
          .rd_llr   (eng_llr[e*LANES*6+:LANES*6])
      );
    end
  endgenerate

  // ===========================================================================
  // LLR stream
  // ===========================================================================
  reg     [LANES*6-1:0] llr_any;
  integer               k;

  always @(*) begin
    llr_any = {LANES * 6{1'b0}};
    for (k = 0; k < ENGINES; k = k + 1) begin
      llr_any = llr_any | eng_llr[k*LANES*6+:LANES*6];
    end
    for (k = 0; k < LANES; k = k + 1) begin
      if (k >= rd_cnt_s2) begin
        llr_any[k*6+:6] = 6'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_vld <= 1'b0;
      sd_cnt <= 4'd0;
      sd_llr <= {LANES * 6{1'b0}};
      sd_sof <= 1'b0;
      sd_eof <= 1'b0;
    end else begin
      sd_vld <= rd_vld_s2;
      sd_cnt <= rd_vld_s2 ? rd_cnt_s2 : 4'd0;
      sd_llr <= rd_vld_s2 ? llr_any : {LANES * 6{1'b0}};
      sd_sof <= rd_vld_s2 && rd_sof_s2;
      sd_eof <= rd_vld_s2 && rd_eof_s2;
    end
  end

endmodule
