// ============================================================================
// kkp_sbuf_intake_chk.sv : intake queue assertions
// ============================================================================

module kkp_sbuf_intake_chk #(
    parameter int FQ_DEPTH   = 128,
    parameter int OQ_DEPTH   = 64,
    parameter int CLOSES_MAX = 8,
    parameter int SLOTS      = 4,
    parameter int TAG_W      = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fq_push,
    input logic                      fq_push_close,
    input logic [               1:0] fq_sd_adv,
    input logic                      fq_sd_close0,
    input logic                      fq_sd_close1,
    input logic                      fq_full,
    input logic                      fq_wait,
    input logic [$clog2(FQ_DEPTH):0] fq_used,
    input logic                      oq_pop,
    input logic                      oq_vld,
    input logic [$clog2(OQ_DEPTH):0] oq_used,
    input logic                      oq_lock,
    input logic                      accept,
    input logic                      need_oq,
    input logic                      take_slot,
    input logic                      can_merge,
    input logic                      oq_full,
    input logic                      dq_push,
    input logic                      dq_pop,
    input logic [               1:0] dq_used,
    input logic                      ctl_fd_rdy,
    input logic [              15:0] st_cycles_q,
    input logic [              15:0] st_cycles_now,
    input logic                      reclaim,
    input logic [               1:0] take_idx,
    input logic [         TAG_W-1:0] take_tag,
    input logic [   SLOTS*TAG_W-1:0] slot_tag,
    input logic                      fq_push_first,
    input logic [         TAG_W-1:0] fq_push_tag,
    input logic                      oq_slotless,
    input logic [               1:0] oq_slot,
    input logic                      nw_tail,
    input logic                      nw_at_tail,
    input logic                      nw_entry_ok,
    input logic                      gate_rise,
    input logic                      gq_pop,
    input logic                      want_slot,
    input logic                      free_any,
    input logic                      pin_newest
);

  a_dq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dq_push |-> dq_used < 2'd2)
  else $error("kkp_sbuf_intake: descriptor queue overflow");

  a_dq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) dq_pop |-> dq_used != 2'd0)
  else $error("kkp_sbuf_intake: descriptor queue popped while empty");

  a_dq_rdy :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_fd_rdy |-> dq_used != 2'd2)
  else $error("kkp_sbuf_intake: descriptor ready while the queue is full");

  a_fq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fq_push |-> !fq_full)
  else $error("kkp_sbuf_intake: fragment queue overflow");

  a_fq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fq_used <= FQ_DEPTH)
  else $error("kkp_sbuf_intake: fragment queue pointers apart by more than its depth");

  // Closes held, at most one for each outstanding command
  int closes_q;
  int closes_nx;

  always_comb begin
    closes_nx = closes_q + int'(fq_push && fq_push_close);
    if (fq_sd_adv != 2'd0 && fq_sd_close0) closes_nx--;
    if (fq_sd_adv == 2'd2 && fq_sd_close1) closes_nx--;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closes_q <= 0;
    else closes_q <= closes_nx;
  end

  a_fq_closes :
  assert property (@(posedge clk) disable iff (!rst_n) closes_q <= CLOSES_MAX)
  else $error("kkp_sbuf_intake: more closes held than outstanding commands");

  // The control unit's descriptor queue needs every descriptor taken soon
  a_fq_room :
  assert property (@(posedge clk) disable iff (!rst_n) !fq_wait)
  else $error("kkp_sbuf_intake: descriptor held by a full fragment queue");

  a_oq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) accept && need_oq && !can_merge |-> !oq_full)
  else $error("kkp_sbuf_intake: release queue overflow");

  a_oq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) oq_used <= OQ_DEPTH)
  else $error("kkp_sbuf_intake: release queue pointers apart by more than its depth");

  // Slotted sectors, runs and the displaced sectors of reclaims, for at most
  // eight outstanding commands. A unit test that fills the queue on purpose
  // goes past that premise and sets +sbuf_oq_fill.
  bit oq_fill;

  initial oq_fill = $test$plusargs("sbuf_oq_fill");

  a_oq_depth :
  assert property (@(posedge clk) disable iff (!rst_n || oq_fill) int'(oq_used) <= 3 * SLOTS + 35)
  else $error("kkp_sbuf_intake: %0d release entries, above 3*SLOTS + 35", oq_used);

  // ---------------------------------------------------------------------------
  // Reclaim
  // ---------------------------------------------------------------------------
  // Every older busy slot holds an older sector, so the head of the release
  // queue, and with it every release that has begun, is never the newest
  // sector while all slots are busy.
  a_reclaim_not_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && reclaim |-> !(oq_vld && !oq_slotless && oq_slot == take_idx))
  else $error("kkp_sbuf_intake: reclaim of the slot at the head of the release queue");

  // ---------------------------------------------------------------------------
  // Read gate stamps and the reclaim age
  // ---------------------------------------------------------------------------
  // The checker keeps the cycle of every gate rise until its descriptor is
  // taken, and the newest sector's gate and age limit, in integers.
  int unsigned cycle;
  int unsigned gates        [$];
  int unsigned newest_gate;
  int unsigned newest_limit;
  logic        newest_vld;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle      <= 0;
      newest_vld <= 1'b0;
      gates.delete();
    end else begin
      cycle <= cycle + 1;
      if (gq_pop && gates.size() != 0) begin
        if (accept && take_slot) begin
          newest_gate  <= gates[0];
          newest_limit <= int'(st_cycles_q) - int'(st_cycles_q) / 64;
          newest_vld   <= 1'b1;
        end
        void'(gates.pop_front());
      end
      if (gate_rise) gates.push_back(cycle);
    end
  end

  a_gate_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gate_rise |-> gates.size() < 8 || gq_pop) and (gq_pop |-> gates.size() != 0))
  else $error("kkp_sbuf_intake: gate stamp queue overflow or a fragment without its gate");

  a_gate_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      gates.size() != 0 |-> cycle - gates[0] < 4095)
  else $error("kkp_sbuf_intake: descriptor taken %0d cycles after its gate", cycle - gates[0]);

  // A first fragment with no free slot reclaims exactly when the newest gate
  // rose fewer than T - T/64 cycles before its own and the newest is not pinned.
  a_reclaim_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && want_slot && !free_any && gates.size() != 0 |->
      reclaim == (newest_vld && gates[0] - newest_gate < newest_limit && !pin_newest))
  else
    $error(
        "kkp_sbuf_intake: reclaim %0b at gate gap %0d, limit %0d",
        reclaim,
        gates[0] - newest_gate,
        newest_limit
    );

  // The newest sector's release entry, as the intake keeps it
  a_reclaim_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && reclaim |-> nw_entry_ok && nw_tail == nw_at_tail)
  else $error("kkp_sbuf_intake: reclaim with a wrong record of the newest release entry");

  // The first fragment carries its allocation's tag, which is the slot's tag
  // from the next cycle on.
  a_tag_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && take_slot |-> fq_push_first && fq_push_tag == take_tag
      ##1 slot_tag[int'($past(
      take_idx
  ))*TAG_W+:TAG_W] == $past(
      take_tag
  ))
  else $error("kkp_sbuf_intake: fragment tag differs from its allocation's");

  a_oq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) oq_pop |-> oq_vld && oq_lock)
  else $error("kkp_sbuf_intake: release queue popped while empty or unlocked");

  // The zone's step must have settled before a command's first allocation
  a_sectime_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && take_slot |-> st_cycles_q == st_cycles_now)
  else $error("kkp_sbuf_intake: sector time of an allocation taken from a changing zone step");

