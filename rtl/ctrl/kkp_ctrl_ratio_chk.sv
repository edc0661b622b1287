// ============================================================================
// kkp_ctrl_ratio_chk.sv : zone ratio divider and driven ratio
// ============================================================================

module kkp_ctrl_ratio_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        busy,
    input logic        done,
    input logic [23:0] step,
    input logic [23:0] ratio,
    input logic [23:0] ctl_step,
    input logic [23:0] ctl_ratio
);

  localparam int BITS = 24;
  localparam logic [48:0] RATIO_ONE = 49'h4000_0000_0000;
  localparam logic [23:0] STEP_MIN = 24'd4236671;
  localparam logic [23:0] STEP_MAX = 24'd8388608;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit is_floor(logic [23:0] quotient, logic [23:0] divisor);
    return 49'(quotient) * 49'(divisor) <= RATIO_ONE &&
        (49'(quotient) + 49'd1) * 49'(divisor) > RATIO_ONE;
  endfunction

  // --------------------------------------------------------------------------
  // Divider
  // --------------------------------------------------------------------------
  a_start_idle :
  assert property (start |-> !busy)
  else $error("kkp_ctrl: ratio division started while one runs");

  a_done_time :
  assert property (start |-> ##(BITS+1) done)
  else $error("kkp_ctrl: ratio not ready %0d cycles after its start", BITS + 1);

  a_done_once :
  assert property (done |-> !busy)
  else $error("kkp_ctrl: ratio done while the divider still runs");

  // Steps outside the legal range give an invalid entry, whose ratio is never driven
  a_quotient :
  assert property (done && step >= STEP_MIN && step <= STEP_MAX |-> is_floor(ratio, step))
  else $error("kkp_ctrl: ratio %h is not floor(2^46 / %0d)", ratio, step);

  // --------------------------------------------------------------------------
  // Read path zone port
  // --------------------------------------------------------------------------
  a_ctl_ratio :
  assert property (is_floor(ctl_ratio, ctl_step))
  else $error("kkp_ctrl: ctl_ratio %h does not belong to step %0d", ctl_ratio, ctl_step);

endmodule

bind kkp_ctrl kkp_ctrl_ratio_chk u_kkp_ctrl_ratio_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (u_regs.u_ratio.start),
    .busy     (u_regs.u_ratio.busy_q),
    .done     (u_regs.u_ratio.done),
    .step     (u_regs.u_ratio.step_q),
    .ratio    (u_regs.u_ratio.ratio),
    .ctl_step (ctl_zone[23:0]),
    .ctl_ratio(ctl_ratio)
);
