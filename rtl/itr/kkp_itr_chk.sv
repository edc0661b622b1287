// ============================================================================
// kkp_itr_chk.sv : timing-recovery load, NCO and stream invariants
// ============================================================================

module kkp_itr_chk #(
    parameter int LANES = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] bd_cnt,
    input logic        bd_sof,
    input logic        bd_eof,
    input logic [ 3:0] nco_cnt,
    input logic [24:0] nco_step,
    input logic [27:0] integ,
    input logic        fe_sof_next,
    input logic        fe_raw_sof,
    input logic        in_block,
    input logic [23:0] step_frag,
    input logic [23:0] zone_step,
    input logic [23:0] zone_ratio,
    input logic [23:0] est_step,
    input logic [23:0] est_ratio,
    input logic        est_started,
    input logic        est_rdy,
    input logic        est_ok,
    input logic [ 3:0] ld_cnt
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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
    step_q1  <= est_step;
    step_q2  <= step_q1;
    ratio_q1 <= est_ratio;
    ratio_q2 <= ratio_q1;
  end

  a_zone_steady :
  assert property (fe_raw_sof |-> est_step == step_q1 && step_q1 == step_q2 &&
                   est_ratio == ratio_q1 && ratio_q1 == ratio_q2);

  // The values in the estimator are the fragment's own, and not those still
  // held for the previous fragment's loads
  a_zone_own :
  assert property (fe_raw_sof |-> est_step == zone_step && est_ratio == zone_ratio);

  localparam logic [48:0] RATIO_ONE = 49'h4000_0000_0000;

  // The ratio is floor(2^46 / step)
  a_ratio_step :
  assert property (fe_raw_sof |-> 49'(est_ratio) * 49'(est_step) <= RATIO_ONE &&
                   (49'(est_ratio) + 49'd1) * 49'(est_step) > RATIO_ONE);

  // The estimate of a fragment is complete before its first block is resampled
  a_est_in_time :
  assert property (fe_sof_next |-> !(est_started && !est_rdy && est_ok));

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

  // --------------------------------------------------------------------------
  // Reset: no estimate is ready in the first cycle after the reset ends
  // --------------------------------------------------------------------------
  logic rst_q;
  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    if (rst_n && !rst_q) begin
      a_rdy_reset :
      assert (!est_rdy)
      else $error("estimate ready in the first cycle after reset");
    end
  end

endmodule

bind kkp_itr kkp_itr_chk #(
    .LANES(LANES)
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
    .zone_step  (step),
    .zone_ratio (ctl_ratio),
    .est_step   (u_est.step_e),
    .est_ratio  (u_est.ratio_e),
    .est_started(u_est.started),
    .est_rdy    (u_est.acq_rdy),
    .est_ok     (u_est.est_ok),
    .ld_cnt     (ld_cnt)
);
