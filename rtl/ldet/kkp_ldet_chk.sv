// ============================================================================
// kkp_ldet_chk.sv : loop detector stream assertions
// ============================================================================

module kkp_ldet_chk #(
    parameter int LANES = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] eq_cnt,
    input logic        eq_sof,
    input logic        eq_sof_cmd,
    input logic        eq_eof,
    input logic [23:0] eq_tgt,
    input logic [ 3:0] ld_cnt,
    input logic        ld_sof,
    input logic        ld_sof_cmd,
    input logic        ld_eof
);

  int unsigned up_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_cycles <= 0;
    else if (up_cycles < 8) up_cycles <= up_cycles + 1;
  end

  // Equalized stream contract
  a_eq_cnt_max :
  assert property (@(posedge clk) disable iff (!rst_n) eq_cnt <= 4'(LANES))
  else $error("kkp_ldet: eq_cnt above LANES");

  a_tgt_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(eq_tgt) |-> eq_sof)
  else $error("kkp_ldet: target changed outside a fragment start");

  // Fixed latency
  a_ld_latency :
  assert property (@(posedge clk) disable iff (!rst_n) up_cycles >= 3 |-> ld_cnt == $past(
      eq_cnt, 3
  ) && ld_sof == $past(
      eq_sof, 3
  ) && ld_sof_cmd == $past(
      eq_sof_cmd, 3
  ) && ld_eof == $past(
      eq_eof, 3
  ))
  else $error("kkp_ldet: decision stream not three cycles behind");

  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> ld_cnt == 4'd0 && !ld_sof && !ld_eof)
  else $error("kkp_ldet: output active in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ld_cnt, ld_sof, ld_sof_cmd, ld_eof}
  ))
  else $error("kkp_ldet: unknown control output");

endmodule

bind kkp_ldet kkp_ldet_chk #(
    .LANES(LANES)
) u_kkp_ldet_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .eq_cnt    (eq_cnt),
    .eq_sof    (eq_sof),
    .eq_sof_cmd(eq_sof_cmd),
    .eq_eof    (eq_eof),
    .eq_tgt    (eq_tgt),
    .ld_cnt    (ld_cnt),
    .ld_sof    (ld_sof),
    .ld_sof_cmd(ld_sof_cmd),
    .ld_eof    (ld_eof)
);
