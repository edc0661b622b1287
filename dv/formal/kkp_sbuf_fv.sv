// ============================================================================
// kkp_sbuf_fv.sv : scheduler, store order and release proof harness
// ============================================================================

module kkp_sbuf_fv (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] cfg_iters,
    input logic        al_vld,
    input logic        al_slot,
    input logic        al_reclaim,
    input logic [ 3:0] al_lba,
    input logic [ 3:0] al_budget,
    input logic [15:0] al_sectime,
    input logic        al_split,
    input logic        al_illegal,
    input logic        al_aborted,
    input logic        al_keep,
    input logic        al_avg,
    input logic        rc_join,
    input logic        sl_vld,
    input logic [ 3:0] sl_lba,
    input logic [ 2:0] sl_flags,
    input logic        sl_join,
    input logic        fe_vld,
    input logic        fe_slot,
    input logic [ 1:0] fe_tag,
    input logic        fe_close,
    input logic        fe_fail,
    input logic        fl_vld,
    input logic        fl_slot,
    input logic [ 1:0] fl_tag,
    input logic        fl_second,
    input logic        sx_vld,
    input logic        sx_slot,
    input logic [ 1:0] sx_tag,
    input logic        dj_done,
    input logic        dj_ok,
    input logic        dj_crc_ok,
    input logic        dw_vld,
    input logic        dw_rdy,
    input logic        dx_vld,
    input logic        dx_rdy,
    input logic        it_done,
    input logic        iw_vld,
    input logic        iw_rdy,
    input logic        m_rdata_tready,
    input logic        sb_stat_rdy,
    input logic        we_vld,
    input logic [ 3:0] we_lba,
    input logic        sw_end,
    input logic        av_clr
);

  localparam int SLOTS = 2;
  localparam int LANES = 4;
  localparam int BEATS = 4;
  localparam int DEPTH = 4;
  localparam int RUN_MAX = 3;
  localparam int REL_TIME = BEATS + 8;
  localparam int LOST_END = 2;

  `include "kkp_defs.vh"
  `include "kkp_regs.vh"
  `include "kkp_sbuf_pass.vh"

  // ---------------------------------------------------------------------------
  // Intake stand-in
  // ---------------------------------------------------------------------------
  // The harness state is declared first because the stand-ins filter the free
  // inputs with it, so that every input sequence is a legal one.
  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] capturing;
  logic             newest;
  logic [      1:0] tag          [0:SLOTS-1];
  logic [SLOTS-1:0] pin_q;
  logic [SLOTS-1:0] keep_final_q;
  logic [      2:0] q_n;
  logic             q_sl         [0:DEPTH-1];
  logic             q_slot       [0:DEPTH-1];
  logic [      3:0] q_lba        [0:DEPTH-1];
  logic [      1:0] q_cnt        [0:DEPTH-1];
  logic [      2:0] q_fl         [0:DEPTH-1];
  logic [      1:0] st_idx;
  logic [      3:0] s_lba        [0:SLOTS-1];
  logic [SLOTS-1:0] s_illegal;
  logic [SLOTS-1:0] s_aborted;
  logic [SLOTS-1:0] s_closed;
  logic [      3:0] s_passes     [0:SLOTS-1];
  logic             dec_open;
  logic             dec_slot_h;
  logic             dec_orph;
  logic             wo;
  logic             it_open;
  logic             it_slot_h;
  logic             it_orph;
  logic [      1:0] dec_orph_age;
  logic [      1:0] it_orph_age;

  logic             oq_pop;
  logic             oq_lock;
  logic             dj_abort;
  logic             dj_start;
  logic [      1:0] dj_slot;
  logic             it_start;
  logic [      1:0] it_slot;
  logic             it_abort;
  logic [SLOTS-1:0] slot_pin;

  logic             al_room;
  logic             al_free_ok;
  logic             al_claim_ok;
  logic             al_take;
  logic             claim;
  logic             sl_take;

  // One descriptor a cycle, so allocations can come in back-to-back cycles
  // after descriptors have waited. A free slot is taken when one is held by
  // no sector, and a reclaim takes the newest slot only when every slot is
  // held and the order did not pin it in the cycle the descriptor was
  // accepted. The age limit is left free.
  assign al_room = q_n < 3'(DEPTH);
  assign al_free_ok = !owned[al_slot];
  assign al_claim_ok = (&owned) && al_slot == newest && !pin_q[al_slot];
  assign al_take = al_vld && al_room && (al_reclaim ? al_claim_ok : al_free_ok);
  assign claim = al_take && al_reclaim;

  // ---------------------------------------------------------------------------
  // Release queue of slotted and slotless entries
  // ---------------------------------------------------------------------------
  logic [9:0] sl_flags10;
  logic [9:0] q_flags10;
  logic       last_sl;
  logic       sl_join_ok;
  logic       sl_join_take;
  int         rc_at;
  logic       rc_join_ok;
  logic       rc_join_take;
  logic [2:0] rc_flags;
  logic       head_locked;

  function automatic logic [9:0] flags10(input logic [2:0] f);
    logic [9:0] v;
    v = '0;
    v[KKP_F_OVERRUN] = f[0];
    v[KKP_F_ILLEGAL] = f[1];
    v[KKP_F_ABORTED] = f[2];
    return v;
  endfunction

  assign sl_flags10 = flags10(sl_flags);
  assign q_flags10 = flags10(q_fl[0]);

  // The head entry takes no joins while it is being released.
  assign head_locked = oq_lock || oq_pop;
  assign last_sl = q_n != 3'd0 && q_sl[q_n-3'd1];

  // A slotless sector may join the last entry as the intake's rule allows,
  // with runs of at most RUN_MAX sectors.
  assign sl_join_ok = last_sl && q_fl[q_n-3'd1] == sl_flags
                    && 5'(q_lba[q_n-3'd1]) + 5'(q_cnt[q_n-3'd1]) == 5'(sl_lba)
                    && q_cnt[q_n-3'd1] < 2'(RUN_MAX)
                    && !(q_n == 3'd1 && head_locked);
  assign sl_take = sl_vld && !al_vld && (sl_join && sl_join_ok || al_room);
  assign sl_join_take = sl_take && sl_join && sl_join_ok;

  // The displaced sector's entry, and whether it joins the run ahead of it
  assign rc_flags = {s_aborted[al_slot] || s_closed[al_slot], s_illegal[al_slot], 1'b1};

  always_comb begin
    rc_at = DEPTH;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(q_n) && !q_sl[i] && q_slot[i] == al_slot) rc_at = i;
    end
  end

  assign rc_join_ok = rc_at > 0 && rc_at < DEPTH && rc_at == int'(q_n) - 1
                    && q_sl[rc_at-1] && q_fl[rc_at-1] == rc_flags
                    && 5'(q_lba[rc_at-1]) + 5'(q_cnt[rc_at-1]) == 5'(s_lba[al_slot])
                    && q_cnt[rc_at-1] < 2'(RUN_MAX)
                    && !(rc_at == 1 && head_locked);
  assign rc_join_take = claim && rc_join && rc_join_ok;

  // ---------------------------------------------------------------------------
  // Capture stand-ins
  // ---------------------------------------------------------------------------
  // Every event carries the allocation tag of its fragment. The captures drop
  // an event whose tag is no longer its slot's, from the allocation cycle of a
  // reclaim on, and none is delivered for a slot that is not capturing.
  logic fe_take;
  logic fl_take;
  logic sx_take;
  logic fe_stale;

  function automatic logic live(input logic slot, input logic [1:0] ev_tag);
    return capturing[slot] && ev_tag == tag[slot] && !(al_take && al_slot == slot);
  endfunction

  assign fe_take  = fe_vld && live(fe_slot, fe_tag);
  assign fl_take  = fl_vld && live(fl_slot, fl_tag);
  assign sx_take  = sx_vld && live(sx_slot, sx_tag);
  assign fe_stale = fe_vld && fe_tag != tag[fe_slot];

  // ---------------------------------------------------------------------------
  // Decoder and feed stand-ins
  // ---------------------------------------------------------------------------
  // A pass is open from the cycle after its start to the cycle of its end.
  // The decoder offers columns and ends with dj_done only in an open pass,
  // takes dj_abort in any cycle of it, and offers nothing after the abort.
  // The readies are formed as the sector buffer forms them.
  logic dec_lost;
  logic it_lost;
  logic dw_offer;
  logic dx_offer;
  logic dw_take;
  logic dx_take;
  logic dj_end;
  logic done_take;
  logic iw_take;
  logic it_done_take;
  logic it_end;
  logic dec_orph_now;
  logic it_orph_now;
  logic dec_window;
  logic it_window;

  assign dw_offer = dw_vld && dec_open;
  assign dx_offer = dx_vld && dec_open;
  assign dw_take = dw_offer && dw_rdy && !dj_abort && !dec_lost;
  assign dx_take = dx_offer && dx_rdy && !dj_abort && !dec_lost;
  assign done_take = dj_done && dec_open && wo;
  assign dj_end = dec_open && (done_take || dj_abort);
  assign iw_take = iw_vld && it_open && iw_rdy && !it_abort && !it_lost;
  assign it_done_take = it_done && it_open && !it_abort;
  assign it_end = it_open && (it_done_take || it_abort);

  // A pass on the reclaimed slot that runs in the allocation cycle, or
  // starts in it, is lost.
  // dec_orph_now and it_orph_now mark a lost pass that goes on after cycle a.
  assign dec_orph_now = claim && (dec_open && !dj_end && dec_slot_h == al_slot
                                  || dj_start && !dj_abort && dj_slot[0] == al_slot);
  assign it_orph_now = claim && (it_open && !it_end && it_slot_h == al_slot
                                 || it_start && !it_abort && it_slot[0] == al_slot);
  assign dec_window = claim && (dec_open && dec_slot_h == al_slot
                                || dj_start && dj_slot[0] == al_slot) || dec_orph;
  assign it_window = claim && (it_open && it_slot_h == al_slot
                               || it_start && it_slot[0] == al_slot) || it_orph;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [        31:0] dj_lba;
  logic [         3:0] dj_iters;
  logic                dj_final;
  logic                dec_busy;
  logic                it_run;
  logic [        23:0] it_desc_tgt;
  logic [        15:0] it_desc_align0;
  logic [        15:0] it_desc_align1;
  logic [        15:0] it_desc_len0;
  logic [        15:0] it_desc_len1;
  logic                it_desc_split;
  logic [        12:0] it_desc_bytes;
  logic [        55:0] sx_desc;
  logic                fr_vld;
  logic [         1:0] fr_slot;
  logic [   SLOTS-1:0] slot_busy;
  logic [   SLOTS-1:0] slot_final;
  logic [   SLOTS-1:0] slot_result;
  logic [SLOTS*64-1:0] slot_stat;
  logic [   SLOTS-1:0] avg_wait;
  logic [ SLOTS*3-1:0] slot_shift;
  logic [         2:0] dj_shift;

  kkp_sbuf_sched #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_iters     (cfg_iters),
      .al_vld        (al_take),
      .al_slot       ({1'b0, al_slot}),
      .al_reclaim    (claim),
      .al_lba        (32'(al_lba)),
      .al_budget     (al_budget),
      .al_sectime    (al_sectime),
      .al_split      (al_split),
      .al_bytes      (13'd0),
      .al_illegal    (al_illegal),
      .al_aborted    (al_aborted),
      .tg_vld        (1'b0),
      .tg_slot       (2'd0),
      .tg_data       (24'd0),
      .fe_vld        (fe_take),
      .fe_slot       ({1'b0, fe_slot}),
      .fe_second     (1'b0),
      .fe_close      (fe_close),
      .fe_fail       (fe_fail),
      .fe_rec        (1'b0),
      .fe_trunc      (1'b0),
      .fe_idx        (16'd0),
      .fl_vld        (fl_take),
      .fl_slot       ({1'b0, fl_slot}),
      .fl_second     (fl_second),
      .fl_len        (16'd0),
      .sx_vld        (sx_take),
      .sx_slot       ({1'b0, sx_slot}),
      .sx_desc       (sx_desc),
      .dj_start      (dj_start),
      .dj_slot       (dj_slot),
      .dj_lba        (dj_lba),
      .dj_iters      (dj_iters),
      .dj_final      (dj_final),
      .dj_shift      (dj_shift),
      .dj_abort      (dj_abort),
      .dj_done       (done_take),
      .dj_ok         (dj_ok),
      .dj_crc_ok     (dj_crc_ok),
      .dj_unsat      (12'd1),
      .dw_vld        (dw_offer),
      .dx_vld        (dx_offer),
      .dx_take       (dx_take),
      .dec_busy      (dec_busy),
      .dec_lost      (dec_lost),
      .it_start      (it_start),
      .it_slot       (it_slot),
      .it_abort      (it_abort),
      .it_done       (it_done_take),
      .it_run        (it_run),
      .it_lost       (it_lost),
      .it_desc_tgt   (it_desc_tgt),
      .it_desc_align0(it_desc_align0),
      .it_desc_align1(it_desc_align1),
      .it_desc_len0  (it_desc_len0),
      .it_desc_len1  (it_desc_len1),
      .it_desc_split (it_desc_split),
      .it_desc_bytes (it_desc_bytes),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .slot_busy     (slot_busy),
      .slot_final    (slot_final),
      .slot_result   (slot_result),
      .slot_stat     (slot_stat),
      .avg_wait      (avg_wait),
      .slot_shift    (slot_shift)
  );

  // ---------------------------------------------------------------------------
  // Store order, with the store reduced to its count, LBA and timing
  // ---------------------------------------------------------------------------
  logic [SLOTS*8-1:0] slot_user;
  logic [  SLOTS-1:0] slot_step_done;
  logic               we_rdy;
  logic               we_take;
  logic               sg_own;
  logic [        1:0] sg_slot;
  logic               sg_clr;
  logic               sw_start;
  logic [       47:0] sw_lba;
  logic               sw_busy;
  logic               sw_done;
  logic               sw_updated;
  logic               sw_full;
  logic               em_req;
  logic [       47:0] em_lba;
  logic               av_hold;
  logic [        3:0] av_reads;
  logic [       47:0] av_lba;
  logic               clr_pend;
  logic               sw_fresh;
  logic [       47:0] sw_lba_q;

  assign we_take = we_vld && we_rdy;

  kkp_sbuf_order #(
      .SLOTS(SLOTS)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .al_vld        (al_take),
      .al_slot       ({1'b0, al_slot}),
      .al_keep       (al_keep),
      .al_avg        (al_avg),
      .al_lba        (48'(al_lba)),
      .we_vld        (we_take),
      .we_lba        (48'(we_lba)),
      .we_rdy        (we_rdy),
      .fe_vld        (fe_take),
      .fe_slot       ({1'b0, fe_slot}),
      .fe_close      (fe_close),
      .fe_fail       (fe_fail),
      .slot_final    (slot_final),
      .slot_ok       ({slot_stat[64+KKP_S_OK], slot_stat[KKP_S_OK]}),
      .dj_start      (dj_start),
      .dj_slot       (dj_slot),
      .avg_wait      (avg_wait),
      .slot_shift    (slot_shift),
      .slot_user     (slot_user),
      .slot_step_done(slot_step_done),
      .slot_pin      (slot_pin),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .sg_own        (sg_own),
      .sg_slot       (sg_slot),
      .sg_clr        (sg_clr),
      .sw_start      (sw_start),
      .sw_lba        (sw_lba),
      .sw_busy       (sw_busy),
      .sw_done       (sw_done),
      .sw_updated    (sw_updated),
      .sw_full       (sw_full),
      .em_req        (em_req),
      .em_lba        (em_lba),
      .av_hold       (av_hold),
      .av_reads      (av_reads),
      .av_lba        (av_lba)
  );

  // A sweep ends at sw_end, at the earliest in the cycle after its start, and
  // the count and LBA change at the end of the sw_done cycle, as in the store.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_busy    <= 1'b0;
      sw_done    <= 1'b0;
      sw_updated <= 1'b0;
      sw_full    <= 1'b0;
      sw_fresh   <= 1'b0;
      sw_lba_q   <= '0;
      av_reads   <= '0;
      av_lba     <= '0;
      clr_pend   <= 1'b0;
    end else begin
      sw_done <= 1'b0;
      if (sw_start) begin
        sw_busy  <= 1'b1;
        sw_lba_q <= sw_lba;
        sw_fresh <= (av_reads == 4'd0) || (av_lba != sw_lba);
        if (av_reads == 4'd8 && av_lba == sw_lba) begin
          sw_done    <= 1'b1;
          sw_updated <= 1'b0;
          sw_full    <= 1'b1;
        end
      end else if (sw_done) begin
        sw_busy <= 1'b0;
      end else if (sw_busy && sw_end) begin
        sw_done    <= 1'b1;
        sw_updated <= 1'b1;
        sw_full    <= 1'b0;
      end
      if (sw_done && sw_updated) begin
        av_reads <= sw_fresh ? 4'd1 : av_reads + 4'd1;
        av_lba   <= sw_lba_q;
      end
      if ((em_req && av_reads != 4'd0 && em_lba == av_lba)
          || (clr_pend && !sw_busy && !av_hold && !sw_start)) begin
        av_reads <= 4'd0;
      end
      if (clr_pend && !sw_busy && !av_hold && !sw_start) clr_pend <= 1'b0;
      else if (av_clr) clr_pend <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Release sequencer
  // ---------------------------------------------------------------------------
  logic        rr_en;
  logic [ 1:0] rr_slot;
  logic [ 6:0] rr_col;
  logic        m_rdata_tvalid;
  logic [63:0] m_rdata_tdata;
  logic        m_rdata_tlast;
  logic        sb_stat_vld;
  logic [63:0] sb_stat_data;
  logic        beat_take;
  logic        stat_take;

  kkp_sbuf_rel #(
      .SLOTS(SLOTS),
      .BEATS(BEATS)
  ) u_rel (
      .clk           (clk),
      .rst_n         (rst_n),
      .oq_vld        (q_n != 3'd0),
      .oq_slotless   (q_sl[0]),
      .oq_slot       ({1'b0, q_slot[0]}),
      .oq_lba        (32'(q_lba[0])),
      .oq_count      ({7'd0, q_cnt[0]}),
      .oq_flags      (q_flags10),
      .oq_pop        (oq_pop),
      .oq_lock       (oq_lock),
      .slot_final    (slot_final),
      .slot_result   (slot_result),
      .slot_stat     (slot_stat),
      .slot_step_done(slot_step_done),
      .slot_user     (slot_user),
      .rr_en         (rr_en),
      .rr_slot       (rr_slot),
      .rr_col        (rr_col),
      .rr_data       ({6{m_rdata_tdata ^ 64'h5A}}),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(m_rdata_tready),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .sb_stat_vld   (sb_stat_vld),
      .sb_stat_rdy   (sb_stat_rdy),
      .sb_stat_data  (sb_stat_data),
      .sb_stat_user  ()
  );

  assign beat_take = m_rdata_tvalid && m_rdata_tready;
  assign stat_take = sb_stat_vld && sb_stat_rdy;

  // ---------------------------------------------------------------------------
  // Release queue update
  // ---------------------------------------------------------------------------
  // A reclaim turns the displaced sector's entry into a slotless overrun
  // entry, or lets it join the run ahead of it when it is the last entry, in
  // which case the new sector's entry takes its place. Pops come after that,
  // then the new entry or the joining slotless sector.
  logic       q_sl_n  [0:DEPTH-1];
  logic       q_slot_n[0:DEPTH-1];
  logic [3:0] q_lba_n [0:DEPTH-1];
  logic [1:0] q_cnt_n [0:DEPTH-1];
  logic [2:0] q_fl_n  [0:DEPTH-1];
  logic [2:0] q_n_n;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      q_sl_n[i]   = q_sl[i];
      q_slot_n[i] = q_slot[i];
      q_lba_n[i]  = q_lba[i];
      q_cnt_n[i]  = q_cnt[i];
      q_fl_n[i]   = q_fl[i];
    end
    q_n_n = q_n;

    // displaced entry
    if (claim && rc_at < DEPTH) begin
      if (rc_join_take) begin
        q_cnt_n[rc_at-1] = q_cnt[rc_at-1] + 2'd1;
        q_lba_n[rc_at]   = al_lba;
      end else begin
        q_sl_n[rc_at]  = 1'b1;
        q_cnt_n[rc_at] = 2'd1;
        q_fl_n[rc_at]  = rc_flags;
      end
    end

    // head leaves
    if (oq_pop && q_n != 3'd0) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        q_sl_n[i]   = q_sl_n[i+1];
        q_slot_n[i] = q_slot_n[i+1];
        q_lba_n[i]  = q_lba_n[i+1];
        q_cnt_n[i]  = q_cnt_n[i+1];
        q_fl_n[i]   = q_fl_n[i+1];
      end
      q_n_n = q_n_n - 3'd1;
    end

    // new entry
    if (al_take && !rc_join_take) begin
      q_sl_n[q_n_n]   = 1'b0;
      q_slot_n[q_n_n] = al_slot;
      q_lba_n[q_n_n]  = al_lba;
      q_cnt_n[q_n_n]  = 2'd1;
      q_fl_n[q_n_n]   = 3'd0;
      q_n_n           = q_n_n + 3'd1;
    end else if (sl_join_take) begin
      q_cnt_n[q_n_n-3'd1] = q_cnt_n[q_n_n-3'd1] + 2'd1;
    end else if (sl_take) begin
      q_sl_n[q_n_n]   = 1'b1;
      q_slot_n[q_n_n] = 1'b0;
      q_lba_n[q_n_n]  = sl_lba;
      q_cnt_n[q_n_n]  = 2'd1;
      q_fl_n[q_n_n]   = sl_flags;
      q_n_n           = q_n_n + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------
  logic [      9:0] beats;
  logic [SLOTS-1:0] other_older;
  logic [      2:0] late        [0:SLOTS-1];
  logic [SLOTS-1:0] past_due;
  logic [      2:0] feed_final;
  logic [SLOTS-1:0] keep_h;
  logic [SLOTS-1:0] avg_h;
  logic [SLOTS-1:0] started_h;
  logic             held_q;
  logic [SLOTS-1:0] mark_q;
  logic             swept_pass;
  logic             store_q;
  logic [      3:0] rel_wait;
  logic             head_ready;
  logic             lost_wo;
  logic             stale_seen;

  // The proof starts in reset, for one cycle.
  logic             init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  // The head is ready to leave when it is slotless, or final with its store
  // step ended.
  assign head_ready = q_n != 3'd0
                    && (q_sl[0] || slot_final[q_slot[0]] && slot_step_done[q_slot[0]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned     <= '0;
      capturing <= '0;
      newest    <= 1'b0;
      tag[0]    <= '0;
      tag[1]    <= '0;
      pin_q     <= '0;
      q_n       <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        q_sl[i]   <= 1'b0;
        q_slot[i] <= 1'b0;
        q_lba[i]  <= '0;
        q_cnt[i]  <= '0;
        q_fl[i]   <= '0;
      end
      st_idx       <= '0;
      s_lba[0]     <= '0;
      s_lba[1]     <= '0;
      s_illegal    <= '0;
      s_aborted    <= '0;
      s_closed     <= '0;
      s_passes[0]  <= '0;
      s_passes[1]  <= '0;
      dec_open     <= 1'b0;
      dec_slot_h   <= 1'b0;
      dec_orph     <= 1'b0;
      dec_orph_age <= '0;
      wo           <= 1'b0;
      it_open      <= 1'b0;
      it_slot_h    <= 1'b0;
      it_orph      <= 1'b0;
      it_orph_age  <= '0;
      beats        <= '0;
      other_older  <= '0;
      feed_final   <= '0;
      late[0]      <= '0;
      late[1]      <= '0;
      keep_h       <= '0;
      avg_h        <= '0;
      started_h    <= '0;
      held_q       <= 1'b0;
      mark_q       <= '0;
      keep_final_q <= '0;
      swept_pass   <= 1'b0;
      store_q      <= 1'b0;
      rel_wait     <= '0;
      lost_wo      <= 1'b0;
      stale_seen   <= 1'b0;
    end else begin
      // store order
      if (sw_start && (u_sched.sl_passes[0] != 4'd0 && u_order.step_run[0]
                       || u_sched.sl_passes[1] != 4'd0 && u_order.step_run[1])) begin
        swept_pass <= 1'b1;
      end
      held_q <= u_order.held;
      store_q <= sw_busy || sw_done || sw_start || em_req;
      mark_q <= u_order.mark;
      keep_final_q <= keep_h & owned & slot_final;
      pin_q <= slot_pin;

      // intake
      if (fr_vld) begin
        owned[fr_slot[0]]        <= 1'b0;
        other_older[!fr_slot[0]] <= 1'b0;
      end
      if (sx_take) capturing[sx_slot] <= 1'b0;
      if (al_take) begin
        other_older[al_slot] <= owned[!al_slot] && !(fr_vld && fr_slot[0] == !al_slot);
        owned[al_slot]       <= 1'b1;
        capturing[al_slot]   <= 1'b1;
        newest               <= al_slot;
        tag[al_slot]         <= tag[al_slot] + 2'd1;
        keep_h[al_slot]      <= al_keep;
        avg_h[al_slot]       <= al_avg;
        s_lba[al_slot]       <= al_lba;
        s_illegal[al_slot]   <= al_illegal;
        s_aborted[al_slot]   <= al_aborted;
        s_closed[al_slot]    <= 1'b0;
      end
      if (fe_take && fe_close) s_closed[fe_slot] <= 1'b1;
      if (fe_stale && claim) stale_seen <= 1'b1;

      // decoder
      if (dj_start) begin
        dec_open   <= !dj_abort;
        dec_slot_h <= dj_slot[0];
        wo         <= 1'b0;
      end else if (dj_end) begin
        dec_open <= 1'b0;
      end else if (dw_offer || dx_offer) begin
        wo <= 1'b1;
      end
      if (dj_end) begin
        dec_orph <= 1'b0;
      end else if (dec_orph_now) begin
        dec_orph <= 1'b1;
        lost_wo  <= lost_wo || wo;
      end
      dec_orph_age <= dec_orph_now ? 2'd0 : dec_orph ? dec_orph_age + 2'd1 : 2'd0;

      // passes that count for the sector in the slot
      for (int k = 0; k < SLOTS; k++) begin
        if (al_take && al_slot == k) begin
          s_passes[k]  <= '0;
          started_h[k] <= 1'b0;
        end else if (done_take && dec_slot_h == k && !dec_window) begin
          s_passes[k] <= s_passes[k] + 4'd1;
        end
      end
      if (dj_start && !(al_take && al_slot == dj_slot[0])) started_h[dj_slot[0]] <= 1'b1;

      // feed
      if (it_start && !it_abort) begin
        it_open   <= 1'b1;
        it_slot_h <= it_slot[0];
      end else if (it_end) begin
        it_open <= 1'b0;
      end
      if (it_end) it_orph <= 1'b0;
      else if (it_orph_now) it_orph <= 1'b1;
      it_orph_age <= it_orph_now ? 2'd0 : it_orph ? it_orph_age + 2'd1 : 2'd0;

      // release
      if (beat_take) beats <= beats + 1'b1;
      if (stat_take) beats <= '0;
      if (oq_pop) st_idx <= '0;
      else if (stat_take) st_idx <= st_idx + 2'd1;
      if (stat_take) rel_wait <= '0;
      else if (head_ready && m_rdata_tready && sb_stat_rdy) rel_wait <= rel_wait + 4'd1;
      for (int i = 0; i < DEPTH; i++) begin
        q_sl[i]   <= q_sl_n[i];
        q_slot[i] <= q_slot_n[i];
        q_lba[i]  <= q_lba_n[i];
        q_cnt[i]  <= q_cnt_n[i];
        q_fl[i]   <= q_fl_n[i];
      end
      q_n <= q_n_n;

      for (int k = 0; k < SLOTS; k++) begin
        late[k] <= past_due[k] ? late[k] + 3'd1 : 3'd0;
      end
      feed_final <= (it_open && slot_final[it_slot_h]) ? feed_final + 3'd1 : 3'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [16:0] dec_len;
  logic [ 1:0] step_open;
  logic [ 9:0] stat_flags;
  logic        head_slotted;

  assign dec_len = 17'(PASS_ITER) * ((dj_iters == 4'd0) ? 17'd1 : {13'd0, dj_iters})
                 + (dj_final ? 17'(PASS_FIN_FIXED) : 17'(PASS_DEC_FIXED));

  // keep sectors whose store step has not ended, as the harness saw them
  // allocated
  assign step_open = keep_h & owned & (u_order.step_pend | u_order.step_run);
  assign stat_flags = sb_stat_data[KKP_S_FLAG_LSB+:KKP_FLAGS];
  assign head_slotted = q_n != 3'd0 && !q_sl[0];

  // A slot is past due while its deadline counter is zero and it still waits
  // for or runs a pass that may be ended.
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      past_due[k] = u_sched.left_zero[k]
                  && (u_sched.is_drdy[k] || u_sched.is_irdy[k] || u_sched.is_irun[k]
                      || (u_sched.is_drun[k] && !wo && !dw_offer && !dx_offer));
    end
  end

  // Each property is a named expression, checked here by the prover and as a
  // concurrent assertion in simulation (kkp_sbuf_fv_sva.sv).
  logic p_release_order;
  logic p_release_pop;
  logic p_status_slotted;
  logic p_status_slotless;
  logic p_alloc_free;
  logic p_beats;
  logic p_beats_status;
  logic p_abort_pass;
  logic p_dec_start;
  logic p_it_start;
  logic p_share;
  logic p_feed_final;
  logic p_free_idle;
  logic p_dec_final;
  logic p_dec_oldest;
  logic p_it_oldest;
  logic p_dec_fit;
  logic p_sweep_order;
  logic p_wait_rule;
  logic p_port;
  logic p_owner_kept;
  logic p_release_done;
  logic p_plain_shift;
  logic p_deadline;
  logic p_release_time;
  logic p_lost_state;
  logic p_claim_pin;
  logic p_lost_handshake;
  logic p_lost_end;
  logic p_claim_head;

  always_comb begin
    // release in order, each sector once: the status word belongs to the
    // head entry, a slotless run gives one per sector with rising LBAs, and
    // an entry leaves only with its last status word
    p_release_order = !fr_vld || head_slotted && fr_slot[0] == q_slot[0] && owned[fr_slot[0]]
                                 && stat_take;
    p_release_pop = (!stat_take || q_n != 3'd0 && st_idx < q_cnt[0])
                 && (!oq_pop || q_n != 3'd0 && stat_take && st_idx + 2'd1 == q_cnt[0]);
    p_status_slotted = !(stat_take && head_slotted)
                    || sb_stat_data[31:0] == 32'(q_lba[0])
                       && sb_stat_data[KKP_S_ITER_LSB+:4] == s_passes[q_slot[0]]
                       && !stat_flags[KKP_F_OVERRUN]
                       && stat_flags[KKP_F_ILLEGAL] == s_illegal[q_slot[0]]
                       && (stat_flags[KKP_F_ABORTED]
                           == (s_aborted[q_slot[0]] || s_closed[q_slot[0]]));
    p_status_slotless = !(stat_take && q_n != 3'd0 && q_sl[0])
                     || sb_stat_data[31:0] == 32'(q_lba[0]) + 32'(st_idx)
                        && stat_flags == q_flags10
                        && !sb_stat_data[KKP_S_OK]
                        && sb_stat_data[KKP_S_ITER_LSB+:4] == 4'd0
                        && sb_stat_data[KKP_S_UNSAT_LSB+:12] == 12'd0;
    // the scheduler holds a slot exactly from allocation to release
    p_alloc_free = slot_busy == owned;
    // every beat of a sector and one status word
    p_beats = !beat_take || beats < BEATS;
    p_beats_status = !stat_take || beats == BEATS;
    // dj_abort only in a pass, and in its write-out only when the pass is lost
    p_abort_pass = !dj_abort || (dj_start ? dec_window : dec_open && (!wo || dec_window));
    // one pass at a time, never on a capturing slot
    p_dec_start = !dj_start || !dec_open && owned[dj_slot[0]] && !capturing[dj_slot[0]];
    p_it_start = !it_start || !it_open && owned[it_slot[0]] && !capturing[it_slot[0]];
    p_share = !(dec_busy && it_run && dj_slot == it_slot && !dec_orph && !it_orph)
           || u_sched.dx_seen && !dj_final;
    // the feed never outlives its sector for long
    p_feed_final = feed_final < 3'd4;
    // no slot is released while a pass runs on it
    p_free_idle = !fr_vld || !(dec_open && dec_slot_h == fr_slot[0])
                             && !(it_open && it_slot_h == fr_slot[0]);
    // dj_final exactly on the pass that is last by budget
    p_dec_final = !dj_start || dj_final == u_sched.last_pass[dj_slot[0]];
    // the oldest ready sector gets the decoder, the oldest with an iteration
    // left gets the feed
    p_dec_oldest = !u_sched.dec_take
                || !(other_older[u_sched.dec_idx[0]] && u_sched.dec_ready[!u_sched.dec_idx[0]]);
    p_it_oldest = !u_sched.it_take
               || !(other_older[u_sched.it_idx[0]] && u_sched.has_iter[!u_sched.it_idx[0]]);
    // a decoder pass starts only if it fits before the deadline
    p_dec_fit = !dj_start || !u_sched.sl_run[dj_slot[0]] || u_sched.sl_left[dj_slot[0]] >= dec_len;
    // sweeps in command order, one at a time
    p_sweep_order = 1'b1;
    if (sw_start) begin
      p_sweep_order = $countones(u_order.step_run) == 1;
      for (int k = 0; k < SLOTS; k++) begin
        if (u_order.step_run[k] && other_older[k] && step_open[!k]) p_sweep_order = 1'b0;
      end
    end
    // an avg sector's first pass waits for older keep steps and marks, and
    // for the store to be quiet
    p_wait_rule = !(dj_start && avg_h[dj_slot[0]] && !started_h[dj_slot[0]])
               || !(other_older[dj_slot[0]] && (step_open[!dj_slot[0]] || mark_q[!dj_slot[0]]))
                  && !held_q && !sw_busy && !store_q;
    // store port rules
    p_port = !(sw_start || em_req) || !sw_busy && !(sw_start && em_req);
    p_owner_kept = !sg_own || owned[sg_slot[0]] && keep_h[sg_slot[0]];
    // no store work leaves with its slot
    p_release_done = !fr_vld || slot_step_done[fr_slot[0]];
    // the pass's shift is 0 unless the sector averages
    p_plain_shift = !dj_start || avg_h[dj_slot[0]] || dj_shift == 3'd0;
    // progress: final within five cycles of the deadline, and the status word
    // of a head that is ready within the release time
    p_deadline = late[0] < 3'd6 && late[1] < 3'd6;
    p_release_time = rel_wait <= 4'(REL_TIME);
    // a lost pass changes no slot state: the new sector stays in capture, and
    // its status counts only its own passes (p_status_slotted)
    p_lost_state = !(capturing[0] && slot_final[0]) && !(capturing[1] && slot_final[1]);
    // a reclaim never displaces a final keep sector or a marked one
    p_claim_pin = !claim || !keep_final_q[al_slot] && !mark_q[al_slot];
    // no column of a lost pass is taken from the allocation cycle on
    p_lost_handshake = !(dec_window && (dw_take || dx_take)) && !(it_window && iw_take);
    p_lost_end = dec_orph_age < 2'(LOST_END) && it_orph_age < 2'(LOST_END);
    // a reclaim never takes the slot at the head of the release queue
    p_claim_head = !claim || !(head_slotted && q_slot[0] == al_slot);
  end

  // The bounded check runs in three tasks, one for each group below, because
  // a task with every property takes about three times as long. The prove
  // task defines no group and checks every property. The cover task
  // (FV_COVER) checks reachability alone.
`ifdef FORMAL
  always_comb begin
    assume (rst_n == !init);
    if (rst_n) begin
