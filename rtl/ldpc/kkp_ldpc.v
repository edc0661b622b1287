// ============================================================================
// kkp_ldpc.v : QC-LDPC decoder job server
// ============================================================================

// dj_slot is carried for the sector buffer and has no use inside the decoder
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module kkp_ldpc #(
    parameter integer SLOT_W = 2,
    parameter integer Z      = 384,
    parameter integer CH_W   = 6
) (
    input  wire              clk,
    input  wire              rst_n,
    // Job
    input  wire              dj_start,
    /* verilator lint_off UNUSEDSIGNAL */  // the sector buffer addresses the slot itself
    input  wire [SLOT_W-1:0] dj_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      31:0] dj_lba,
    input  wire [       3:0] dj_iters,
    input  wire              dj_final,
    input  wire [       2:0] dj_shift,
    input  wire              dj_abort,
    output wire              dj_done,
    output wire              dj_ok,
    output wire              dj_crc_ok,
    output wire [      11:0] dj_unsat,
    output wire [       3:0] dj_iters_used,
    // Channel LLR reads
    output wire              dl_req,
    output wire [       6:0] dl_col,
    output wire              dl_own,
    input  wire              dl_gnt,
    input  wire              dl_vld,
    input  wire [Z*CH_W-1:0] dl_data,
    // Decoded information columns
    output wire              dw_vld,
    output wire [       6:0] dw_col,
    output wire [     Z-1:0] dw_data,
    input  wire              dw_rdy,
    // Extrinsic LLR columns
    output wire              dx_vld,
    output wire [       6:0] dx_col,
    output wire [Z*CH_W-1:0] dx_data,
    input  wire              dx_rdy
);

  /* verilator lint_off UNUSEDPARAM */  // shared constant headers, each module uses a subset
  `include "kkp_defs.vh"
  `include "kkp_ldpc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COL_W = KKP_COL_W;
  localparam integer CNT_W = COL_W + 1;
  localparam integer LAST_COL_I = KKP_COLS - 1;
  localparam [CNT_W-1:0] ALL_COLS = KKP_COLS[CNT_W-1:0];
  localparam [CNT_W-1:0] INFO_COLS = KKP_INFO_COLS[CNT_W-1:0];
  localparam [CNT_W-1:0] LAST_COL = LAST_COL_I[CNT_W-1:0];
  localparam [DC_CRED_W-1:0] AHEAD = DC_OUT_AHEAD[DC_CRED_W-1:0];
  localparam integer X_W = COL_W + Z * CH_W;
  localparam integer W_W = COL_W + Z;
  localparam integer LVL_W = $clog2(DC_OUT_DEPTH + 1);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_DEC = 3'd2;
  localparam [2:0] ST_OUT = 3'd3;
  localparam [2:0] ST_SWEEP = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  // ===========================================================================
  // Job state
  // ===========================================================================
  reg  [ 2:0] state;
  reg  [31:0] job_lba;
  reg  [ 3:0] job_iters;
  reg         job_final;
  reg  [ 2:0] job_shift;
  reg         job_ok;
  reg         job_xmode;
  reg  [ 3:0] job_used;
  reg  [11:0] job_unsat;
  wire        running;
  wire        kill;
  wire        take;
  wire        dec_done;
  wire        dec_ok;
  wire [ 3:0] dec_used;
  wire        swp_done;
  wire [11:0] swp_unsat;
  wire        crc_ok;
  reg         dec_start;
  reg         swp_start;
  reg         out_init;
  wire        load_last;
  wire        out_end;

  assign running = (state != ST_IDLE) && (state != ST_DONE);
  assign kill    = dj_abort && running;
  assign take    = dj_start && (!running || dj_abort);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      job_lba   <= 32'd0;
      job_iters <= 4'd1;
      job_final <= 1'b0;
      job_shift <= 3'd0;
      job_ok    <= 1'b0;
      job_xmode <= 1'b0;
      job_used  <= 4'd0;
      job_unsat <= 12'd0;
      dec_start <= 1'b0;
      swp_start <= 1'b0;
      out_init  <= 1'b0;
    end else begin
      dec_start <= 1'b0;
      swp_start <= 1'b0;
      out_init  <= 1'b0;
      if (take) begin
        state     <= ST_LOAD;
        job_lba   <= dj_lba;
        job_iters <= (dj_iters == 4'd0) ? 4'd1 : dj_iters;
        job_final <= dj_final;
        job_shift <= dj_shift;
      end else if (kill) begin
        state <= ST_IDLE;
      end else begin
        case (state)
          ST_LOAD: begin
            if (load_last) begin
              state     <= ST_DEC;
              dec_start <= 1'b1;
            end
          end
          ST_DEC: begin
            if (dec_done) begin
              state     <= ST_OUT;
              out_init  <= 1'b1;
              job_ok    <= dec_ok;
              job_used  <= dec_used;
              job_xmode <= !dec_ok && !job_final;
            end
          end
          ST_OUT: begin
            if (out_end) begin
              state     <= job_ok ? ST_DONE : ST_SWEEP;
              swp_start <= !job_ok;
              job_unsat <= 12'd0;
            end
          end
          // A pass that ran out of iterations on a codeword has converged
          ST_SWEEP: begin
            if (swp_done) begin
              state     <= ST_DONE;
              job_ok    <= (swp_unsat == 12'd0);
              job_unsat <= swp_unsat;
            end
          end
          ST_DONE: state <= ST_IDLE;
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  assign dj_done       = (state == ST_DONE);
  assign dj_ok         = job_ok;
  assign dj_crc_ok     = crc_ok;
  assign dj_unsat      = job_unsat;
  assign dj_iters_used = job_used;

  // ===========================================================================
  // Channel LLR requests and returns
  // ===========================================================================
  reg  [    CNT_W-1:0] req_col;
  reg  [    CNT_W-1:0] beat_col;
  reg  [    CNT_W-1:0] owed;
  reg  [    CNT_W-1:0] discard;
  reg  [DC_CRED_W-1:0] cred_x;
  reg  [DC_CRED_W-1:0] cred_w;
  reg                  beat_vld_s0;
  reg  [   Z*CH_W-1:0] beat_data_s0;
  wire                 req_load;
  wire                 req_out;
  wire                 grant;
  wire                 beat_take;
  wire [    CNT_W-1:0] owed_next;

  assign req_load = (state == ST_LOAD) && (req_col < ALL_COLS);
  assign req_out   = (state == ST_OUT) && !out_init && job_xmode && (req_col < ALL_COLS) &&
      (cred_x < AHEAD) &&
      ((req_col >= INFO_COLS) || (cred_w < AHEAD));
  assign dl_req = req_load || req_out;
  assign dl_col = req_col[COL_W-1:0];
  assign dl_own = (state == ST_OUT);
  assign grant = dl_req && dl_gnt;
  assign owed_next = owed + {{(CNT_W - 1) {1'b0}}, grant} - {{(CNT_W - 1) {1'b0}}, dl_vld};
  assign beat_take = dl_vld && (discard == {CNT_W{1'b0}}) && !kill;

  // Every granted column returns even after an abort, so returns are counted
  // and those owed at an abort are dropped ahead of the next pass's.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_col     <= {CNT_W{1'b0}};
      owed        <= {CNT_W{1'b0}};
      discard     <= {CNT_W{1'b0}};
      beat_vld_s0 <= 1'b0;
    end else begin
      owed        <= owed_next;
      beat_vld_s0 <= beat_take;
      if (kill) begin
        discard <= owed_next;
      end else if (dl_vld && (discard != {CNT_W{1'b0}})) begin
        discard <= discard - 1'b1;
      end
      if (take || dec_done) begin
        req_col <= {CNT_W{1'b0}};
      end else if (grant) begin
        req_col <= req_col + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      beat_data_s0 <= dl_data;
    end
  end

  // ===========================================================================
  // Load
  // ===========================================================================
  reg  [   Z*DC_APP_W-1:0] ld_app;
  integer k;

  always @(*) begin
    for (k = 0; k < Z; k = k + 1) begin
      ld_app[k*DC_APP_W+:DC_APP_W] = {
        {(DC_APP_W - CH_W) {beat_data_s0[k*CH_W+CH_W-1]}}, beat_data_s0[k*CH_W+:CH_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_col <= {CNT_W{1'b0}};
    end else if (take || out_init) begin
      beat_col <= {CNT_W{1'b0}};
    end else if (beat_vld_s0 && running) begin
      beat_col <= beat_col + 1'b1;
    end
  end

  assign load_last = (state == ST_LOAD) && beat_vld_s0 && (beat_col == LAST_COL);

  // ===========================================================================
  // Write-out reads
  // ===========================================================================
  reg  [     CNT_W-1:0] iss_col;
  reg                   out_vld_s1;
  reg                   out_vld_s2;
  reg                   out_vld_s3;
  reg  [     COL_W-1:0] out_col_s1;
  reg  [     COL_W-1:0] out_col_s2;
  reg  [     COL_W-1:0] out_col_s3;
  reg  [    Z*CH_W-1:0] ch_s1;
  reg  [    Z*CH_W-1:0] ch_s2;
  reg  [    Z*CH_W-1:0] ch_s3;
  wire                  self_issue;
  wire                  out_ren_s0;
  wire [     COL_W-1:0] out_col_s0;
  wire [Z*DC_APP_W-1:0] app_s3;
  wire                  res_vld_s4;
  wire [     COL_W-1:0] res_col_s4;
  wire [    Z*CH_W-1:0] res_ext_s4;
  wire [         Z-1:0] res_info_s4;

  assign self_issue = (state == ST_OUT) && !out_init && !job_xmode && (iss_col < INFO_COLS) &&
      (cred_w < AHEAD);
  assign out_ren_s0 = ((state == ST_OUT) && job_xmode && beat_vld_s0) || self_issue;
  assign out_col_s0 = job_xmode ? beat_col[COL_W-1:0] : iss_col[COL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_col    <= {CNT_W{1'b0}};
      out_vld_s1 <= 1'b0;
      out_vld_s2 <= 1'b0;
      out_vld_s3 <= 1'b0;
    end else begin
      out_vld_s1 <= out_ren_s0 && !kill;
      out_vld_s2 <= out_vld_s1 && !kill;
      out_vld_s3 <= out_vld_s2 && !kill;
      if (out_init) begin
        iss_col <= {CNT_W{1'b0}};
      end else if (self_issue) begin
        iss_col <= iss_col + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    out_col_s1 <= out_col_s0;
    out_col_s2 <= out_col_s1;
    out_col_s3 <= out_col_s2;
    ch_s1      <= beat_data_s0;
    ch_s2      <= ch_s1;
    ch_s3      <= ch_s2;
  end

  kkp_ldpc_core #(
      .Z     (Z),
      .APP_W (DC_APP_W),
      .COL_W (COL_W),
      .ITER_W(DC_ITER_W),
      .UNS_W (KKP_UNSAT_W)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .dc_kill      (kill),
      .dc_dec_start (dec_start),
      .dc_dec_iters (job_iters),
      .dc_dec_done  (dec_done),
      .dc_dec_ok    (dec_ok),
      .dc_dec_used  (dec_used),
      .dc_swp_start (swp_start),
      .dc_swp_done  (swp_done),
      .dc_swp_unsat (swp_unsat),
      .dc_ld_wen    ((state == ST_LOAD) && beat_vld_s0),
      .dc_ld_col    (beat_col[COL_W-1:0]),
      .dc_ld_app    (ld_app),
      .dc_out_ren_s0(out_ren_s0),
      .dc_out_col_s0(out_col_s0),
      .dc_app_s3    (app_s3)
  );

  kkp_ldpc_out #(
      .Z    (Z),
      .APP_W(DC_APP_W),
      .CH_W (CH_W),
      .COL_W(COL_W)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .dc_kill   (kill),
      .dc_init   (out_init),
      .dc_lba    (job_lba),
      .dc_shift  (job_shift),
      .dc_vld_s3 (out_vld_s3),
      .dc_col_s3 (out_col_s3),
      .dc_app_s3 (app_s3),
      .dc_ch_s3  (ch_s3),
      .dc_vld_s4 (res_vld_s4),
      .dc_col_s4 (res_col_s4),
      .dc_ext_s4 (res_ext_s4),
      .dc_info_s4(res_info_s4),
      .dc_crc_ok (crc_ok)
  );

  // ===========================================================================
  // Output FIFOs
  // ===========================================================================
  reg              flushing;
  wire             x_push;
  wire             w_push;
  /* verilator lint_off UNUSEDSIGNAL */  // credits keep both FIFOs from filling, the checker asserts it
  wire             x_in_rdy;
  wire             w_in_rdy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             x_out_vld;
  wire             w_out_vld;
  wire [  X_W-1:0] x_out_data;
  wire [  W_W-1:0] w_out_data;
  wire [LVL_W-1:0] x_level;
  wire [LVL_W-1:0] w_level;
  wire             x_fire;
  wire             w_fire;
  wire             w_claim;

  assign x_push = res_vld_s4 && job_xmode && !kill;
  assign w_push = res_vld_s4 && ({1'b0, res_col_s4} < INFO_COLS) && !kill;

  kkp_fifo #(
      .WIDTH(X_W),
      .DEPTH(DC_OUT_DEPTH)
  ) u_x_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (x_push),
      .in_rdy  (x_in_rdy),
      .in_data ({res_col_s4, res_ext_s4}),
      .out_vld (x_out_vld),
      .out_rdy (dx_rdy || flushing),
      .out_data(x_out_data),
      .level   (x_level)
  );

  kkp_fifo #(
      .WIDTH(W_W),
      .DEPTH(DC_OUT_DEPTH)
  ) u_w_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (w_push),
      .in_rdy  (w_in_rdy),
      .in_data ({res_col_s4, res_info_s4}),
      .out_vld (w_out_vld),
      .out_rdy (dw_rdy || flushing),
      .out_data(w_out_data),
      .level   (w_level)
  );

  assign dx_vld  = x_out_vld && !flushing;
  assign dx_col  = x_out_data[X_W-1-:COL_W];
  assign dx_data = x_out_data[Z*CH_W-1:0];
  assign dw_vld  = w_out_vld && !flushing;
  assign dw_col  = w_out_data[W_W-1-:COL_W];
  assign dw_data = w_out_data[Z-1:0];
  assign x_fire  = dx_vld && dx_rdy;
  assign w_fire  = dw_vld && dw_rdy;
  assign w_claim = (req_out && dl_gnt && (req_col < INFO_COLS)) || self_issue;

  // An abort leaves entries behind; they are popped here and never shown
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing <= 1'b0;
      cred_x   <= {DC_CRED_W{1'b0}};
      cred_w   <= {DC_CRED_W{1'b0}};
    end else begin
      if (kill) begin
        flushing <= 1'b1;
      end else if (!x_out_vld && !w_out_vld && (x_level == {LVL_W{1'b0}}) &&
                   (w_level == {LVL_W{1'b0}}) && !res_vld_s4) begin
        flushing <= 1'b0;
      end
      if (kill) begin
        cred_x <= {DC_CRED_W{1'b0}};
        cred_w <= {DC_CRED_W{1'b0}};
      end else begin
        cred_x <= cred_x + {{(DC_CRED_W - 1) {1'b0}}, req_out && dl_gnt} -
            {{(DC_CRED_W - 1) {1'b0}}, x_fire};
        cred_w <= cred_w + {{(DC_CRED_W - 1) {1'b0}}, w_claim} - {{(DC_CRED_W - 1) {1'b0}}, w_fire};
      end
    end
  end

  assign out_end = (state == ST_OUT) && !out_init && (cred_x == {DC_CRED_W{1'b0}}) &&
      (cred_w == {DC_CRED_W{1'b0}}) && (job_xmode ? (req_col == ALL_COLS) : (iss_col == INFO_COLS));

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
