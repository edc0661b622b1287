// ============================================================================
// kkp_sbuf_fv.sv : scheduler and release proof harness
// ============================================================================

module kkp_sbuf_fv (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] cfg_iters,
    input logic        al_vld,
    input logic [ 1:0] al_slot,
    input logic [31:0] al_lba,
    input logic [ 3:0] al_budget,
    input logic [15:0] al_sectime,
    input logic        al_split,
    input logic        al_illegal,
    input logic        al_aborted,
    input logic        fe_vld,
    input logic [ 1:0] fe_slot,
    input logic        fe_close,
    input logic        fe_fail,
    input logic        fl_vld,
    input logic [ 1:0] fl_slot,
    input logic        fl_second,
    input logic        sx_vld,
    input logic [ 1:0] sx_slot,
    input logic        dj_done,
    input logic        dj_ok,
    input logic        dj_crc_ok,
    input logic        dw_vld,
    input logic        dx_vld,
    input logic        dx_rdy,
    input logic        it_done,
    input logic        m_rdata_tready,
    input logic        sb_stat_rdy,
    input logic        al_keep,
    input logic        al_avg,
    input logic        we_vld,
    input logic [31:0] we_lba,
    input logic        sw_end,
    input logic        av_clr
);

  localparam int SLOTS = 2;
  localparam int LANES = 4;
  localparam int BEATS = 4;

  `include "kkp_defs.vh"
  `include "kkp_regs.vh"
  `include "kkp_sbuf_pass.vh"

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                dj_start;
  logic [         1:0] dj_slot;
  logic [        31:0] dj_lba;
  logic [         3:0] dj_iters;
  logic                dj_final;
  logic                dj_abort;
  logic                dec_busy;
  logic                it_start;
  logic [         1:0] it_slot;
  logic                it_abort;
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
      .al_vld        (al_vld),
      .al_slot       (al_slot),
      .al_lba        (al_lba),
      .al_budget     (al_budget),
      .al_sectime    (al_sectime),
      .al_split      (al_split),
      .al_bytes      (13'd0),
      .al_illegal    (al_illegal),
      .al_aborted    (al_aborted),
      .tg_vld        (1'b0),
      .tg_slot       (2'd0),
      .tg_data       (24'd0),
      .fe_vld        (fe_vld),
      .fe_slot       (fe_slot),
      .fe_second     (1'b0),
      .fe_close      (fe_close),
      .fe_fail       (fe_fail),
      .fe_rec        (1'b0),
      .fe_trunc      (1'b0),
      .fe_idx        (16'd0),
      .fl_vld        (fl_vld),
      .fl_slot       (fl_slot),
      .fl_second     (fl_second),
      .fl_len        (16'd0),
      .sx_vld        (sx_vld),
      .sx_slot       (sx_slot),
      .sx_desc       (sx_desc),
      .dj_start      (dj_start),
      .dj_slot       (dj_slot),
      .dj_lba        (dj_lba),
      .dj_iters      (dj_iters),
      .dj_final      (dj_final),
      .dj_shift      (dj_shift),
      .dj_abort      (dj_abort),
      .dj_done       (dj_done),
      .dj_ok         (dj_ok),
      .dj_crc_ok     (dj_crc_ok),
      .dj_unsat      (12'd1),
      .dw_vld        (dw_vld),
      .dx_vld        (dx_vld),
      .dx_take       (dx_vld && dx_rdy),
      .dec_busy      (dec_busy),
      .it_start      (it_start),
      .it_slot       (it_slot),
      .it_abort      (it_abort),
      .it_done       (it_done),
      .it_run        (it_run),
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

  kkp_sbuf_order #(
      .SLOTS(SLOTS)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .al_vld        (al_vld),
      .al_slot       (al_slot),
      .al_keep       (al_keep),
      .al_avg        (al_avg),
      .al_lba        ({16'd0, al_lba}),
      .we_vld        (we_vld),
      .we_lba        ({16'd0, we_lba}),
      .we_rdy        (we_rdy),
      .fe_vld        (fe_vld),
      .fe_slot       (fe_slot),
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
  // Release queue of slotted sectors, in allocation order
  // ---------------------------------------------------------------------------
  logic [ 1:0] oq_slot_m      [0:1];
  logic [ 1:0] oq_count;
  logic        oq_pop;
  logic        oq_lock;
  logic        rr_en;
  logic [ 1:0] rr_slot;
  logic [ 6:0] rr_col;
  logic        m_rdata_tvalid;
  logic [63:0] m_rdata_tdata;
  logic        m_rdata_tlast;
  logic        sb_stat_vld;
  logic [63:0] sb_stat_data;

  kkp_sbuf_rel #(
      .SLOTS(SLOTS),
      .BEATS(BEATS)
  ) u_rel (
      .clk           (clk),
      .rst_n         (rst_n),
      .oq_vld        (oq_count != 2'd0),
      .oq_slotless   (1'b0),
      .oq_slot       (oq_slot_m[0]),
      .oq_lba        (32'd0),
      .oq_count      (9'd1),
      .oq_flags      (10'd0),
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

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] capturing;
  logic [SLOTS-1:0] last_done;
  logic             wo;
  logic             al_q;
  logic [      1:0] al_slot_q;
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

  // The proof starts in reset, for one cycle.
  logic             init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned        <= '0;
      capturing    <= '0;
      last_done    <= '0;
      wo           <= 1'b0;
      al_q         <= 1'b0;
      al_slot_q    <= 2'd0;
      beats        <= '0;
      other_older  <= '0;
      feed_final   <= '0;
      late[0]      <= '0;
      late[1]      <= '0;
      oq_count     <= 2'd0;
      oq_slot_m[0] <= 2'd0;
      oq_slot_m[1] <= 2'd0;
      keep_h       <= '0;
      avg_h        <= '0;
      started_h    <= '0;
      held_q       <= 1'b0;
      mark_q       <= '0;
      swept_pass   <= 1'b0;
      store_q      <= 1'b0;
    end else begin
      if (sw_start && (u_sched.sl_passes[0] != 4'd0 && u_order.step_run[0]
                       || u_sched.sl_passes[1] != 4'd0 && u_order.step_run[1])) begin
        swept_pass <= 1'b1;
      end
      held_q  <= u_order.held;
      store_q <= sw_busy || sw_done || sw_start || em_req;
      mark_q  <= u_order.mark;
      if (dj_start) started_h[dj_slot[0]] <= 1'b1;
      al_q      <= al_vld;
      al_slot_q <= al_slot;
      if (dj_start) wo <= 1'b0;
      else if (dec_busy && (dw_vld || dx_vld)) wo <= 1'b1;

      if (m_rdata_tvalid && m_rdata_tready) beats <= beats + 1'b1;
      if (sb_stat_vld && sb_stat_rdy) beats <= '0;

      for (int k = 0; k < SLOTS; k++) begin
        late[k] <= past_due[k] ? late[k] + 3'd1 : 3'd0;
      end
      feed_final <= (it_run && u_sched.is_final[it_slot[0]]) ? feed_final + 3'd1 : 3'd0;

      if (fr_vld) begin
        owned[fr_slot[0]] <= 1'b0;
        other_older[!fr_slot[0]] <= 1'b0;
      end
      if (sx_vld) capturing[sx_slot[0]] <= 1'b0;
      if (fl_vld && (fl_second || !u_sched.sl_split[fl_slot[0]])) last_done[fl_slot[0]] <= 1'b1;
      if (al_vld) begin
        other_older[al_slot[0]] <= owned[!al_slot[0]] && !(fr_vld && fr_slot == !al_slot[0]);
        owned[al_slot[0]]       <= 1'b1;
        capturing[al_slot[0]]   <= 1'b1;
        last_done[al_slot[0]]   <= 1'b0;
        keep_h[al_slot[0]]      <= al_keep;
        avg_h[al_slot[0]]       <= al_avg;
        started_h[al_slot[0]]   <= 1'b0;
      end

      case ({
        al_vld, oq_pop
      })
        2'b10: begin
          oq_slot_m[oq_count[0]] <= al_slot;
          oq_count <= oq_count + 2'd1;
        end
        2'b01: begin
          oq_slot_m[0] <= oq_slot_m[1];
          oq_count <= oq_count - 2'd1;
        end
        2'b11: begin
          oq_slot_m[0] <= (oq_count == 2'd1) ? al_slot : oq_slot_m[1];
          oq_slot_m[1] <= al_slot;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Environment constraints, as the intake, capture, decoder and feed give them
  // ---------------------------------------------------------------------------
  always_comb begin
    assume (rst_n == !init);
    assume (al_slot[1] == 1'b0 && fe_slot[1] == 1'b0 && fl_slot[1] == 1'b0 && sx_slot[1] == 1'b0);
    if (al_vld) assume (!owned[al_slot[0]] && !(al_q && al_slot_q == al_slot));
    if (fe_vld) assume (capturing[fe_slot[0]]);
    if (fl_vld) assume (capturing[fl_slot[0]]);
    if (sx_vld) assume (capturing[sx_slot[0]] && !(al_vld && al_slot == sx_slot));
    if (dw_vld || dx_vld) assume (dec_busy && !dj_start);
    if (dj_abort) assume (!dx_rdy);
    if (dj_done) assume (dec_busy && !dj_start && (wo || dw_vld || dx_vld));
    if (it_done) assume (it_run && !it_start && !it_abort);
    if (we_vld) assume (we_rdy);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [16:0] dec_len;
  logic [ 1:0] step_open;

  assign dec_len = 17'(PASS_ITER) * ((dj_iters == 4'd0) ? 17'd1 : {13'd0, dj_iters})
                 + (dj_final ? 17'(PASS_FIN_FIXED) : 17'(PASS_DEC_FIXED));

  // keep sectors whose store step has not ended, as the harness saw them
  // allocated
  assign step_open = keep_h & owned & (u_order.step_pend | u_order.step_run);

  // A slot is past due while its deadline counter is zero and it still waits
  // for or runs a pass that may be ended.
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      past_due[k] = u_sched.left_zero[k]
                  && (u_sched.is_drdy[k] || u_sched.is_irdy[k] || u_sched.is_irun[k]
                      || (u_sched.is_drun[k] && !wo && !dw_vld && !dx_vld));
    end
  end

  always_comb begin
    if (rst_n) begin
      // release in allocation order, each slotted sector once
      if (fr_vld) assert (oq_count != 2'd0 && fr_slot == oq_slot_m[0] && owned[fr_slot[0]]);
      // the scheduler holds a slot exactly from allocation to release
      assert (slot_busy == owned);
      // every beat of a sector and one status word
      if (m_rdata_tvalid && m_rdata_tready) assert (beats < BEATS);
      if (sb_stat_vld && sb_stat_rdy) assert (beats == BEATS);
      // no abort once a column of the write-out has been offered, and only in
      // a pass
      if (dj_abort) assert (dec_busy && !wo);
      // one pass at a time, never on a capturing slot, never on one slot twice
      if (dj_start) assert (owned[dj_slot[0]] && !capturing[dj_slot[0]]);
      if (it_start) assert (owned[it_slot[0]] && !capturing[it_slot[0]]);
      if (dec_busy && it_run && dj_slot == it_slot) assert (u_sched.dx_seen && !dj_final);
      // the feed never outlives its sector for long
      assert (feed_final < 3'd4);
      // a slot is never released under a running pass
      if (fr_vld) assert (!(it_run && it_slot == fr_slot) && !(dec_busy && dj_slot == fr_slot));
      // dj_final exactly on the pass that is last by budget
      if (dj_start) assert (dj_final == u_sched.last_pass[dj_slot[0]]);
      // the oldest ready sector gets the decoder, the oldest with an
      // iteration left gets the iterative detector
      if (u_sched.dec_take) begin
        assert (!(other_older[u_sched.dec_idx[0]] && u_sched.dec_ready[!u_sched.dec_idx[0]]));
      end
      if (u_sched.it_take) begin
        assert (!(other_older[u_sched.it_idx[0]] && u_sched.has_iter[!u_sched.it_idx[0]]));
      end
      // a decoder pass starts only if it fits before the deadline
      if (dj_start) begin
        assert (!u_sched.sl_run[dj_slot[0]] || u_sched.sl_left[dj_slot[0]] >= dec_len);
      end
      // sweeps in command order: none while an older keep step is open
      if (sw_start) begin
        assert ($countones(u_order.step_run) == 1);
        for (int k = 0; k < SLOTS; k++) begin
          if (u_order.step_run[k]) assert (!(other_older[k] && step_open[!k]));
        end
      end
      // an avg sector's first pass waits for older keep steps and empties
      // and for the store to be idle
      if (dj_start && avg_h[dj_slot[0]] && !started_h[dj_slot[0]]) begin
        assert (!(other_older[dj_slot[0]] && step_open[!dj_slot[0]]));
        assert (!(other_older[dj_slot[0]] && mark_q[!dj_slot[0]]));
        assert (!held_q && !sw_busy && !store_q);
      end
      // store port rules
      if (sw_start || em_req) assert (!sw_busy && !(sw_start && em_req));
      if (sg_own) assert (owned[sg_slot[0]] && keep_h[sg_slot[0]]);
      // no store work is lost with its slot
      if (fr_vld) assert (slot_step_done[fr_slot[0]]);
      // the pass's shift is 0 unless the sector averages
      if (dj_start && !avg_h[dj_slot[0]]) assert (dj_shift == 3'd0);
      // reachability of the properties above
      cover (fr_vld);
      cover (dj_abort);
      cover (it_start && dec_busy);
      cover (sw_start);
      cover (dj_start && dj_shift != 3'd0);
      // a sweep of a sector that ran a decoder pass, then a combining pass
      cover (dj_start && dj_shift != 3'd0 && swept_pass);
      // a sector is final within five cycles of its deadline
      assert (late[0] < 3'd6 && late[1] < 3'd6);
    end
  end

endmodule
