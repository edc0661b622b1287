// ============================================================================
// kkp_sbuf_itd.v : iterative soft-detector feed
// ============================================================================

module kkp_sbuf_itd #(
    parameter integer LANES  = 8,
    parameter integer SMP_AW = 13
) (
    input wire clk,
    input wire rst_n,

    // job
    input  wire        it_start,
    input  wire [ 1:0] it_slot,
    input  wire        it_abort,
    output wire        it_done,
    output wire        it_busy,
    input  wire [23:0] it_desc_tgt,
    input  wire [15:0] it_desc_align0,
    input  wire [15:0] it_desc_align1,
    input  wire [15:0] it_desc_len0,
    input  wire [15:0] it_desc_len1,
    input  wire        it_desc_split,
    input  wire [12:0] it_desc_bytes,

    // samples region
    output wire                sr_en,
    output wire [  SMP_AW-1:0] sr_addr,
    input  wire [LANES*18-1:0] sr_data,

    // LLR region
    output wire          ir_req,
    output wire [   6:0] ir_col,
    input  wire          ir_gnt,
    input  wire          ir_vld,
    input  wire [2303:0] ir_data,
    output wire          iw_vld,
    output wire [   6:0] iw_col,
    output wire [2303:0] iw_data,
    input  wire          iw_rdy,

    // iterative soft detector
    output reg                it_pk_vld,
    output reg  [        3:0] it_pk_cnt,
    output reg  [LANES*8-1:0] it_pk_smp,
    output reg  [  LANES-1:0] it_pk_era,
    output reg                it_pk_sof,
    output reg                it_pk_eof,
    output wire [       23:0] it_tgt,
    output reg  [LANES*6-1:0] it_prior,
    input  wire               it_sd_vld,
    input  wire [        3:0] it_sd_cnt,
    input  wire [LANES*6-1:0] it_sd_llr,
    input  wire               it_sd_sof,
    input  wire               it_sd_eof
);

  localparam integer LLR_W = 6;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer WORD_SH = LANE_W + 1;
  localparam integer HALF_W = LANES * 9;
  localparam integer SKIP_W = $clog2(384 / LANES);
  localparam integer SLACK = 304;
  localparam integer LAT = (LANES == 8) ? 128 : 148;
  localparam integer SOF_GAP_N = LAT - 1;
  localparam [7:0] SOF_GAP = SOF_GAP_N[7:0];
  localparam [15:0] CW_BITS = 16'd36864;
  localparam [17:0] MARK_BITS = 18'd32;

  // group entry: samples, keep mask, first kept lane, kept count, count, sof, eof
  localparam integer ENT_SMP = 0;
  localparam integer ENT_KEEP = ENT_SMP + HALF_W;
  localparam integer ENT_FIRST = ENT_KEEP + LANES;
  localparam integer ENT_KCNT = ENT_FIRST + LANE_W;
  localparam integer ENT_CNT = ENT_KCNT + 4;
  localparam integer ENT_SOF = ENT_CNT + 4;
  localparam integer ENT_EOF = ENT_SOF + 1;
  localparam integer ENT_W = ENT_EOF + 1;
  localparam integer FIFO_DEPTH = 4;

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_SETUP = 3'd1;
  localparam [2:0] PH_LOAD = 3'd2;
  localparam [2:0] PH_RUN = 3'd3;
  localparam [2:0] PH_NEXT = 3'd4;
  localparam [2:0] PH_DRAIN = 3'd5;

  // ------------------------------------------------------------------------
  // Job
  // ------------------------------------------------------------------------
  reg [ 2:0] phase;
  reg        frag;
  reg [23:0] job_tgt;
  reg [15:0] job_align0;
  reg [15:0] job_align1;
  reg [15:0] job_len0;
  reg [15:0] job_len1;
  reg        job_split;
  reg [12:0] job_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_tgt    <= 24'd0;
      job_align0 <= 16'd0;
      job_align1 <= 16'd0;
      job_len0   <= 16'd0;
      job_len1   <= 16'd0;
      job_split  <= 1'b0;
      job_bytes  <= 13'd0;
    end else if (it_start) begin
      job_tgt    <= it_desc_tgt;
      job_align0 <= it_desc_align0;
      job_align1 <= it_desc_align1;
      job_len0   <= it_desc_len0;
      job_len1   <= it_desc_len1;
      job_split  <= it_desc_split;
      job_bytes  <= it_desc_bytes;
    end
  end

  assign it_tgt = job_tgt;

  // ------------------------------------------------------------------------
  // Fragment geometry
  // ------------------------------------------------------------------------
  // B / 48 is taken as ((B >> 4) * 171) >> 9, exact for B up to 4,352.
  wire [15:0] split_bits = {job_bytes, 3'b000};
  wire [15:0] bits0 = job_split ? split_bits : CW_BITS;
  wire [15:0] bits1 = CW_BITS - split_bits;
  /* verilator lint_off UNUSEDSIGNAL */  // low product bits fall below the quotient
  wire [12:0] bytes_less = job_bytes - 13'd1;
  wire [17:0] col1_prod = {9'd0, job_bytes[12:4]} * 18'd171;
  wire [17:0] last0_prod = {9'd0, bytes_less[12:4]} * 18'd171;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] col1_now = col1_prod[15:9];
  wire [6:0] last0_now = job_split ? last0_prod[15:9] : 7'd95;
  wire [5:0] col1_low = {col1_now[0], 5'd0} + {col1_now[1:0], 4'd0};
  wire [5:0] byte_rest = job_bytes[5:0] - col1_low;
  wire [SKIP_W-1:0] skip1_now;

  // fragment 1 starts at row 8 * byte_rest, a whole number of chunks
  generate
    if (LANES == 8) begin : g_skip8
      assign skip1_now = byte_rest;
    end else begin : g_skip4
      assign skip1_now = {byte_rest, 1'b0};
    end
  endgenerate
  wire [      15:0] base1_round = split_bits + SLACK[15:0] + ((16'd1 << WORD_SH) - 16'd1);
  /* verilator lint_off UNUSEDSIGNAL */  // the second base is below 4,688 words
  wire [      15:0] base1_word = base1_round >> WORD_SH;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [      17:0] geo_end0;
  reg  [      17:0] geo_end1;
  reg  [       6:0] geo_col1;
  reg  [       8:0] geo_row1;
  reg  [SKIP_W-1:0] geo_skip1;
  reg  [SMP_AW-1:0] geo_base1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_end0  <= 18'd0;
      geo_end1  <= 18'd0;
      geo_col1  <= 7'd0;
      geo_row1  <= 9'd0;
      geo_skip1 <= {SKIP_W{1'b0}};
      geo_base1 <= {SMP_AW{1'b0}};
    end else if (phase == PH_SETUP) begin
      geo_end0  <= {2'b00, bits0} + MARK_BITS;
      geo_end1  <= {2'b00, bits1} + MARK_BITS;
      geo_col1  <= col1_now;
      geo_row1  <= {byte_rest, 3'b000};
      geo_skip1 <= skip1_now;
      geo_base1 <= base1_word[SMP_AW-1:0];
    end
  end

  // ------------------------------------------------------------------------
  // Pass control
  // ------------------------------------------------------------------------
  wire fire;
  wire head_sof;
  wire head_eof;
  wire wb_done;
  wire second_left = job_split && (job_len1 != 16'd0);
  wire last_fire = fire && head_eof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PH_IDLE;
      frag  <= 1'b0;
    end else if (it_abort) begin
      phase <= PH_IDLE;
    end else begin
      case (phase)
        PH_IDLE: begin
          if (it_start) begin
            phase <= PH_SETUP;
            frag  <= 1'b0;
          end
        end
        PH_SETUP: begin
          if (job_len0 != 16'd0) begin
            phase <= PH_LOAD;
          end else if (second_left) begin
            phase <= PH_NEXT;
          end else begin
            phase <= PH_DRAIN;
          end
        end
        PH_LOAD, PH_RUN: begin
          if (last_fire) begin
            phase <= (!frag && second_left) ? PH_NEXT : PH_DRAIN;
          end else if (fire) begin
            phase <= PH_RUN;
          end
        end
        PH_NEXT: begin
          phase <= PH_LOAD;
          frag  <= 1'b1;
        end
        PH_DRAIN: begin
          if (wb_done) begin
            phase <= PH_IDLE;
          end
        end
        default: phase <= PH_IDLE;
      endcase
    end
  end

  assign it_busy = (phase != PH_IDLE);
  assign it_done = wb_done;

  wire              frag_begin0 = (phase == PH_SETUP) && (job_len0 != 16'd0);
  wire              frag_begin1 = (phase == PH_NEXT);
  wire              frag_begin = frag_begin0 || frag_begin1;

  // ------------------------------------------------------------------------
  // Group generator
  // ------------------------------------------------------------------------
  reg               gen_act;
  reg               gen_first;
  reg  [      15:0] gen_left;
  reg               gen_half;
  reg  [SMP_AW-1:0] gen_word;
  reg  [      17:0] gen_offset;
  reg  [      17:0] gen_end;

  reg               e1_vld;
  reg               e1_rd;
  reg  [SMP_AW-1:0] e1_addr;
  reg               e1_half;
  reg  [       3:0] e1_cnt;
  reg               e1_sof;
  reg               e1_eof;
  reg  [      17:0] e1_offset;
  reg  [      17:0] e1_end;

  reg               e2_vld;

  wire [       2:0] fifo_level;
  wire [       2:0] in_flight = fifo_level + {2'b00, e1_vld} + {2'b00, e2_vld};
  wire              emit = gen_act && (in_flight < FIFO_DEPTH[2:0]);
  wire              gen_last = (gen_left <= LANES[15:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_act    <= 1'b0;
      gen_first  <= 1'b0;
      gen_left   <= 16'd0;
      gen_half   <= 1'b0;
      gen_word   <= {SMP_AW{1'b0}};
      gen_offset <= 18'd0;
      gen_end    <= 18'd0;
    end else if (it_abort) begin
      gen_act <= 1'b0;
    end else if (frag_begin) begin
      gen_act    <= 1'b1;
      gen_first  <= 1'b1;
      gen_left   <= frag_begin1 ? job_len1 : job_len0;
      gen_half   <= 1'b0;
      gen_word   <= frag_begin1 ? geo_base1 : {SMP_AW{1'b0}};
      gen_offset <= 18'd0 - {2'b00, (frag_begin1 ? job_align1 : job_align0)};
      gen_end    <= frag_begin1 ? geo_end1 : {2'b00, bits0} + MARK_BITS;
    end else if (emit) begin
      gen_act    <= !gen_last;
      gen_first  <= 1'b0;
      gen_left   <= gen_left - LANES[15:0];
      gen_half   <= !gen_half;
      gen_word   <= gen_word + {{(SMP_AW - 1) {1'b0}}, gen_half};
      gen_offset <= gen_offset + LANES[17:0];
    end
  end

  // ------------------------------------------------------------------------
  // Samples read
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_vld <= 1'b0;
      e1_rd  <= 1'b0;
    end else begin
      e1_vld <= emit && !it_abort;
      e1_rd  <= emit && !it_abort && !gen_half;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      e1_addr   <= gen_word;
      e1_half   <= gen_half;
      e1_cnt    <= gen_last ? gen_left[3:0] : LANES[3:0];
      e1_sof    <= gen_first;
      e1_eof    <= gen_last;
      e1_offset <= gen_offset;
      e1_end    <= gen_end;
    end
  end

  assign sr_en   = e1_rd;
  assign sr_addr = e1_addr;

  // ------------------------------------------------------------------------
  // Placement of the group
  // ------------------------------------------------------------------------
  wire [ LANES-1:0] e1_keep;
  wire [LANE_W-1:0] e1_first;
  wire [       3:0] e1_count;

  kkp_sbuf_itd_place #(
      .LANES(LANES)
  ) u_place_in (
      .grp_offset(e1_offset),
      .grp_cnt   (e1_cnt),
      .data_end  (e1_end),
      .keep      (e1_keep),
      .first     (e1_first),
      .count     (e1_count)
  );

  reg              e2_half;
  reg [       3:0] e2_cnt;
  reg              e2_sof;
  reg              e2_eof;
  reg [ LANES-1:0] e2_keep;
  reg [LANE_W-1:0] e2_first;
  reg [       3:0] e2_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_vld <= 1'b0;
    end else begin
      e2_vld <= e1_vld && !it_abort;
    end
  end

  always @(posedge clk) begin
    if (e1_vld) begin
      e2_half  <= e1_half;
      e2_cnt   <= e1_cnt;
      e2_sof   <= e1_sof;
      e2_eof   <= e1_eof;
      e2_keep  <= e1_keep;
      e2_first <= e1_first;
      e2_count <= e1_count;
    end
  end

  // ------------------------------------------------------------------------
  // Word halves
  // ------------------------------------------------------------------------
  reg     [HALF_W-1:0] upper_half;
  reg     [HALF_W-1:0] e2_smp;
  integer              l;

  always @(posedge clk) begin
    if (e2_vld && !e2_half) begin
      upper_half <= sr_data[2*HALF_W-1:HALF_W];
    end
  end

  always @(*) begin
    e2_smp = e2_half ? upper_half : sr_data[HALF_W-1:0];
    for (l = 0; l < LANES; l = l + 1) begin
      if (e2_cnt <= l[3:0]) begin
        e2_smp[l*9+:9] = 9'd0;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Group FIFO
  // ------------------------------------------------------------------------
  reg [ENT_W-1:0] fifo_mem[0:FIFO_DEPTH-1];
  reg [2:0] fifo_wp;
  reg [2:0] fifo_rp;

  wire [ENT_W-1:0] fifo_in = {e2_eof, e2_sof, e2_cnt, e2_count, e2_first, e2_keep, e2_smp};
  wire fifo_vld = (fifo_wp != fifo_rp);
  wire [ENT_W-1:0] head = fifo_mem[fifo_rp[1:0]];

  assign fifo_level = fifo_wp - fifo_rp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wp <= 3'd0;
      fifo_rp <= 3'd0;
    end else if (it_abort) begin
      fifo_wp <= 3'd0;
      fifo_rp <= 3'd0;
    end else begin
      if (e2_vld) begin
        fifo_wp <= fifo_wp + 3'd1;
      end
      if (fire) begin
        fifo_rp <= fifo_rp + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (e2_vld) begin
      fifo_mem[fifo_wp[1:0]] <= fifo_in;
    end
  end

  wire [HALF_W-1:0] head_smp = head[ENT_SMP+:HALF_W];
  wire [ LANES-1:0] head_keep = head[ENT_KEEP+:LANES];
  wire [LANE_W-1:0] head_first = head[ENT_FIRST+:LANE_W];
  wire [       3:0] head_count = head[ENT_KCNT+:4];
  wire [       3:0] head_cnt = head[ENT_CNT+:4];

  assign head_sof = head[ENT_SOF];
  assign head_eof = head[ENT_EOF];

  // ------------------------------------------------------------------------
  // Priors
  // ------------------------------------------------------------------------
  wire [LANES*18-1:0] stage_data;
  wire [         4:0] stage_cnt;
  wire                stage_ready;

  kkp_sbuf_itd_prior #(
      .LANES(LANES)
  ) u_prior (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        ((phase == PH_LOAD) || (phase == PH_RUN)),
      .flush      (frag_begin || it_abort),
      .flush_col  (frag_begin1 ? geo_col1 : 7'd0),
      .flush_last (frag_begin1 ? 7'd95 : last0_now),
      .flush_skip (frag_begin1 ? geo_skip1 : {SKIP_W{1'b0}}),
      .take       (fire),
      .take_cnt   (head_count),
      .stage_data (stage_data),
      .stage_cnt  (stage_cnt),
      .stage_ready(stage_ready),
      .ir_req     (ir_req),
      .ir_col     (ir_col),
      .ir_gnt     (ir_gnt),
      .ir_vld     (ir_vld),
      .ir_data    (ir_data)
  );

  // ------------------------------------------------------------------------
  // Presentation
  // ------------------------------------------------------------------------
  reg  [7:0] sof_gap;
  reg        frag_open;

  wire       start_ok = (phase == PH_LOAD) && stage_ready && (sof_gap == SOF_GAP);
  wire       phase_ok = head_sof ? start_ok : (phase == PH_RUN);
  wire       close_now = it_abort && frag_open;

  assign fire = fifo_vld && !it_abort && phase_ok && (stage_cnt >= {1'b0, head_count});

  wire [LANES*18-1:0] prior_shift = stage_data << ({{(8 - LANE_W) {1'b0}}, head_first} * LLR_W);
  reg  [ LANES*6-1:0] prior_lanes;
  reg  [ LANES*8-1:0] smp_lanes;
  reg  [   LANES-1:0] era_lanes;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      prior_lanes[l*LLR_W+:LLR_W] = head_keep[l] ? prior_shift[l*LLR_W+:LLR_W] : {LLR_W{1'b0}};
      smp_lanes[l*8+:8]           = head_smp[l*9+:8];
      era_lanes[l]                = head_smp[l*9+8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_gap   <= SOF_GAP;
      frag_open <= 1'b0;
      it_pk_vld <= 1'b0;
      it_pk_sof <= 1'b0;
      it_pk_eof <= 1'b0;
      it_pk_cnt <= 4'd0;
    end else begin
      if (fire && head_sof) begin
        sof_gap <= 8'd0;
      end else if (sof_gap != SOF_GAP) begin
        sof_gap <= sof_gap + 8'd1;
      end
      if (close_now || (fire && head_eof)) begin
        frag_open <= 1'b0;
      end else if (fire && head_sof) begin
        frag_open <= 1'b1;
      end
      it_pk_vld <= fire || close_now;
      it_pk_sof <= fire && head_sof;
      it_pk_eof <= close_now || (fire && head_eof);
      it_pk_cnt <= close_now ? 4'd1 : head_cnt;
    end
  end

  // A closing group after an abort carries one zero baud
  always @(posedge clk) begin
    it_pk_smp <= close_now ? {(LANES * 8) {1'b0}} : smp_lanes;
    it_pk_era <= close_now ? {LANES{1'b0}} : era_lanes;
    it_prior  <= close_now ? {(LANES * 6) {1'b0}} : prior_lanes;
  end

  // ------------------------------------------------------------------------
  // Channel LLR write-back
  // ------------------------------------------------------------------------
  kkp_sbuf_itd_wb #(
      .LANES(LANES)
  ) u_wb (
      .clk       (clk),
      .rst_n     (rst_n),
      .pass_start(it_start),
      .kill      (it_abort),
      .tag_push  (fire && head_sof),
      .tag_frag  (frag),
      .pres_done (phase == PH_DRAIN),
      .align0    (job_align0),
      .align1    (job_align1),
      .end0      (geo_end0),
      .end1      (geo_end1),
      .col1      (geo_col1),
      .row1      (geo_row1),
      .done      (wb_done),
      .it_sd_vld (it_sd_vld),
      .it_sd_cnt (it_sd_cnt),
      .it_sd_llr (it_sd_llr),
      .it_sd_sof (it_sd_sof),
      .it_sd_eof (it_sd_eof),
      .iw_vld    (iw_vld),
      .iw_col    (iw_col),
      .iw_data   (iw_data),
      .iw_rdy    (iw_rdy)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the slot selects the RAMs outside the feed
  wire unused_slot = ^it_slot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
