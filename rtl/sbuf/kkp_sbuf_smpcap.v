// ============================================================================
// kkp_sbuf_smpcap.v : packed-stream sample capture into slots
// ============================================================================

module kkp_sbuf_smpcap #(
    parameter integer LANES  = 8,
    parameter integer SLOTS  = 4,
    parameter integer TAG_W  = 7,
    parameter integer SMP_AW = 13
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

    // fragment queue and the slots' allocation tags
    input  wire [           26:0] fq_ent0,
    input  wire [           26:0] fq_ent1,
    input  wire [            1:0] fq_avail,
    output reg  [            1:0] fq_adv,
    input  wire [SLOTS*TAG_W-1:0] slot_tag,

    // target snapshot
    output wire        tg_vld,
    output reg  [ 1:0] tg_slot,
    output reg  [23:0] tg_data,

    // stored fragment length
    output wire        fl_vld,
    output reg  [ 1:0] fl_slot,
    output reg         fl_second,
    output reg  [15:0] fl_len,

    // samples RAM write
    output wire                smp_wen,
    output reg  [         1:0] smp_slot,
    output reg  [  SMP_AW-1:0] smp_addr,
    output reg  [LANES*18-1:0] smp_wdata
);

  localparam integer HALF_W = LANES * 9;
  localparam integer LANE_SH = (LANES == 8) ? 3 : 2;
  localparam integer WORD_SH = LANE_SH + 1;
  localparam integer SLACK = 304;
  localparam integer SW = (SLOTS > 2) ? 2 : 1;

  // ------------------------------------------------------------------------
  // Fragment selection at pk_sof
  // ------------------------------------------------------------------------
  wire        e0_close = fq_ent0[19];
  wire        sof_now = pk_vld && pk_sof;
  /* verilator lint_off UNUSEDSIGNAL */  // close and last fields are for the LLR side
  reg  [26:0] sel_ent;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         sel_ok;

  always @(*) begin
    fq_adv  = 2'd0;
    sel_ent = fq_ent0;
    sel_ok  = 1'b0;
    if (fq_avail[0] && e0_close) begin
      if (sof_now && fq_avail[1]) begin
        fq_adv  = 2'd2;
        sel_ent = fq_ent1;
        sel_ok  = 1'b1;
      end else begin
        fq_adv = 2'd1;
      end
    end else if (sof_now && fq_avail[0]) begin
      fq_adv  = 2'd1;
      sel_ent = fq_ent0;
      sel_ok  = 1'b1;
    end
  end

  // ------------------------------------------------------------------------
  // Fragment geometry
  // ------------------------------------------------------------------------
  wire [12:0] sel_sb = sel_ent[12:0];
  wire sel_split = sel_ent[13];
  wire sel_second = sel_ent[15];
  wire [1:0] sel_slot = sel_ent[17:16];
  wire sel_drop = sel_ent[18];
  wire [TAG_W-1:0] sel_tag = sel_ent[26:20];
  wire [15:0] split_bits = {sel_sb, 3'b000};
  wire [15:0] frag_bits  = !sel_split ? 16'd36864 :
                             (sel_second ? 16'd36864 - split_bits : split_bits);
  wire [15:0] first_cap = split_bits + SLACK[15:0];
  wire [15:0] base_round = first_cap + ((16'd1 << WORD_SH) - 16'd1);
  /* verilator lint_off UNUSEDSIGNAL */  // the second fragment's base is below 4,688 words
  wire [15:0] sel_base = sel_second ? (base_round >> WORD_SH) : 16'd0;
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------
  // Stage 1 registers
  // ------------------------------------------------------------------------
  reg s1_vld;
  reg [3:0] s1_cnt;
  reg [LANES*8-1:0] s1_smp;
  reg [LANES-1:0] s1_era;
  reg s1_sof;
  reg s1_eof;

  reg ctx_act;
  reg ctx_drop;
  reg ctx_second;
  reg [1:0] ctx_slot;
  reg [TAG_W-1:0] ctx_tag;
  reg tg_req;
  reg [TAG_W-1:0] tg_tag;
  reg [SMP_AW-1:0] ctx_base;
  reg [15:0] ctx_cap;
  reg [13:0] grp_cnt;
  reg [HALF_W-1:0] low_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld     <= 1'b0;
      s1_cnt     <= 4'd0;
      s1_sof     <= 1'b0;
      s1_eof     <= 1'b0;
      ctx_act    <= 1'b0;
      ctx_drop   <= 1'b1;
      ctx_second <= 1'b0;
      ctx_slot   <= 2'd0;
      ctx_tag    <= {TAG_W{1'b0}};
      ctx_base   <= {SMP_AW{1'b0}};
      ctx_cap    <= 16'd0;
      tg_req     <= 1'b0;
      tg_tag     <= {TAG_W{1'b0}};
      tg_slot    <= 2'd0;
      tg_data    <= 24'd0;
    end else begin
      s1_vld <= pk_vld;
      s1_cnt <= pk_cnt;
      s1_sof <= pk_sof;
      s1_eof <= pk_eof;
      tg_req <= 1'b0;
      if (sof_now) begin
        ctx_act    <= 1'b1;
        ctx_drop   <= !sel_ok || sel_drop;
        ctx_second <= sel_second;
        ctx_slot   <= sel_slot;
        ctx_tag    <= sel_tag;
        ctx_base   <= sel_base[SMP_AW-1:0];
        ctx_cap    <= frag_bits + SLACK[15:0];
        tg_req     <= sel_ok && !sel_drop && !sel_second;
        tg_tag     <= sel_tag;
        tg_slot    <= sel_slot;
        tg_data    <= eq_tgt;
      end else if (s1_vld && s1_eof) begin
        ctx_act <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    s1_smp <= pk_smp;
    s1_era <= pk_era;
  end

  // ------------------------------------------------------------------------
  // Word assembly
  // ------------------------------------------------------------------------
  wire    [      13:0] grp = s1_sof ? 14'd0 : grp_cnt;
  wire    [      17:0] baud = {4'd0, grp} << LANE_SH;
  wire                 in_frag = ctx_act || s1_sof;
  wire                 keep = s1_vld && in_frag && !ctx_drop && (baud < {2'b00, ctx_cap});
  wire    [SMP_AW-1:0] word = ctx_base + grp[SMP_AW:1];
  wire                 last_low = (baud + LANES[17:0] >= {2'b00, ctx_cap});

  reg     [HALF_W-1:0] this_half;
  integer              l;

  always @(*) begin
    this_half = {HALF_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (s1_cnt > l[3:0]) begin
        this_half[l*9+:9] = {s1_era[l], s1_smp[l*8+:8]};
      end
    end
  end

  reg             smp_req;
  reg [TAG_W-1:0] smp_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_cnt  <= 14'd0;
      smp_req  <= 1'b0;
      smp_slot <= 2'd0;
      smp_tag  <= {TAG_W{1'b0}};
      smp_addr <= {SMP_AW{1'b0}};
    end else begin
      if (s1_vld) begin
        grp_cnt <= grp + 1'b1;
      end
      smp_req <= keep && (grp[0] || s1_eof || last_low);
      if (keep) begin
        smp_slot <= ctx_slot;
        smp_tag  <= ctx_tag;
        smp_addr <= word;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Stored length at the fragment end
  // ------------------------------------------------------------------------
  wire [     17:0] frag_end = baud + {14'd0, s1_cnt};
  wire             end_now = s1_vld && s1_eof && in_frag && !ctx_drop;

  reg              fl_req;
  reg  [TAG_W-1:0] fl_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_req    <= 1'b0;
      fl_slot   <= 2'd0;
      fl_tag    <= {TAG_W{1'b0}};
      fl_second <= 1'b0;
      fl_len    <= 16'd0;
    end else begin
      fl_req <= end_now;
      if (end_now) begin
        fl_slot   <= ctx_slot;
        fl_tag    <= ctx_tag;
        fl_second <= ctx_second;
        fl_len    <= (frag_end > {2'b00, ctx_cap}) ? ctx_cap : frag_end[15:0];
      end
    end
  end

  always @(posedge clk) begin
    if (keep && !grp[0]) begin
      low_half <= this_half;
    end
    if (keep) begin
      smp_wdata <= grp[0] ? {this_half, low_half} : {{HALF_W{1'b0}}, this_half};
    end
  end

  // ------------------------------------------------------------------------
  // Stale fragments
  // ------------------------------------------------------------------------
  // A fragment whose slot was reclaimed after its descriptor keeps its old
  // tag. Its writes and events are dropped here, one slot mux and one tag
  // compare each, while the capture itself runs on.
  wire [TAG_W-1:0] smp_now = slot_tag[smp_slot[SW-1:0]*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tg_now = slot_tag[tg_slot[SW-1:0]*TAG_W+:TAG_W];
  wire [TAG_W-1:0] fl_now = slot_tag[fl_slot[SW-1:0]*TAG_W+:TAG_W];

  assign smp_wen = smp_req && (smp_tag == smp_now);
  assign tg_vld  = tg_req && (tg_tag == tg_now);
  assign fl_vld  = fl_req && (fl_tag == fl_now);

endmodule
