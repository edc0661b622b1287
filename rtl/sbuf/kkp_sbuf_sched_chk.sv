// ============================================================================
// kkp_sbuf_sched_chk.sv : scheduler rule assertions
// ============================================================================

module kkp_sbuf_sched_chk #(
    parameter int LANES = 8,
    parameter int SLOTS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   al_vld,
    input logic                   al_reclaim,
    input logic [            1:0] al_slot,
    input logic                   dec_lost_q,
    input logic                   it_lost_q,
    input logic [      SLOTS-1:0] pull,
    input logic [      SLOTS-1:0] sl_run,
    input logic [           16:0] sl_left   [SLOTS],
    input logic                   dj_start,
    input logic [            1:0] dj_slot,
    input logic [            3:0] dj_iters,
    input logic                   dj_final,
    input logic                   dj_abort,
    input logic                   dj_done,
    input logic                   dw_vld,
    input logic                   dx_vld,
    input logic                   dec_busy,
    input logic                   wo_q,
    input logic                   dx_seen,
    input logic                   it_start,
    input logic [            1:0] it_slot,
    input logic                   it_abort,
    input logic                   it_done,
    input logic                   it_run,
    input logic                   fr_vld,
    input logic [            1:0] fr_slot,
    input logic [      SLOTS-1:0] is_free,
    input logic [      SLOTS-1:0] is_drdy,
    input logic [      SLOTS-1:0] is_drun,
    input logic [      SLOTS-1:0] is_irdy,
    input logic [      SLOTS-1:0] is_irun,
    input logic [      SLOTS-1:0] is_final,
    input logic [      SLOTS-1:0] last_pass,
    input logic [      SLOTS-1:0] left_zero,
    input logic [      SLOTS-1:0] it_first,
    input logic [      SLOTS-1:0] it_wait,
    input logic [      SLOTS-1:0] fit_q,
    input logic [      SLOTS-1:0] fit_known,
    input logic [SLOTS*SLOTS-1:0] order_flat,
    input logic [      SLOTS-1:0] avg_wait,
    input logic [    SLOTS*3-1:0] slot_shift,
    input logic [            2:0] dj_shift
);

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) al_vld |-> is_free[al_slot] != al_reclaim)
  else $error("kkp_sbuf_sched: slot allocated twice, or a free slot reclaimed");

  // A reclaim leaves every slot busy and pulls in the oldest other slot.
  a_reclaim_pull :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_vld && al_reclaim && !fr_vld |-> $countones(
      pull
  ) == 1 && !pull[al_slot])
  else $error("kkp_sbuf_sched: reclaim without a pull-in of another slot");

  a_free_final :
  assert property (@(posedge clk) disable iff (!rst_n) fr_vld |-> is_final[fr_slot])
  else $error("kkp_sbuf_sched: slot released before it is final");

  a_one_dec :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      is_drun
  ) == int'(dec_busy && !dec_lost_q))
  else $error("kkp_sbuf_sched: decoder state and slot states disagree");

  a_one_it :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      is_irun
  ) <= int'(it_run && !it_lost_q) &&
      (!it_run || it_lost_q || is_irun[it_slot] || is_drun[it_slot] || is_final[it_slot]))
  else $error("kkp_sbuf_sched: iterative detector state and slot states disagree");

  // The feed shares a slot with the decoder only during the write-out of a
  // pass that is not the sector's last.
  a_dec_it_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_busy && it_run && dj_slot == it_slot |-> dx_seen && !dj_final)
  else $error("kkp_sbuf_sched: decoder and iterative detector on one slot outside a write-out");

  a_feed_on_final :
  assert property (@(posedge clk) disable iff (!rst_n) (it_run && is_final[it_slot]) [* 4] |-> 1'b0)
  else $error("kkp_sbuf_sched: iterative pass left running on a final slot");

  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fr_vld |-> !(it_run && it_slot == fr_slot) && !(dec_busy && dj_slot == fr_slot))
  else $error("kkp_sbuf_sched: slot released while a pass runs on it");

  // ---------------------------------------------------------------------------
  // Pass starts
  // ---------------------------------------------------------------------------
  // The previous cycle's slot vectors, indexed by this cycle's slot
  logic [      SLOTS-1:0] ready_d;
  logic [      SLOTS-1:0] it_ready_d;
  logic [      SLOTS-1:0] last_pass_d;
  logic [SLOTS*SLOTS-1:0] order_d;
  logic [      SLOTS-1:0] wait_d;
  logic [    SLOTS*3-1:0] shift_d;

  always_ff @(posedge clk) begin
    ready_d     <= is_drdy & fit_known & fit_q & ~avg_wait;
    wait_d      <= avg_wait;
    shift_d     <= slot_shift;
    it_ready_d  <= it_first & it_wait & fit_known & fit_q;
    last_pass_d <= last_pass;
    order_d     <= order_flat;
  end

  a_dec_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> ready_d[dj_slot])
  else $error("kkp_sbuf_sched: decoder pass started on a slot that was not ready");

  a_dec_start_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      dj_start |-> (order_d[dj_slot*SLOTS+:SLOTS] & ready_d) == '0)
  else $error("kkp_sbuf_sched: decoder pass started while an older slot was ready");

  a_dec_start_wait :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> !wait_d[dj_slot])
  else $error("kkp_sbuf_sched: decoder pass started on a slot held by avg_wait");

  a_dec_shift :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> dj_shift == shift_d[dj_slot*3+:3])
  else $error("kkp_sbuf_sched: dj_shift is not the slot's shift");

  a_dec_final :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> dj_final == last_pass_d[dj_slot])
  else $error("kkp_sbuf_sched: dj_final is not the budget rule");

  a_it_start_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) it_start |-> it_ready_d[it_slot])
  else $error("kkp_sbuf_sched: iterative pass not on the oldest slot with an iteration left");

  a_it_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) it_start |-> !$past(it_run))
  else $error("kkp_sbuf_sched: iterative pass started while one runs");

  a_dec_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> !$past(dec_busy))
  else $error("kkp_sbuf_sched: decoder pass started while one runs");

  // ---------------------------------------------------------------------------
  // Pass ends
  // ---------------------------------------------------------------------------
  a_abort_write_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      dj_abort |-> dec_busy && ((!wo_q && !dj_done) || dec_lost_q))
  else $error("kkp_sbuf_sched: decoder pass aborted during its write-out, and not orphaned");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dj_abort |=> !dj_abort)
  else $error("kkp_sbuf_sched: dj_abort longer than one cycle");

  a_done_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) dj_done |-> dec_busy)
  else $error("kkp_sbuf_sched: dj_done outside a pass");

  a_it_done_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) it_done |-> it_run)
  else $error("kkp_sbuf_sched: it_done outside a pass");

  a_it_abort_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      it_abort |-> it_run && (it_lost_q || left_zero[it_slot] || is_final[it_slot]))
  else
    $error("kkp_sbuf_sched: iterative pass aborted before its deadline or the end of its sector");

  // ---------------------------------------------------------------------------
  // Pass lengths against their budget
  // ---------------------------------------------------------------------------
  `include "kkp_defs.vh"
  `include "kkp_sbuf_pass.vh"

  int dec_age;
  int it_age;
  int dec_budget;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_age <= 0;
      it_age  <= 0;
    end else begin
      dec_age <= dj_start ? 1 : dec_age + 1;
      it_age  <= it_start ? 1 : it_age + 1;
    end
  end

  always_comb begin
    dec_budget = PASS_ITER * ((dj_iters == 4'd0) ? 1 : int'(dj_iters))
               + (dj_final ? PASS_FIN_FIXED : PASS_DEC_FIXED);
  end

  a_dec_length :
  assert property (@(posedge clk) disable iff (!rst_n) dj_done && !dj_start |-> dec_age <= dec_budget)
  else $error("kkp_sbuf_sched: decoder pass of %0d cycles, budget %0d", dec_age, dec_budget);

  a_it_length :
  assert property (@(posedge clk) disable iff (!rst_n) it_done && !it_start |-> it_age <= PASS_IT)
  else $error("kkp_sbuf_sched: iterative pass of %0d cycles, budget %0d", it_age, PASS_IT);

  // ---------------------------------------------------------------------------
  // Deadlines
  // ---------------------------------------------------------------------------
  // A sector is final within five cycles of its deadline, unless its decoder
  // pass is in the write-out, which always runs to dj_done.
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_deadline
      a_final_by_deadline :
      assert property (@(posedge clk) disable iff (!rst_n)
          left_zero[g] && (is_drdy[g] || is_irdy[g] || is_irun[g]
                           || (is_drun[g] && !wo_q && !dw_vld && !dx_vld)) [* 6] |-> 1'b0)
      else $error("kkp_sbuf_sched: slot %0d not final at its deadline", g);

      // Loads at capture end and pull-ins both take the smaller value, so a
      // running counter, pulled in or not, never rises. The previous value is
      // kept here because $past of an array element does not build in every
      // simulator.
      logic [16:0] left_was;
      always_ff @(posedge clk) left_was <= sl_left[g];

      a_left_no_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
          sl_run[g] && !(al_vld && al_slot == g) |=> sl_left[g] <= left_was)
      else $error("kkp_sbuf_sched: deadline counter of slot %0d rose", g);
    end
  endgenerate

endmodule

bind kkp_sbuf_sched kkp_sbuf_sched_chk #(
    .LANES(LANES),
    .SLOTS(SLOTS)
) u_kkp_sbuf_sched_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .al_vld    (al_vld),
    .al_reclaim(al_reclaim),
    .al_slot   (al_slot),
    .dec_lost_q(dec_lost_q),
    .it_lost_q (it_lost_q),
    .pull      (pull),
    .sl_run    (sl_run),
    .sl_left   (sl_left),
    .dj_start  (dj_start),
    .dj_slot   (dj_slot),
    .dj_iters  (dj_iters),
    .dj_final  (dj_final),
    .dj_abort  (dj_abort),
    .dj_done   (dj_done),
    .dw_vld    (dw_vld),
    .dx_vld    (dx_vld),
    .dec_busy  (dec_busy),
    .wo_q      (wo_q),
    .dx_seen   (dx_seen),
    .it_start  (it_start),
    .it_slot   (it_slot),
    .it_abort  (it_abort),
    .it_done   (it_done),
    .it_run    (it_run),
    .fr_vld    (fr_vld),
    .fr_slot   (fr_slot),
    .is_free   (is_free),
    .is_drdy   (is_drdy),
    .is_drun   (is_drun),
    .is_irdy   (is_irdy),
    .is_irun   (is_irun),
    .is_final  (is_final),
    .last_pass (last_pass),
    .left_zero (left_zero),
    .it_first  (it_first),
    .it_wait   (it_wait),
    .fit_q     (fit_q),
    .fit_known (fit_known),
    .order_flat(order_flat),
    .avg_wait  (avg_wait),
    .slot_shift(slot_shift),
    .dj_shift  (dj_shift)
);
