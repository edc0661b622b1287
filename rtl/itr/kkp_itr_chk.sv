// ============================================================================
// kkp_itr_chk.sv : timing-recovery load, NCO and stream invariants
// ============================================================================

module kkp_itr_chk #(
    parameter int LANES  = 8,
    parameter int FRAG_W = 5,
    parameter int POST   = 25,
    parameter int LEAD   = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] bd_cnt,
    input logic                bd_sof,
    input logic                bd_eof,
    input logic [         3:0] nco_cnt,
    input logic [        24:0] nco_step,
    input logic [        27:0] integ,
    input logic                fe_sof_next,
    input logic                fe_raw_sof,
    input logic                in_block,
    input logic [        23:0] step_frag,
    input logic [        23:0] step_sof,
    input logic [        23:0] zone_step,
    input logic [        23:0] zone_ratio,
    input logic [        23:0] cap_step,
    input logic [        23:0] cap_ratio,
    input logic [        10:0] grid_start,
    input logic [        23:0] grid_inc,
    input logic                fin_go,
    input logic [  FRAG_W-1:0] fin_tag,
    input logic [  FRAG_W-1:0] res_tag,
    input logic [  FRAG_W-1:0] raw_tag,
    input logic [  FRAG_W-1:0] nco_at,
    input logic [  FRAG_W-1:0] dc_at,
    input logic [  FRAG_W-1:0] gain_at,
    input logic                fin_e3,
    input logic                last_vec,
    input logic                last_in,
    input logic                copy_wait,
    input logic [    LEAD-1:0] lead_rdy,
    input logic [    POST-1:0] post,
    input logic                res_vld,
    input logic                res_est,
    input logic                res_done,
    input logic [         1:0] slot_next,
    input logic [         1:0] res_slot,
    input logic [         1:0] nco_slot,
    input logic                nco_est,
    input logic [    FRAG_W:0] wr_ptr,
    input logic [    FRAG_W:0] nco_ptr,
    input logic                dc_use,
    input logic                gain_use,
    input logic                dc_any,
    input logic                gain_any,
    input logic                dc_est,
    input logic                dc_done,
    input logic                gain_est,
    input logic                gain_done,
    input logic                acq_rdy,
    input logic [        24:0] load_step,
    input logic [LANES*28-1:0] load_mul,
    input logic [         2:0] taken,
    input logic                acq_nominal,
    input logic                fe_sof,
    input logic                ld_sof,
    input logic [         3:0] ld_cnt
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int DEPTH = 1 << FRAG_W;

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  a_bd_cnt :
  assert property (bd_cnt <= 4'(LANES));
  a_ld_cnt :
  assert property (ld_cnt <= 4'(LANES));
  a_nco_cnt :
  assert property (nco_cnt <= 4'(LANES));
  a_bd_sof_cnt :
  assert property (bd_sof |-> bd_cnt != 4'd0);
  a_sof_eof :
  assert property (bd_eof |-> !bd_sof || bd_cnt != 4'd0);

  // Every fragment starts its bauds before it ends, so that the streams
  // behind pair every end with a start
  logic bd_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bd_open <= 1'b0;
    else if (bd_eof) bd_open <= 1'b0;
    else if (bd_sof) bd_open <= 1'b1;
  end

  a_bd_sof_each :
  assert property (bd_eof |-> bd_sof || bd_open);

  // A nominal load places a baud in the fragment's first block
  logic nominal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) nominal_q <= 1'b0;
    else if (fe_sof_next) nominal_q <= acq_nominal;
  end

  a_nominal_baud :
  assert property (fe_sof && nominal_q |-> nco_cnt != 4'd0);

  // --------------------------------------------------------------------------
  // Acquisition: step and ratio
  // --------------------------------------------------------------------------
  // The window grid and the basis increment are registered twice from the
  // step and ratio, so both must hold for two cycles before the raw tap's sof
  logic [23:0] step_q1;
  logic [23:0] step_q2;
  logic [23:0] ratio_q1;
  logic [23:0] ratio_q2;

  always_ff @(posedge clk) begin
    step_q1  <= zone_step;
    step_q2  <= step_q1;
    ratio_q1 <= zone_ratio;
    ratio_q2 <= ratio_q1;
  end

  a_zone_steady :
  assert property (fe_raw_sof |-> zone_step == step_q1 && step_q1 == step_q2 &&
                   zone_ratio == ratio_q1 && ratio_q1 == ratio_q2);

  localparam logic [48:0] RATIO_ONE = 49'h4000_0000_0000;

  // The ratio is floor(2^46 / step)
  a_ratio_step :
  assert property (fe_raw_sof |-> 49'(zone_ratio) * 49'(zone_step) <= RATIO_ONE &&
                   (49'(zone_ratio) + 49'd1) * 49'(zone_step) > RATIO_ONE);

  // A fragment estimated at its finish was summed on the window grid and basis
  // increment of the step and ratio captured at its sof, whatever the port
  // holds by then
  logic [35:0] grid_last;
  assign grid_last = (36'(cap_step) * 36'd160 + 36'h3F_FFFF) >> 22;

  a_zone_own :
  assert property (fin_go |-> 11'(grid_last) == grid_start && grid_inc == {2'b00, cap_ratio[23:2]});

  // --------------------------------------------------------------------------
  // Estimate: the flags are copied before the last vector, a finish never
  // meets a fragment still waiting for its vectors, and a copy is never
  // replaced while an estimate still reads it
  // --------------------------------------------------------------------------
  logic flags_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flags_in <= 1'b0;
    else if (fin_go) flags_in <= 1'b0;
    else if (fin_e3) flags_in <= 1'b1;
  end

  a_flags_first :
  assert property (last_vec |-> flags_in);
  a_copy_free :
  assert property (last_in |-> lead_rdy == '0 && post[POST-2:0] == '0);
  a_fin_free :
  assert property (fin_go |-> !copy_wait);

  // --------------------------------------------------------------------------
  // Load queue
  // --------------------------------------------------------------------------
  logic [FRAG_W:0] fill;
  assign fill = wr_ptr - nco_ptr;

  a_queue_room :
  assert property (fe_raw_sof |-> fill < (FRAG_W + 1)'(DEPTH));
  a_queue_take :
  assert property (fe_sof_next |-> fill != '0);
  a_queue_fe :
  assert property (dc_use |-> dc_any);
  a_queue_gain :
  assert property (gain_use |-> gain_any);
  // Result slots held from a finish to the fragment's fe_sof_next, against
  // an ownership model of the checker's own
  logic [3:0] slot_own;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_own <= '0;
    end else begin
      if (fe_sof_next && nco_est) slot_own[nco_slot] <= 1'b0;
      if (fin_go) slot_own[slot_next] <= 1'b1;
    end
  end

  a_slot_free :
  assert property (fin_go |-> !slot_own[slot_next]);
  a_result_open :
  assert property (res_vld |-> res_est && !res_done && slot_own[res_slot]);

  // Every use takes the result of an estimate finished after the fragment's
  // own raw sof, or nominal loads when there is none, so that nothing from
  // before a reset or from an earlier fragment is taken
  logic [DEPTH-1:0] own_fin;
  logic [DEPTH-1:0] own_res;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_fin <= '0;
      own_res <= '0;
    end else begin
      if (fin_go) own_fin[fin_tag] <= 1'b1;
      if (res_vld) own_res[res_tag] <= 1'b1;
      if (fe_raw_sof) begin
        own_fin[raw_tag] <= 1'b0;
        own_res[raw_tag] <= 1'b0;
      end
    end
  end

  // The loads at a use point were registered in the cycle before
  logic nco_own_q;
  logic dc_took_q;
  logic dc_own_q;
  logic gain_took_q;
  logic gain_own_q;

  always_ff @(posedge clk) begin
    nco_own_q   <= own_res[nco_at];
    dc_took_q   <= dc_any && dc_est && dc_done;
    dc_own_q    <= own_res[dc_at];
    gain_took_q <= gain_any && gain_est && gain_done;
    gain_own_q  <= own_res[gain_at];
  end

  a_result_own :
  assert property (res_vld |-> own_fin[res_tag]);
  a_nco_own :
  assert property (fe_sof_next |-> acq_nominal == !nco_own_q);
  a_dc_own :
  assert property (dc_use |-> dc_took_q == dc_own_q);
  a_gain_own :
  assert property (gain_use |-> gain_took_q == gain_own_q);

  // The queue's own taps of the delay line agree with the front end
  a_use_align :
  assert property (fe_sof_next == $past(gain_use, 2));

  // Every load is complete when it is used, and so was it in the cycle
  // before, from which the loads are registered
  logic dc_pend;
  logic gain_pend;
  assign dc_pend   = dc_any && dc_est && !dc_done;
  assign gain_pend = gain_any && gain_est && !gain_done;

  a_dc_ready :
  assert property (dc_use |-> !$past(dc_pend));
  a_gain_ready :
  assert property (gain_use |-> !$past(gain_pend));
  a_nco_ready :
  assert property (fe_sof_next |-> acq_rdy);

  // The NCO takes the step multiples of the step it loads
  logic mul_ok;
  always_comb begin
    mul_ok = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (load_mul[k*28+:28] != 28'(load_step) * 28'(k + 1)) mul_ok = 1'b0;
    end
  end

  a_mul_load :
  assert property (fe_sof_next |-> mul_ok);

  // The step a fragment is resampled at is the one at its own raw sof,
  // against a queue of the checker's own
  logic [23:0] own_step[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_step.delete();
    end else begin
      if (fe_sof_next) begin
        if (own_step.size() == 0) begin
          a_step_known :
          assert (0)
          else $error("fragment taken with no raw sof before it");
        end else begin
          a_step_own :
          assert (step_sof == own_step[0])
          else $error("fragment taken at step %h, captured %h", step_sof, own_step[0]);
          void'(own_step.pop_front());
        end
      end
      if (fe_raw_sof) own_step.push_back(zone_step);
    end
  end

  // --------------------------------------------------------------------------
  // NCO: the step stays above one sample per baud and the integrator in range
  // --------------------------------------------------------------------------
  a_step_min :
  assert property (nco_step >= 25'h040_4000);
  a_integ :
  assert property ($signed(integ) <= 28'sd134217727 && $signed(integ) >= -28'sd134217728);

  // the fragment's step holds from its first block to its last
  a_step_frag :
  assert property (in_block && !fe_sof_next |=> $stable(step_frag));

  // Fragments taken and not yet on the decision stream
  a_taken_room :
  assert property (fe_sof_next && !ld_sof |-> taken != 3'd7);
  a_taken_any :
  assert property (ld_sof && !fe_sof_next |-> taken != 3'd0);

  // --------------------------------------------------------------------------
  // Reset: the queue and the estimate are empty and no load is ready in the
  // first cycle after the reset ends
  // --------------------------------------------------------------------------
  logic rst_q;
  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    if (rst_n && !rst_q) begin
      a_rdy_reset :
      assert (!acq_rdy)
      else $error("loads ready in the first cycle after reset");
      a_empty_reset :
      assert (fill == '0 && taken == '0 && !copy_wait && lead_rdy == '0 && post == '0)
      else $error("load queue, result slots or estimate not empty after reset");
    end
  end

endmodule

bind kkp_itr kkp_itr_chk #(
    .LANES (LANES),
    .FRAG_W(FRAG_W)
) u_kkp_itr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bd_cnt     (bd_cnt),
    .bd_sof     (bd_sof),
    .bd_eof     (bd_eof),
    .nco_cnt    (nco_cnt),
    .nco_step   (nco_step),
    .integ      (u_nco.integ),
    .fe_sof_next(fe_sof_next),
    .fe_raw_sof (fe_raw_sof),
    .in_block   (in_block),
    .step_frag  (step_frag),
    .step_sof   (step_sof),
    .zone_step  (step),
    .zone_ratio (ctl_ratio),
    .cap_step   (u_est.step_cap),
    .cap_ratio  (u_est.ratio_cap),
    .grid_start (u_est.win_start[10*11+:11]),
    .grid_inc   (u_est.inc),
    .fin_go     (u_est.fin_go),
    .fin_tag    (fin_tag),
    .res_tag    (res_tag),
    .raw_tag    (raw_tag),
    .nco_at     (u_frag.nco_at),
    .dc_at      (u_frag.dc_at),
    .gain_at    (u_frag.gain_at),
    .fin_e3     (u_est.fin_e3),
    .last_vec   (u_est.last_vec),
    .last_in    (u_est.last_in),
    .copy_wait  (u_est.s1_armed),
    .lead_rdy   (u_est.lead_rdy),
    .post       (u_est.post),
    .res_vld    (res_vld),
    .res_est    (u_frag.q_est[res_tag]),
    .res_done   (u_frag.slot_done[u_frag.res_slot]),
    .slot_next  (u_frag.slot_next),
    .res_slot   (u_frag.res_slot),
    .nco_slot   (u_frag.nco_slot),
    .nco_est    (u_frag.q_est[u_frag.nco_at]),
    .wr_ptr     (u_frag.wr_ptr),
    .nco_ptr    (u_frag.nco_ptr),
    .dc_use     (u_frag.dc_use),
    .gain_use   (u_frag.gain_use),
    .dc_any     (u_frag.dc_any),
    .gain_any   (u_frag.gain_any),
    .dc_est     (u_frag.q_est[u_frag.dc_at]),
    .dc_done    (u_frag.slot_done[u_frag.dc_slot]),
    .gain_est   (u_frag.q_est[u_frag.gain_at]),
    .gain_done  (u_frag.slot_done[u_frag.gain_slot]),
    .acq_rdy    (itr_acq_rdy),
    .load_step  (acq_step),
    .load_mul   (acq_mul),
    .taken      (taken),
    .acq_nominal(acq_nominal),
    .fe_sof     (fe_sof),
    .ld_sof     (ld_sof),
    .ld_cnt     (ld_cnt)
);
