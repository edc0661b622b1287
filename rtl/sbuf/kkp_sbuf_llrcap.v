// ============================================================================
// kkp_sbuf_llrcap.v : LLR placement and column assembly
// ============================================================================

module kkp_sbuf_llrcap #(
    parameter integer LANES = 8,
    parameter integer SLOTS = 4,
    parameter integer TAG_W = 7
) (
    input wire clk,
    input wire rst_n,

    // LLR stream
    input wire               sd_vld,
    input wire [        3:0] sd_cnt,
    input wire [LANES*6-1:0] sd_llr,
    input wire               sd_sof,
    input wire               sd_eof,

    // sync events
    input wire        sm_align,
    input wire [15:0] sm_align_idx,
    input wire        sm_align_rec,
    input wire        sm_fail,

    // fragment queue and the slots' allocation tags
    input  wire [           26:0] fq_ent0,
    input  wire [           26:0] fq_ent1,
    input  wire [            1:0] fq_avail,
    output wire [            1:0] fq_adv,
    input  wire [SLOTS*TAG_W-1:0] slot_tag,

    // fragment outcome
    output wire        fe_vld,
    output reg  [ 1:0] fe_slot,
    output reg         fe_second,
    output reg         fe_close,
    output reg         fe_fail,
    output reg         fe_rec,
    output reg         fe_trunc,
    output reg  [15:0] fe_idx,

    // sector capture done
    output wire       sx_vld,
    output reg  [1:0] sx_slot,

    // LLR RAM write
    output wire          lw_en,
    output wire [   1:0] lw_slot,
    output wire [   6:0] lw_col,
    output wire [2303:0] lw_data,

    // staging mirror of the owner slot's columns
    input  wire          sg_own,
    input  wire [   1:0] sg_slot,
    output wire          sg_wr,
    output wire [   6:0] sg_wr_col,
    output wire [2303:0] sg_wr_data
);

  localparam integer LLR_W = 6;
  localparam integer LANE_SH = (LANES == 8) ? 3 : 2;
  localparam integer CHUNKS = 384 / LANES;
  // Outcomes wait from the sync-mark detector to the fragment's last LLR
  // group, about LAT cycles, and fragments may end five cycles apart.
  localparam integer SQ_PW = 5;
  localparam integer SQ_DEPTH = 1 << SQ_PW;
  localparam [17:0] SM2_AT = 18'd1024;
  localparam [17:0] SM2_END = 18'd1056;
  localparam integer SW = (SLOTS > 2) ? 2 : 1;
  localparam [26:0] ENT_NONE = {{TAG_W{1'b0}}, 2'b01, 18'd0};

  // ------------------------------------------------------------------------
  // Sync outcome queue: {fail, rec, idx}
  // ------------------------------------------------------------------------
  reg  [   17:0] sq_mem                             [0:SQ_DEPTH-1];
  reg  [SQ_PW:0] sq_wp;
  reg  [SQ_PW:0] sq_rp;
  wire           sq_vld = (sq_wp != sq_rp);
  wire [   17:0] sq_head = sq_mem[sq_rp[SQ_PW-1:0]];
  wire           sq_fail = sq_head[17];
  wire           sq_rec = sq_head[16];
  wire [   15:0] sq_idx = sq_head[15:0];
  wire           sq_push = sm_align || sm_fail;
  wire           sq_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_wp <= {(SQ_PW + 1) {1'b0}};
      sq_rp <= {(SQ_PW + 1) {1'b0}};
    end else begin
      if (sq_push) begin
        sq_mem[sq_wp[SQ_PW-1:0]] <= {!sm_align, sm_align_rec, sm_align_idx};
        sq_wp <= sq_wp + 1'b1;
      end
      if (sq_pop) begin
        sq_rp <= sq_rp + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Stage 1 input registers
  // ------------------------------------------------------------------------
  reg               s1_vld;
  reg [        3:0] s1_cnt;
  reg [LANES*6-1:0] s1_llr;
  reg               s1_sof;
  reg               s1_eof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld <= 1'b0;
      s1_cnt <= 4'd0;
      s1_sof <= 1'b0;
      s1_eof <= 1'b0;
    end else begin
      s1_vld <= sd_vld;
      s1_cnt <= sd_cnt;
      s1_sof <= sd_vld && sd_sof;
      s1_eof <= sd_vld && sd_eof;
    end
  end

  always @(posedge clk) begin
    s1_llr <= sd_llr;
  end

  // ------------------------------------------------------------------------
  // Fragment context
  // ------------------------------------------------------------------------
  reg ctx_act;
  reg ctx_eof;
  reg [26:0] ctx_ent;
  reg [15:0] ctx_bcnt;
  reg ctx_lastbit;
  reg ctx_orphan;
  reg fe_req;
  reg [TAG_W-1:0] fe_tag;

  wire e0_close = fq_ent0[19];
  wire close_now = !ctx_act && fq_avail[0] && e0_close;
  wire sel_ok = close_now ? fq_avail[1] : fq_avail[0];
  wire [26:0] sel_ent = close_now ? fq_ent1 : fq_ent0;
  wire sof_now = s1_sof;
  wire act_now = ctx_act || sof_now;
  wire [26:0] cur_ent = sof_now ? (sel_ok ? sel_ent : ENT_NONE) : ctx_ent;
  wire cur_orph = sof_now ? !sel_ok : ctx_orphan;

  wire [12:0] cur_sb = cur_ent[12:0];
  wire cur_split = cur_ent[13];
  wire cur_last = cur_ent[14];
  wire cur_second = cur_ent[15];
  wire [1:0] cur_slot = cur_ent[17:16];
  wire cur_drop = cur_ent[18];
  wire [TAG_W-1:0] cur_tag = cur_ent[26:20];

  // Geometry is registered at the fragment start. The first group of a fragment
  // is never placed, because its data starts after the preamble and SM1.
  wire [15:0] split_bits = {cur_sb, 3'b000};
  wire [15:0] frag_bits  = !cur_split ? 16'd36864 :
                             (cur_second ? 16'd36864 - split_bits : split_bits);
  reg [15:0] frag_pos;
  reg [17:0] data_end;

  // ------------------------------------------------------------------------
  // Lane placement
  // ------------------------------------------------------------------------
  wire [15:0] b0 = sof_now ? 16'd0 : ctx_bcnt;
  wire aligned = sq_vld && !sq_fail;

  // d0 = b0 - sq_idx, registered from the next values of both
  wire [SQ_PW-1:0] sq_rp_nx = sq_rp[SQ_PW-1:0] + {{(SQ_PW - 1) {1'b0}}, sq_pop};
  wire [15:0] sq_idx_nx = (sq_push && (sq_wp[SQ_PW-1:0] == sq_rp_nx)) ? sm_align_idx :
      sq_mem[sq_rp_nx][15:0];
  wire [15:0] bcnt_nx = (s1_vld && act_now) ? b0 + {12'd0, s1_cnt} : ctx_bcnt;
  wire [15:0] b0_nx = (sd_vld && sd_sof) ? 16'd0 : bcnt_nx;
  reg [17:0] d0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0 <= 18'd0;
    end else begin
      d0 <= {2'b00, b0_nx} - {2'b00, sq_idx_nx};
    end
  end

  reg [LANES-1:0] keep;
  reg [LANE_SH-1:0] lo;
  reg [17:0] d_lo;
  reg last_now;
  reg [17:0] d_l;
  integer l;

  always @(*) begin
    keep     = {LANES{1'b0}};
    lo       = {LANE_SH{1'b0}};
    d_lo     = 18'd0;
    last_now = 1'b0;
    d_l      = 18'd0;
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      d_l = d0 + l[17:0];
      if (s1_vld && ctx_act && !sof_now && !ctx_ent[18] && aligned && (s1_cnt > l[3:0]) && !d_l[17]
                && ((d_l < SM2_AT) || ((d_l >= SM2_END) && (d_l < data_end)))) begin
        keep[l] = 1'b1;
        lo      = l[LANE_SH-1:0];
        d_lo    = d_l;
        if (d_l == data_end - 18'd1) begin
          last_now = 1'b1;
        end
      end
    end
  end

  wire [15:0] p0_full = frag_pos + d_lo[15:0] - ((d_lo >= SM2_END) ? 16'd32 : 16'd0);

  // ------------------------------------------------------------------------
  // Fragment completion
  // ------------------------------------------------------------------------
  wire eof_any   = ctx_eof || (s1_vld && s1_eof);
  wire late_sof  = ctx_act && sof_now;
  wire complete  = act_now && !late_sof && eof_any && sq_vld;
  wire forced    = late_sof;

  assign sq_pop = complete;
  assign fq_adv = {1'b0, close_now} + {1'b0, (complete && !cur_orph) || (forced && !ctx_orphan)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_act     <= 1'b0;
      ctx_eof     <= 1'b0;
      ctx_ent     <= ENT_NONE;
      ctx_bcnt    <= 16'd0;
      ctx_lastbit <= 1'b0;
      ctx_orphan  <= 1'b0;
      frag_pos    <= 16'd0;
      data_end    <= 18'd0;
      fe_req      <= 1'b0;
      fe_tag      <= {TAG_W{1'b0}};
      fe_slot     <= 2'd0;
      fe_second   <= 1'b0;
      fe_idx      <= 16'd0;
      fe_close    <= 1'b0;
      fe_fail     <= 1'b0;
      fe_rec      <= 1'b0;
      fe_trunc    <= 1'b0;
    end else begin
      // context
      if (sof_now) begin
        ctx_act     <= 1'b1;
        ctx_ent     <= cur_ent;
        ctx_orphan  <= cur_orph;
        frag_pos    <= (cur_split && cur_second) ? split_bits : 16'd0;
        data_end    <= {2'b00, frag_bits} + 18'd32;
        ctx_eof     <= s1_eof;
        ctx_lastbit <= last_now;
      end else if (complete) begin
        ctx_act <= 1'b0;
        ctx_eof <= 1'b0;
      end else begin
        ctx_eof     <= eof_any && ctx_act;
        ctx_lastbit <= ctx_lastbit || last_now;
      end
      ctx_bcnt <= bcnt_nx;
      if (sof_now && complete) begin
        ctx_act <= 1'b0;
      end

      // outcome event
      fe_req <= 1'b0;
      if (complete || forced) begin
        fe_req    <= !(forced ? ctx_ent[18] : cur_drop);
        fe_slot   <= forced ? ctx_ent[17:16] : cur_slot;
        fe_tag    <= forced ? ctx_ent[26:20] : cur_tag;
        fe_second <= forced ? ctx_ent[15] : cur_second;
        fe_idx    <= (forced || sq_fail) ? 16'd0 : sq_idx;
        fe_close  <= 1'b0;
        fe_fail   <= forced || sq_fail;
        fe_rec    <= !forced && sq_rec && !sq_fail;
        fe_trunc  <= !forced && !sq_fail && !(ctx_lastbit || last_now);
      end else if (close_now) begin
        fe_req    <= !fq_ent0[18];
        fe_slot   <= fq_ent0[17:16];
        fe_tag    <= fq_ent0[26:20];
        fe_second <= 1'b1;
        fe_idx    <= 16'd0;
        fe_close  <= 1'b1;
        fe_fail   <= 1'b0;
        fe_rec    <= 1'b0;
        fe_trunc  <= 1'b0;
      end
    end
  end

  // end of a sector's capture
  wire       end_s1   = (close_now && !fq_ent0[18])
                          || (complete && cur_last && !cur_drop)
                          || (forced && ctx_ent[14] && !ctx_ent[18]);
  wire [1:0] end_slot = close_now ? fq_ent0[17:16] : (forced ? ctx_ent[17:16] : cur_slot);
  wire [TAG_W-1:0] end_tag = close_now ? fq_ent0[26:20] : (forced ? ctx_ent[26:20] : cur_tag);

  // ------------------------------------------------------------------------
  // Stage 2 registers
  // ------------------------------------------------------------------------
  reg s2_vld;
  reg [1:0] s2_slot;
  reg [LANES*6-1:0] s2_llr;
  reg [LANES-1:0] s2_mask;
  reg [LANE_SH-1:0] s2_lo;
  reg [15:0] s2_p0;
  reg s2_end;
  reg [1:0] s2_end_slot;
  reg [TAG_W-1:0] s2_tag;
  reg [TAG_W-1:0] s2_end_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_vld      <= 1'b0;
      s2_slot     <= 2'd0;
      s2_mask     <= {LANES{1'b0}};
      s2_lo       <= {LANE_SH{1'b0}};
      s2_p0       <= 16'd0;
      s2_end      <= 1'b0;
      s2_end_slot <= 2'd0;
      s2_tag      <= {TAG_W{1'b0}};
      s2_end_tag  <= {TAG_W{1'b0}};
    end else begin
      s2_vld      <= |keep;
      s2_end      <= end_s1;
      s2_end_slot <= end_slot;
      s2_end_tag  <= end_tag;
      if (|keep) begin
        s2_slot <= ctx_ent[17:16];
        s2_tag  <= ctx_ent[26:20];
        s2_mask <= keep;
        s2_lo   <= lo;
        s2_p0   <= p0_full;
      end
    end
  end

  always @(posedge clk) begin
    if (|keep) begin
      s2_llr <= s1_llr;
    end
  end

  // ------------------------------------------------------------------------
  // Column, chunk and lane shift
  // ------------------------------------------------------------------------
  // Column is p0 / 384, taken as ((p0 >> 7) * 683) >> 11, exact below 36,864.
  /* verilator lint_off UNUSEDSIGNAL */  // low product bits fall below the column number
  wire [        17:0] col_prod = {9'd0, s2_p0[15:7]} * 18'd683;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         6:0] col = col_prod[17:11];
  wire [         8:0] col_start = {col[0], 8'd0} + {col[1:0], 7'd0};
  wire [         8:0] row = s2_p0[8:0] - col_start;
  wire [         8:0] chunk = row >> LANE_SH;
  wire [ LANE_SH-1:0] off = row[LANE_SH-1:0];

  wire [LANES*12-1:0] wide_llr = {{(LANES * 6) {1'b0}}, s2_llr >> ({3'd0, s2_lo} * 6'd6)};
  wire [ 2*LANES-1:0] wide_mask = {{LANES{1'b0}}, s2_mask >> s2_lo};
  wire [LANES*12-1:0] pl_llr = wide_llr << ({3'd0, off} * 6'd6);
  wire [ 2*LANES-1:0] pl_mask = wide_mask << off;
  wire                col_cross = (chunk == CHUNKS[8:0] - 9'd1) && |pl_mask[2*LANES-1:LANES];

  // ------------------------------------------------------------------------
  // Stage 3 registers
  // ------------------------------------------------------------------------
  reg                 s3_vld;
  reg  [         1:0] s3_slot;
  reg  [         6:0] s3_col;
  reg  [         8:0] s3_chunk;
  reg  [LANES*12-1:0] s3_data;
  reg  [ 2*LANES-1:0] s3_mask;
  reg                 s3_cross;
  reg                 s3_end;
  reg  [         1:0] s3_end_slot;
  reg  [   TAG_W-1:0] s3_tag;
  reg  [   TAG_W-1:0] s3_end_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_vld      <= 1'b0;
      s3_slot     <= 2'd0;
      s3_col      <= 7'd0;
      s3_chunk    <= 9'd0;
      s3_mask     <= {(2 * LANES) {1'b0}};
      s3_cross    <= 1'b0;
      s3_end      <= 1'b0;
      s3_end_slot <= 2'd0;
      s3_tag      <= {TAG_W{1'b0}};
      s3_end_tag  <= {TAG_W{1'b0}};
    end else begin
      s3_vld      <= s2_vld;
      s3_end      <= s2_end;
      s3_end_slot <= s2_end_slot;
      s3_end_tag  <= s2_end_tag;
      if (s2_vld) begin
        s3_slot  <= s2_slot;
        s3_tag   <= s2_tag;
        s3_col   <= col;
        s3_chunk <= chunk;
        s3_mask  <= pl_mask;
        s3_cross <= col_cross;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_vld) begin
      s3_data <= pl_llr;
    end
  end

  // ------------------------------------------------------------------------
  // Column assembly
  // ------------------------------------------------------------------------
  reg [2303:0] buf_q;
  reg buf_dirty;
  reg buf_close;
  reg [1:0] buf_slot;
  reg [TAG_W-1:0] buf_tag;
  reg [6:0] buf_col;

  reg sp_vld;
  reg [1:0] sp_slot;
  reg [TAG_W-1:0] sp_tag;
  reg [6:0] sp_col;
  reg [LANES*6-1:0] sp_data;
  reg [LANES-1:0] sp_mask;
  reg sp_end;

  reg done_pend;
  reg [1:0] done_slot;
  reg [TAG_W-1:0] done_tag;
  reg sx_req;
  reg [TAG_W-1:0] sx_tag;

  wire act = sp_vld || s3_vld;
  wire [1:0] t_slot = sp_vld ? sp_slot : s3_slot;
  wire [TAG_W-1:0] t_tag = sp_vld ? sp_tag : s3_tag;
  wire [6:0] t_col = sp_vld ? sp_col : s3_col;
  wire leave = buf_dirty && (buf_close || (act && ((t_slot != buf_slot) || (t_tag != buf_tag)
                                                    || (t_col != buf_col))));
  wire clear = leave || !buf_dirty;
  wire end_now = (s3_end && !(s3_vld && s3_cross)) || (sp_vld && sp_end);
  wire [1:0] end_slot3 = (sp_vld && sp_end) ? sp_slot : s3_end_slot;
  wire [TAG_W-1:0] end_tag3 = (sp_vld && sp_end) ? sp_tag : s3_end_tag;
  wire dirty_nx = act || (buf_dirty && !leave);
  wire [1:0] slot_nx = act ? t_slot : buf_slot;

  // ------------------------------------------------------------------------
  // Stale fragments
  // ------------------------------------------------------------------------
  // A fragment whose slot was reclaimed after its descriptor keeps its old
  // tag. Its column writes and events are dropped here, while the capture
  // itself runs on.
  wire [TAG_W-1:0] buf_now = slot_tag[buf_slot[SW-1:0]*TAG_W+:TAG_W];
  wire [TAG_W-1:0] fe_now = slot_tag[fe_slot[SW-1:0]*TAG_W+:TAG_W];
  wire [TAG_W-1:0] sx_now = slot_tag[sx_slot[SW-1:0]*TAG_W+:TAG_W];
  wire buf_live = (buf_tag == buf_now);

  assign fe_vld     = fe_req && (fe_tag == fe_now);
  assign sx_vld     = sx_req && (sx_tag == sx_now);

  assign lw_en      = leave && buf_live;
  assign lw_slot    = buf_slot;
  assign lw_col     = buf_col;
  assign lw_data    = buf_q;

  assign sg_wr      = leave && buf_live && sg_own && (buf_slot == sg_slot);
  assign sg_wr_col  = buf_col;
  assign sg_wr_data = buf_q;

  reg [2303:0] buf_nx;
  integer c;
  integer j;

  always @(*) begin
    buf_nx = clear ? {2304{1'b0}} : buf_q;
    for (c = 0; c < CHUNKS; c = c + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        if (sp_vld && (c == 0) && sp_mask[j]) begin
          buf_nx[(c*LANES+j)*LLR_W+:LLR_W] = sp_data[j*LLR_W+:LLR_W];
        end
        if (s3_vld && (c[8:0] == s3_chunk) && s3_mask[j]) begin
          buf_nx[(c*LANES+j)*LLR_W+:LLR_W] = s3_data[j*LLR_W+:LLR_W];
        end
        if (s3_vld && !s3_cross && (c[8:0] == s3_chunk + 9'd1) && s3_mask[LANES+j]) begin
          buf_nx[(c*LANES+j)*LLR_W+:LLR_W] = s3_data[(LANES+j)*LLR_W+:LLR_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_dirty <= 1'b0;
      buf_close <= 1'b0;
      buf_slot  <= 2'd0;
      buf_tag   <= {TAG_W{1'b0}};
      buf_col   <= 7'd0;
      sp_vld    <= 1'b0;
      sp_slot   <= 2'd0;
      sp_tag    <= {TAG_W{1'b0}};
      sp_col    <= 7'd0;
      sp_mask   <= {LANES{1'b0}};
      sp_end    <= 1'b0;
      done_pend <= 1'b0;
      done_slot <= 2'd0;
      done_tag  <= {TAG_W{1'b0}};
      sx_req    <= 1'b0;
      sx_slot   <= 2'd0;
      sx_tag    <= {TAG_W{1'b0}};
    end else begin
      buf_dirty <= dirty_nx;
      buf_close <= end_now && dirty_nx && (slot_nx == end_slot3);
      if (act) begin
        buf_slot <= t_slot;
        buf_tag  <= t_tag;
        buf_col  <= t_col;
      end

      sp_vld <= s3_vld && s3_cross;
      sp_end <= s3_end && s3_vld && s3_cross;
      if (s3_vld && s3_cross) begin
        sp_slot <= s3_slot;
        sp_tag  <= s3_tag;
        sp_col  <= s3_col + 7'd1;
        sp_mask <= s3_mask[2*LANES-1:LANES];
      end

      done_pend <= end_now;
      done_slot <= end_slot3;
      done_tag  <= end_tag3;
      sx_req    <= done_pend;
      sx_slot   <= done_slot;
      sx_tag    <= done_tag;
    end
  end

  always @(posedge clk) begin
    buf_q <= buf_nx;
    if (s3_vld && s3_cross) begin
      sp_data <= s3_data[LANES*12-1:LANES*6];
    end
  end

endmodule