endmodule

bind kkp_sbuf_intake kkp_sbuf_intake_chk #(
    .FQ_DEPTH(FQ_DEPTH),
    .OQ_DEPTH(OQ_DEPTH),
    .SLOTS   (SLOTS),
    .TAG_W   (TAG_W)
) u_kkp_sbuf_intake_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fq_push      (fq_push),
    .fq_push_close(fq_ent[FQ_W-TAG_W-1]),
    .fq_sd_adv    (fq_sd_adv),
    .fq_sd_close0 (fq_sd_ent0[FQ_W-TAG_W-1]),
    .fq_sd_close1 (fq_sd_ent1[FQ_W-TAG_W-1]),
    .fq_full      (fq_full),
    .fq_wait      (hd_vld && fq_full && (need_fq || close_first)),
    .fq_used      (fq_used),
    .oq_pop       (oq_pop),
    .oq_vld       (oq_vld),
    .oq_used      (oq_used),
    .oq_lock      (oq_lock),
    .accept       (accept),
    .need_oq      (need_oq),
    .take_slot    (take_slot),
    .can_merge    (take_slot ? rc_merge : can_merge),
    .oq_full      (oq_full),
    .dq_push      (dq_push),
    .dq_pop       (dq_pop),
    .dq_used      (dq_used),
    .ctl_fd_rdy   (ctl_fd_rdy),
    .st_cycles_q  (st_cycles_q),
    .st_cycles_now(st_cycles[15:0]),
    .reclaim      (reclaim),
    .take_idx     (take_idx),
    .take_tag     (take_tag),
    .slot_tag     (slot_tag),
    .fq_push_first(fq_push && !fq_ent[FQ_W-TAG_W-1] && !fq_ent[15]),
    .fq_push_tag  (fq_ent[FQ_W-1-:TAG_W]),
    .oq_slotless  (oq_slotless),
    .oq_slot      (oq_slot),
    .nw_tail      (nw_tail),
    .nw_at_tail   (nw_oqi == oq_ti),
    .nw_entry_ok  (!oq_m_slotless[nw_oqi] && oq_m_slot[nw_oqi] == nw_slot),
    .gate_rise    (gate_rise),
    .gq_pop       (gq_pop),
    .want_slot    (want_slot),
    .free_any     (free_any),
    .pin_newest   (slot_pin[nw_index])
);
