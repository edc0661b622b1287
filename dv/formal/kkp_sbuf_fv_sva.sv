// ============================================================================
// kkp_sbuf_fv_sva.sv : harness properties as concurrent assertions
// ============================================================================

module kkp_sbuf_fv_sva #(
    parameter int LOST_END = 2
) (
    input logic clk,
    input logic rst_n,
    input logic p_release_order,
    input logic p_release_pop,
    input logic p_status_slotted,
    input logic p_status_slotless,
    input logic p_alloc_free,
    input logic p_beats,
    input logic p_beats_status,
    input logic p_abort_pass,
    input logic p_dec_start,
    input logic p_it_start,
    input logic p_share,
    input logic p_feed_final,
    input logic p_free_idle,
    input logic p_dec_final,
    input logic p_dec_oldest,
    input logic p_it_oldest,
    input logic p_dec_fit,
    input logic p_sweep_order,
    input logic p_wait_rule,
    input logic p_port,
    input logic p_owner_kept,
    input logic p_release_done,
    input logic p_plain_shift,
    input logic p_deadline,
    input logic p_release_time,
    input logic p_lost_state,
    input logic p_claim_pin,
    input logic p_claim_head,
    input logic dec_window,
    input logic it_window,
    input logic dec_orph_now,
    input logic it_orph_now,
    input logic dj_end,
    input logic it_end,
    input logic dw_take,
    input logic dx_take,
    input logic iw_take
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  a_release_order :
  assert property (p_release_order)
  else $error("slot freed out of order or without its status word");
  a_release_pop :
  assert property (p_release_pop)
  else $error("release entry left before its last status word");
  a_status_slotted :
  assert property (p_status_slotted)
  else $error("slotted status word does not match its sector");
  a_status_slotless :
  assert property (p_status_slotless)
  else $error("slotless status word does not match its entry");
  a_alloc_free :
  assert property (p_alloc_free)
  else $error("scheduler busy vector differs from the allocations");
  a_beats :
  assert property (p_beats)
  else $error("beat past the end of a sector");
  a_beats_status :
  assert property (p_beats_status)
  else $error("status word before the last beat");
  a_free_idle :
  assert property (p_free_idle)
  else $error("slot freed under a running pass");
  a_release_done :
  assert property (p_release_done)
  else $error("slot freed with store work");

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  a_abort_pass :
  assert property (p_abort_pass)
  else $error("dj_abort outside a pass or in a write-out that is not lost");
  a_dec_start :
  assert property (p_dec_start)
  else $error("decoder pass on a busy decoder or a capturing slot");
  a_it_start :
  assert property (p_it_start)
  else $error("iterative pass on a busy feed or a capturing slot");
  a_share :
  assert property (p_share)
  else $error("decoder and feed share a slot outside a write-out");
  a_feed_final :
  assert property (p_feed_final)
  else $error("feed runs on a final slot");
  a_dec_final :
  assert property (p_dec_final)
  else $error("dj_final not on the last pass by budget");
  a_dec_oldest :
  assert property (p_dec_oldest)
  else $error("decoder not given to the oldest ready sector");
  a_it_oldest :
  assert property (p_it_oldest)
  else $error("feed not given to the oldest sector with an iteration left");
  a_dec_fit :
  assert property (p_dec_fit)
  else $error("decoder pass started without room before the deadline");

  // ---------------------------------------------------------------------------
  // Store order
  // ---------------------------------------------------------------------------
  a_sweep_order :
  assert property (p_sweep_order)
  else $error("sweep out of command order");
  a_wait_rule :
  assert property (p_wait_rule)
  else $error("avg sector's first pass did not wait for the store");
  a_port :
  assert property (p_port)
  else $error("store request during a sweep");
  a_owner_kept :
  assert property (p_owner_kept)
  else $error("staging owner is not a held keep slot");
  a_plain_shift :
  assert property (p_plain_shift)
  else $error("shift on a sector without avg");

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  a_deadline :
  assert property (p_deadline)
  else $error("sector not final within five cycles of its deadline");
  a_release_time :
  assert property (p_release_time)
  else $error("status word of a ready head later than the release time");

  // ---------------------------------------------------------------------------
  // Slot reclaim
  // ---------------------------------------------------------------------------
  a_claim_head :
  assert property (p_claim_head)
  else $error("reclaim of the slot at the release head");
  a_claim_pin :
  assert property (p_claim_pin)
  else $error("reclaim of a final keep sector or a marked one");
  a_lost_state :
  assert property (p_lost_state)
  else $error("slot of a capturing sector is final");
  a_lost_handshake :
  assert property (!(dec_window && (dw_take || dx_take)) && !(it_window && iw_take))
  else $error("column of a lost pass taken");
  a_lost_dec_end :
  assert property (dec_orph_now |-> ##[1:LOST_END] dj_end)
  else $error("lost decoder pass not ended");
  a_lost_it_end :
  assert property (it_orph_now |-> ##[1:LOST_END] it_end)
  else $error("lost iterative pass not ended");

endmodule
