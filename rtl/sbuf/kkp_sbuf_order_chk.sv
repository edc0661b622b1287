// ============================================================================
// kkp_sbuf_order_chk.sv : store order, wait and port assertions
// ============================================================================

module kkp_sbuf_order_chk #(
    parameter int SLOTS = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               al_vld,
    input logic [        1:0] al_slot,
    input logic               al_keep,
    input logic               we_vld,
    input logic               we_rdy,
    input logic               dj_start,
    input logic [        1:0] dj_slot,
    input logic               fr_vld,
    input logic [        1:0] fr_slot,
    input logic               sw_start,
    input logic               sw_busy,
    input logic               sw_done,
    input logic               em_req,
    input logic               sg_own,
    input logic [        1:0] sg_slot,
    input logic               sg_clr,
    input logic               held,
    input logic [  SLOTS-1:0] busy,
    input logic [  SLOTS-1:0] keep,
    input logic [  SLOTS-1:0] avg,
    input logic [  SLOTS-1:0] kept,
    input logic [  SLOTS-1:0] started,
    input logic [  SLOTS-1:0] step_pend,
    input logic [  SLOTS-1:0] step_run,
    input logic [  SLOTS-1:0] mark,
    input logic [SLOTS*3-1:0] slot_shift,
    input logic [  SLOTS-1:0] cand_used,
    input logic [  SLOTS-1:0] used
);

  // ---------------------------------------------------------------------------
  // Command order seen by the checker
  // ---------------------------------------------------------------------------
  // Each allocation gets the next number, so a smaller number is older.
  int unsigned seq        [SLOTS];
  int unsigned next_seq;
  int unsigned last_sweep;
  logic        any_sweep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq   <= 0;
      any_sweep  <= 1'b0;
      last_sweep <= 0;
      for (int k = 0; k < SLOTS; k++) seq[k] <= 0;
    end else begin
      if (al_vld) begin
        seq[al_slot] <= next_seq;
        next_seq     <= next_seq + 1;
      end
      if (sw_start) begin
        any_sweep <= 1'b1;
        for (int k = 0; k < SLOTS; k++) begin
          if (step_run[k]) last_sweep <= seq[k];
        end
      end
    end
  end

  // keep steps and marks outstanding on slots older than slot k
  function automatic logic older_open(int k, logic [SLOTS-1:0] steps, logic [SLOTS-1:0] marks);
    older_open = 1'b0;
    for (int j = 0; j < SLOTS; j++) begin
      if (j != k && busy[j] && seq[j] < seq[k] && (steps[j] || marks[j])) older_open = 1'b1;
    end
  endfunction

  // Open store work ahead of each slot, and the store's state, as of the
  // cycle before
  logic [SLOTS-1:0] mark_d;
  logic             store_d;
  logic             held_d;
  logic [SLOTS-1:0] wait_ok;

  always_ff @(posedge clk) begin
    mark_d  <= mark;
    held_d  <= held;
    store_d <= sw_busy || sw_done || sw_start || em_req;
  end

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      wait_ok[k] = !older_open(k, keep & (step_pend | step_run), '0) &&
          !older_open(k, '0, mark_d) && !held_d && !store_d && !sw_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep order
  // ---------------------------------------------------------------------------
  a_sweep_one :
  assert property (@(posedge clk) disable iff (!rst_n) sw_start |-> $onehot(step_run))
  else $error("kkp_sbuf_order: sweep started without exactly one running step");

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      a_sweep_order :
      assert property (@(posedge clk) disable iff (!rst_n) sw_start && step_run[g] |-> !older_open(
          g, keep & (step_pend | step_run), '0
      ) && (!any_sweep || seq[g] > last_sweep))
      else $error("kkp_sbuf_order: sweep of slot %0d out of command order", g);

      a_sweep_owner :
      assert property (@(posedge clk) disable iff (!rst_n) sw_start && step_run[g] |-> sg_own && sg_slot == g)
      else $error("kkp_sbuf_order: sweep of slot %0d, which does not own the staging region", g);

      // The scheduler takes the pass one cycle before dj_start. Marks set by
      // a write event in the start's own cycle belong to a younger command,
      // and a request in flight in the cycle before has not yet changed the
      // store's count, so both are taken from that cycle.
      a_wait_rule :
      assert property (@(posedge clk) disable iff (!rst_n)
          dj_start && dj_slot == g && avg[g] && !started[g] |-> wait_ok[g])
      else
        $error("kkp_sbuf_order: first pass of avg slot %0d started with older store work open", g);

      a_plain_shift :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy[g] && !avg[g] |-> slot_shift[g*3+:3] == 3'd0)
      else $error("kkp_sbuf_order: slot %0d without avg has a shift", g);

      a_first_shift :
      assert property (@(posedge clk) disable iff (!rst_n)
          dj_start && dj_slot == g && !started[g] |=> slot_shift[g*3+:3] == $past(
          slot_shift[g*3+:3], 2
      ) && used[g] == $past(
          cand_used[g]
      ))
      else $error("kkp_sbuf_order: slot %0d holds another shift than dj_shift", g);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Store port
  // ---------------------------------------------------------------------------
  a_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sw_start || em_req |-> !sw_busy)
  else $error("kkp_sbuf_order: store request while a sweep runs");

  a_port_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(sw_start && em_req))
  else $error("kkp_sbuf_order: sweep start and empty in one cycle");

  a_done_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done |-> step_run != '0)
  else $error("kkp_sbuf_order: sw_done with no step running");

  // ---------------------------------------------------------------------------
  // Ownership and release
  // ---------------------------------------------------------------------------
  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sg_own |-> busy[sg_slot] && kept[sg_slot])
  else $error("kkp_sbuf_order: staging owner is not a kept slot");

  a_clear_with_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sg_clr |-> sg_own && $past(
      al_vld && al_keep
  ))
  else $error("kkp_sbuf_order: staging cleared without a new owner");

  // slot k holds the newest of the busy slots
  function automatic logic newest(int k);
    newest = 1'b1;
    for (int j = 0; j < SLOTS; j++) begin
      if (j != k && busy[j] && seq[j] >= seq[k]) newest = 1'b0;
    end
  endfunction

  // Only a reclaim allocates a busy slot, which is the newest, and never one
  // with a running sweep or a mark.
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_vld && busy[al_slot] |-> newest(al_slot) && !step_run[al_slot] && !mark[al_slot])
  else $error("kkp_sbuf_order: slot reclaimed that is not the newest, or with a sweep or a mark");

  a_release_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      fr_vld |-> busy[fr_slot] && !step_pend[fr_slot] && !step_run[fr_slot] && !mark[fr_slot])
  else $error("kkp_sbuf_order: slot released with store work open");

  a_we_ready :
  assert property (@(posedge clk) disable iff (!rst_n) we_vld |-> we_rdy)
  else $error("kkp_sbuf_order: write event taken while one is held");

endmodule

bind kkp_sbuf_order kkp_sbuf_order_chk #(
    .SLOTS(SLOTS)
) u_kkp_sbuf_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .al_vld    (al_vld),
    .al_slot   (al_slot),
    .al_keep   (al_keep),
    .we_vld    (we_vld),
    .we_rdy    (we_rdy),
    .dj_start  (dj_start),
    .dj_slot   (dj_slot),
    .fr_vld    (fr_vld),
    .fr_slot   (fr_slot),
    .sw_start  (sw_start),
    .sw_busy   (sw_busy),
    .sw_done   (sw_done),
    .em_req    (em_req),
    .sg_own    (sg_own),
    .sg_slot   (sg_slot),
    .sg_clr    (sg_clr),
    .held      (held),
    .busy      (busy),
    .keep      (keep),
    .avg       (avg),
    .kept      (kept),
    .started   (started),
    .step_pend (step_pend),
    .step_run  (step_run),
    .mark      (mark),
    .slot_shift(slot_shift),
    .cand_used (cand_used),
    .used      (used)
);
