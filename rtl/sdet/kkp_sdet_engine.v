// ============================================================================
// kkp_sdet_engine.v : sliding-window max-log-MAP engine
// ============================================================================

module kkp_sdet_engine #(
    parameter integer LANES = 8,
    parameter integer CW    = 19
) (
    input wire clk,
    input wire rst_n,

    // number of this engine, tied at its instance: windows w with
    // w mod 8 equal to it are this engine's
    input wire [2:0] eng_id,

    // window data, one packed group per cycle
    input wire                wr_vld,
    input wire [         4:0] wr_win,
    input wire [         4:0] wr_off,
    input wire                wr_sof,
    input wire                wr_first,
    input wire                wr_tail,
    input wire [LANES*15-1:0] wr_data,

    // window dispatch
    input wire       disp_vld,
    input wire [4:0] disp_win,
    input wire       disp_prev,
    input wire [5:0] disp_main,
    input wire [5:0] disp_next,

    // set of the latest fragment
    input wire [     63:0] prm_p1,
    input wire [     63:0] prm_p2,
    input wire [     63:0] prm_bias,
    input wire [      2:0] prm_k,
    input wire [      2:0] prm_r,
    input wire [32*CW-1:0] prm_c,

    // LLR group read
    input  wire               rd_en,
    input  wire [        1:0] rd_gen,
    input  wire [        4:0] rd_off,
    output wire [LANES*6-1:0] rd_llr
);

  localparam integer W = 32;
  localparam integer EW = 15;
  localparam integer MW = 17;
  localparam integer GW = 14;
  localparam integer TAG_W = 16;

  // Descriptor fields
  localparam integer D_NEXT = 0;
  localparam integer D_MAIN = 6;
  localparam integer D_PREV = 12;
  localparam integer D_WIN = 13;
  localparam integer D_HALF = 18;
  localparam integer DW = 19;

  // Tag fields
  localparam integer T_FIRST = 0;
  localparam integer T_OFF = 1;
  localparam integer T_ERA = 6;
  localparam integer T_PRIOR = 7;
  localparam integer T_GEN = 13;
  localparam integer T_HALF = 15;

  localparam [EW-1:0] MISSING = {6'd0, 1'b1, 8'd0};

  // ===========================================================================
  // Window data arrays
  // ===========================================================================
  // Entry: prior [14:9], erasure [8], sample [7:0]. The body of a window
  // holds its 32 bauds, the head the two bauds before it for the predictor
  // history.
  reg [EW-1:0] main_body[0:127];
  reg [EW-1:0] main_head[0:7];
  reg [EW-1:0] prev_body[0:127];
  reg [EW-1:0] prev_head[0:7];
  reg [EW-1:0] next_body[0:63];
  reg [EW-1:0] next_head[0:3];

  wire [4:0] win_up1 = wr_win + 5'd1;
  wire [4:0] win_up2 = wr_win + 5'd2;
  wire [3:0] win_dn1 = wr_win[3:0] - 4'd1;

  wire main_blk = wr_vld && (wr_win[2:0] == eng_id);
  wire prev_blk = wr_vld && (win_up1[2:0] == eng_id);
  wire next_blk = wr_vld && !wr_first && (win_dn1[2:0] == eng_id);
  wire main_tail = wr_vld && wr_tail && (win_up1[2:0] == eng_id);
  wire prev_tail = wr_vld && wr_tail && (win_up2[2:0] == eng_id);
  wire next_tail = wr_vld && wr_tail && (wr_win[2:0] == eng_id);
  wire main_sof = wr_vld && wr_sof && (wr_win[2:0] == eng_id);
  wire prev_sof = wr_vld && wr_sof && (win_up1[2:0] == eng_id);

  wire [1:0] main_head_gen = main_sof ? wr_win[4:3] : win_up1[4:3];
  wire [1:0] prev_head_gen = prev_sof ? win_up1[4:3] : win_up2[4:3];

  wire [EW-1:0] tail0 = wr_data[(LANES-2)*EW+:EW];
  wire [EW-1:0] tail1 = wr_data[(LANES-1)*EW+:EW];

  always @(posedge clk) begin : p_main_write
    integer lane;
    if (main_blk) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        main_body[{wr_win[4:3], wr_off+lane[4:0]}] <= wr_data[lane*EW+:EW];
      end
    end
    if (main_tail || main_sof) begin
      main_head[{main_head_gen, 1'b0}] <= main_sof ? MISSING : tail0;
      main_head[{main_head_gen, 1'b1}] <= main_sof ? MISSING : tail1;
    end
  end

  always @(posedge clk) begin : p_prev_write
    integer lane;
    if (prev_blk) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        prev_body[{win_up1[4:3], wr_off+lane[4:0]}] <= wr_data[lane*EW+:EW];
      end
    end
    if (prev_tail || prev_sof) begin
      prev_head[{prev_head_gen, 1'b0}] <= prev_sof ? MISSING : tail0;
      prev_head[{prev_head_gen, 1'b1}] <= prev_sof ? MISSING : tail1;
    end
  end

  always @(posedge clk) begin : p_next_write
    integer lane;
    if (next_blk) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        next_body[{win_dn1[3], wr_off+lane[4:0]}] <= wr_data[lane*EW+:EW];
      end
    end
    if (next_tail) begin
      next_head[{wr_win[3], 1'b0}] <= tail0;
      next_head[{wr_win[3], 1'b1}] <= tail1;
    end
  end

  // ===========================================================================
  // Window schedule
  // ===========================================================================
  // Phase A runs the backward warm-up, phase B the backward recursion and the
  // forward warm-up, phase C the forward recursion. Each holds a window for 32
  // cycles and hands it on.
  reg           a_act;
  reg  [   4:0] a_step;
  reg  [DW-1:0] a_desc;
  reg           b_act;
  reg  [   4:0] b_step;
  reg  [DW-1:0] b_desc;
  reg           c_act;
  reg  [   4:0] c_step;
  reg  [DW-1:0] c_desc;
  reg           pend_vld;
  reg  [DW-2:0] pend_desc;
  reg           half;

  wire          a_last = a_act && (a_step == 5'd31);
  wire          b_last = b_act && (b_step == 5'd31);
  wire          c_last = c_act && (c_step == 5'd31);
  wire          can_load = !a_act || a_last;
  wire [DW-2:0] disp_desc = {disp_win, disp_prev, disp_main, disp_next};
  wire          load = can_load && (pend_vld || disp_vld);
  wire [DW-2:0] load_desc = pend_vld ? pend_desc : disp_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_act     <= 1'b0;
      a_step    <= 5'd0;
      a_desc    <= {DW{1'b0}};
      pend_vld  <= 1'b0;
      pend_desc <= {(DW - 1) {1'b0}};
      half      <= 1'b0;
    end else begin
      if (load) begin
        a_act  <= 1'b1;
        a_step <= 5'd0;
        a_desc <= {half, load_desc};
        half   <= !half;
      end else if (a_last) begin
        a_act <= 1'b0;
      end else if (a_act) begin
        a_step <= a_step + 5'd1;
      end

      if (pend_vld && can_load) begin
        pend_vld  <= disp_vld;
        pend_desc <= disp_desc;
      end else if (!pend_vld && disp_vld && !can_load) begin
        pend_vld  <= 1'b1;
        pend_desc <= disp_desc;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_act  <= 1'b0;
      b_step <= 5'd0;
      b_desc <= {DW{1'b0}};
      c_act  <= 1'b0;
      c_step <= 5'd0;
      c_desc <= {DW{1'b0}};
    end else begin
      if (a_last) begin
        b_act  <= 1'b1;
        b_step <= 5'd0;
        b_desc <= a_desc;
      end else if (b_last) begin
        b_act <= 1'b0;
      end else if (b_act) begin
        b_step <= b_step + 5'd1;
      end

      if (b_last) begin
        c_act  <= 1'b1;
        c_step <= 5'd0;
        c_desc <= b_desc;
      end else if (c_last) begin
        c_act <= 1'b0;
      end else if (c_act) begin
        c_step <= c_step + 5'd1;
      end
    end
  end

  // ===========================================================================
  // Window parameter sets
  // ===========================================================================
  wire [     63:0] a_p1;
  wire [     63:0] a_p2;
  wire [      2:0] a_k;
  wire [32*CW-1:0] a_c;
  wire [      2:0] a_r;
  wire [     63:0] a_bias;

  wire [     63:0] b_p1;
  wire [     63:0] b_p2;
  wire [      2:0] b_k;
  wire [32*CW-1:0] b_c;
  wire [      2:0] b_r;
  wire [     63:0] b_bias;

  wire [     63:0] c_p1;
  wire [     63:0] c_p2;
  wire [      2:0] c_k;
  wire [32*CW-1:0] c_c;
  wire [      2:0] c_r;
  wire [     63:0] c_bias;

  kkp_sdet_sets #(
      .CW(CW)
  ) u_sets (
      .clk        (clk),
      .rst_n      (rst_n),
      .prm_p1     (prm_p1),
      .prm_p2     (prm_p2),
      .prm_bias   (prm_bias),
      .prm_k      (prm_k),
      .prm_r      (prm_r),
      .prm_c      (prm_c),
      .disp       (disp_vld),
      .load       (load),
      .load_queued(pend_vld),
      .a_done     (a_last),
      .b_done     (b_last),
      .a_p1       (a_p1),
      .a_p2       (a_p2),
      .a_k        (a_k),
      .a_c        (a_c),
      .a_r        (a_r),
      .a_bias     (a_bias),
      .b_p1       (b_p1),
      .b_p2       (b_p2),
      .b_k        (b_k),
      .b_c        (b_c),
      .b_r        (b_r),
      .b_bias     (b_bias),
      .c_p1       (c_p1),
      .c_p2       (c_p2),
      .c_k        (c_k),
      .c_c        (c_c),
      .c_r        (c_r),
      .c_bias     (c_bias)
  );

  // ===========================================================================
  // Array reads, four cycles ahead of each recursion step
  // ===========================================================================
  wire [4:0] off_a = 5'd31 - a_step;
  wire [4:0] off_b = 5'd31 - b_step;
  wire [4:0] off_f = b_step;
  wire [4:0] off_c = c_step;

  wire gen_a = a_desc[D_WIN+3];
  wire [1:0] gen_b = b_desc[D_WIN+3+:2];
  wire [1:0] gen_c = c_desc[D_WIN+3+:2];

  // Baud n, then its two predecessors, which come from the head near the
  // window start and whose priors are unused. The forward recursions step
  // upwards on consecutive cycles, so they keep the predecessors from their
  // own earlier reads.
  reg [8:0] f_hist1;
  reg [8:0] f_hist2;
  reg [8:0] c_hist1;
  reg [8:0] c_hist2;

  wire [EW-1:0] a_e0 = next_body[{gen_a, off_a}];
  wire [8:0] a_e1 = (off_a != 5'd0) ? next_body[{gen_a, off_a-5'd1}][8:0] : next_head[{gen_a, 1'b1}][8:0];
  wire [8:0] a_e2 = (off_a > 5'd1) ? next_body[{gen_a, off_a-5'd2}][8:0] : next_head[{gen_a, off_a[0]}][8:0];
  wire [EW-1:0] b_e0 = main_body[{gen_b, off_b}];
  wire [8:0] b_e1 = (off_b != 5'd0) ? main_body[{gen_b, off_b-5'd1}][8:0] : main_head[{gen_b, 1'b1}][8:0];
  wire [8:0] b_e2 = (off_b > 5'd1) ? main_body[{gen_b, off_b-5'd2}][8:0] : main_head[{gen_b, off_b[0]}][8:0];
  wire [EW-1:0] f_e0 = prev_body[{gen_b, off_f}];
  wire [8:0] f_e1 = (off_f != 5'd0) ? f_hist1 : prev_head[{gen_b, 1'b1}][8:0];
  wire [8:0] f_e2 = (off_f != 5'd0) ? f_hist2 : prev_head[{gen_b, 1'b0}][8:0];
  wire [EW-1:0] c_e0 = main_body[{gen_c, off_c}];
  wire [8:0] c_e1 = (off_c != 5'd0) ? c_hist1 : main_head[{gen_c, 1'b1}][8:0];
  wire [8:0] c_e2 = (off_c != 5'd0) ? c_hist2 : main_head[{gen_c, 1'b0}][8:0];

  always @(posedge clk) begin
    f_hist1 <= f_e0[8:0];
    f_hist2 <= f_e1;
    c_hist1 <= c_e0[8:0];
    c_hist2 <= c_e1;
  end

  wire void_a = ({1'b0, off_a} >= a_desc[D_NEXT+:6]);
  wire void_b = ({1'b0, off_b} >= b_desc[D_MAIN+:6]);
  wire void_f = !b_desc[D_PREV];
  wire void_c = ({1'b0, off_c} >= c_desc[D_MAIN+:6]);

  wire [TAG_W-1:0] tag_a = {
    a_desc[D_HALF], a_desc[D_WIN+3+:2], a_e0[14:9], a_e0[8], off_a, (a_step == 5'd0)
  };
  wire [TAG_W-1:0] tag_b = {
    b_desc[D_HALF], b_desc[D_WIN+3+:2], b_e0[14:9], b_e0[8], off_b, (b_step == 5'd0)
  };
  wire [TAG_W-1:0] tag_f = {
    b_desc[D_HALF], b_desc[D_WIN+3+:2], f_e0[14:9], f_e0[8], off_f, (b_step == 5'd0)
  };
  wire [TAG_W-1:0] tag_c = {
    c_desc[D_HALF], c_desc[D_WIN+3+:2], c_e0[14:9], c_e0[8], off_c, (c_step == 5'd0)
  };

  // ===========================================================================
  // Branch metrics
  // ===========================================================================
  wire bm_a_first;
  wire bm_b_first;
  wire bm_f_first;
  wire bm_c_first;
  wire bm_a_vld;
  wire bm_b_vld;
  wire bm_f_vld;
  wire bm_c_vld;
  wire [TAG_W-1:0] bm_b_tag;
  wire [TAG_W-1:0] bm_c_tag;
  wire [32*GW-1:0] bm_a_gamma;
  wire [32*GW-1:0] bm_b_gamma;
  wire [32*GW-1:0] bm_f_gamma;
  wire [32*GW-1:0] bm_c_gamma;
  wire [2:0] bm_c_shift;

  /* verilator lint_off PINCONNECTEMPTY */  // only the forward recursion needs R, the warm-ups no tag
  kkp_sdet_bm #(
      .GW   (GW),
      .CW   (CW),
      .TAG_W(TAG_W),
      .FIRST(T_FIRST)
  ) u_bm_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_vld   (a_act),
      .in_void  (void_a),
      .in_clean (!(a_e0[8] | a_e1[8] | a_e2[8])),
      .in_y0    (a_e0[7:0]),
      .in_y1    (a_e1[7:0]),
      .in_y2    (a_e2[7:0]),
      .in_prior (a_e0[14:9]),
      .in_tag   (tag_a),
      .set_p1   (a_p1),
      .set_p2   (a_p2),
      .set_k    (a_k),
      .set_c    (a_c),
      .set_r    (a_r),
      .set_bias (a_bias),
      .nxt_first(bm_a_first),
      .out_vld  (bm_a_vld),
      .out_tag  (),
      .out_gamma(bm_a_gamma),
      .out_shift()
  );

  kkp_sdet_bm #(
      .GW   (GW),
      .CW   (CW),
      .TAG_W(TAG_W),
      .FIRST(T_FIRST)
  ) u_bm_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_vld   (b_act),
      .in_void  (void_b),
      .in_clean (!(b_e0[8] | b_e1[8] | b_e2[8])),
      .in_y0    (b_e0[7:0]),
      .in_y1    (b_e1[7:0]),
      .in_y2    (b_e2[7:0]),
      .in_prior (b_e0[14:9]),
      .in_tag   (tag_b),
      .set_p1   (b_p1),
      .set_p2   (b_p2),
      .set_k    (b_k),
      .set_c    (b_c),
      .set_r    (b_r),
      .set_bias (b_bias),
      .nxt_first(bm_b_first),
      .out_vld  (bm_b_vld),
      .out_tag  (bm_b_tag),
      .out_gamma(bm_b_gamma),
      .out_shift()
  );

  kkp_sdet_bm #(
      .GW   (GW),
      .CW   (CW),
      .TAG_W(TAG_W),
      .FIRST(T_FIRST)
  ) u_bm_f (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_vld   (b_act),
      .in_void  (void_f),
      .in_clean (!(f_e0[8] | f_e1[8] | f_e2[8])),
      .in_y0    (f_e0[7:0]),
      .in_y1    (f_e1[7:0]),
      .in_y2    (f_e2[7:0]),
      .in_prior (f_e0[14:9]),
      .in_tag   (tag_f),
      .set_p1   (b_p1),
      .set_p2   (b_p2),
      .set_k    (b_k),
      .set_c    (b_c),
      .set_r    (b_r),
      .set_bias (b_bias),
      .nxt_first(bm_f_first),
      .out_vld  (bm_f_vld),
      .out_tag  (),
      .out_gamma(bm_f_gamma),
      .out_shift()
  );

  kkp_sdet_bm #(
      .GW   (GW),
      .CW   (CW),
      .TAG_W(TAG_W),
      .FIRST(T_FIRST)
  ) u_bm_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_vld   (c_act),
      .in_void  (void_c),
      .in_clean (!(c_e0[8] | c_e1[8] | c_e2[8])),
      .in_y0    (c_e0[7:0]),
      .in_y1    (c_e1[7:0]),
      .in_y2    (c_e2[7:0]),
      .in_prior (c_e0[14:9]),
      .in_tag   (tag_c),
      .set_p1   (c_p1),
      .set_p2   (c_p2),
      .set_k    (c_k),
      .set_c    (c_c),
      .set_r    (c_r),
      .set_bias (c_bias),
      .nxt_first(bm_c_first),
      .out_vld  (bm_c_vld),
      .out_tag  (bm_c_tag),
      .out_gamma(bm_c_gamma),
      .out_shift(bm_c_shift)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Recursions
  // ===========================================================================
  wire [16*MW-1:0] bwu_metric;
  wire [16*MW-1:0] fwu_metric;
  wire [16*MW-1:0] bwd_in;
  wire [MW-1:0]    fwd_ref;
  wire [32*MW-1:0] fwd_cand;

  /* verilator lint_off PINCONNECTEMPTY */  // each recursion uses only the outputs its role needs
  kkp_sdet_acs #(
      .BACKWARD(1),
      .MW      (MW),
      .GW      (GW)
  ) u_bwu (
      .clk        (clk),
      .step       (bm_a_vld),
      .first_nxt  (bm_a_first),
      .init_metric({16 * MW{1'b0}}),
      .gamma      (bm_a_gamma),
      .in_metric  (),
      .in_state0  (),
      .cand       (),
      .metric     (bwu_metric)
  );

  kkp_sdet_acs #(
      .BACKWARD(1),
      .MW      (MW),
      .GW      (GW)
  ) u_bwd (
      .clk        (clk),
      .step       (bm_b_vld),
      .first_nxt  (bm_b_first),
      .init_metric(bwu_metric),
      .gamma      (bm_b_gamma),
      .in_metric  (bwd_in),
      .in_state0  (),
      .cand       (),
      .metric     ()
  );

  kkp_sdet_acs #(
      .BACKWARD(0),
      .MW      (MW),
      .GW      (GW)
  ) u_fwu (
      .clk        (clk),
      .step       (bm_f_vld),
      .first_nxt  (bm_f_first),
      .init_metric({16 * MW{1'b0}}),
      .gamma      (bm_f_gamma),
      .in_metric  (),
      .in_state0  (),
      .cand       (),
      .metric     (fwu_metric)
  );

  kkp_sdet_acs #(
      .BACKWARD(0),
      .MW      (MW),
      .GW      (GW)
  ) u_fwd (
      .clk        (clk),
      .step       (bm_c_vld),
      .first_nxt  (bm_c_first),
      .init_metric(fwu_metric),
      .gamma      (bm_c_gamma),
      .in_metric  (),
      .in_state0  (fwd_ref),
      .cand       (fwd_cand),
      .metric     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Backward metric store, two window halves
  // ===========================================================================
  wire [16*MW-1:0] beta_rd;

  kkp_ram_1r1w #(
      .WIDTH(16 * MW),
      .DEPTH(2 * W)
  ) u_beta (
      .clk  (clk),
      .wen  (bm_b_vld),
      .waddr({bm_b_tag[T_HALF], bm_b_tag[T_OFF+:5]}),
      .wdata(bwd_in),
      .ren  (bm_c_vld),
      .raddr({bm_c_tag[T_HALF], bm_c_tag[T_OFF+:5]}),
      .rdata(beta_rd)
  );

  // ===========================================================================
  // LLRs and output buffer
  // ===========================================================================
  wire       llr_we;
  wire [6:0] llr_addr;
  wire [5:0] llr_val;

  kkp_sdet_llr #(
      .MW(MW),
      .AW(7)
  ) u_llr (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (bm_c_vld),
      .in_cand (fwd_cand),
      .in_ref  (fwd_ref),
      .in_prior(bm_c_tag[T_PRIOR+:6]),
      .in_shift(bm_c_shift),
      .in_era  (bm_c_tag[T_ERA]),
      .in_addr ({bm_c_tag[T_GEN+:2], bm_c_tag[T_OFF+:5]}),
      .beta    (beta_rd),
      .out_we  (llr_we),
      .out_addr(llr_addr),
      .out_llr (llr_val)
  );

  reg [5:0] out_mem[0:4*W-1];

  always @(posedge clk) begin
    if (llr_we) begin
      out_mem[llr_addr] <= llr_val;
    end
  end

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_rd
      wire [4:0] off = rd_off + l;
      assign rd_llr[l*6+:6] = rd_en ? out_mem[{rd_gen, off}] : 6'd0;
    end
  endgenerate

endmodule