`ifndef FV_COVER

      // slotted status words
`ifndef FV_RELEASE
`ifndef FV_PASS
      assert (p_status_slotted);
`endif
`endif

      // release, allocation and reclaim
`ifndef FV_STATUS
`ifndef FV_PASS
      assert (p_release_order);
      assert (p_release_pop);
      assert (p_status_slotless);
      assert (p_alloc_free);
      assert (p_beats);
      assert (p_beats_status);
      assert (p_free_idle);
      assert (p_release_done);
      assert (p_release_time);
      assert (p_claim_head);
      assert (p_claim_pin);
`endif
`endif

      // passes and the store order
`ifndef FV_STATUS
`ifndef FV_RELEASE
      assert (p_abort_pass);
      assert (p_dec_start);
      assert (p_it_start);
      assert (p_share);
      assert (p_feed_final);
      assert (p_dec_final);
      assert (p_dec_oldest);
      assert (p_it_oldest);
      assert (p_dec_fit);
      assert (p_sweep_order);
      assert (p_wait_rule);
      assert (p_port);
      assert (p_owner_kept);
      assert (p_plain_shift);
      assert (p_deadline);
      assert (p_lost_state);
      assert (p_lost_handshake);
      assert (p_lost_end);
`endif
`endif

`else
      cover (fr_vld);
      cover (dj_abort);
      cover (it_start && dec_busy);
      cover (sw_start);
      cover (dj_start && dj_shift != 3'd0);
      cover (dj_start && dj_shift != 3'd0 && swept_pass);
      cover (claim);
      cover (claim && dec_orph_now && wo);
      cover (claim && it_orph_now);
      cover (stat_take && q_sl[0] && stat_flags[KKP_F_OVERRUN] && q_cnt[0] == 2'd2);
      cover (rc_join_take);
      cover (stat_take && head_slotted && lost_wo);
      cover (stale_seen && sx_take);
`endif
    end
  end
`endif

endmodule
