// ============================================================================
// kkp_sbuf_comb_chk.sv : load combination assertions
// ============================================================================

module kkp_sbuf_comb_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       cb_vld,
    input logic [2:0] cb_shift,
    input logic       cb_use,
    input logic       dl_vld
);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cb_vld
  ) && (!cb_vld || !$isunknown(
      {cb_shift, cb_use}
  )))
  else $error("kkp_sbuf_comb: unknown control input");

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_vld |-> (cb_shift <= 3'd4) && (!cb_use || (cb_shift != 3'd0)))
  else $error("kkp_sbuf_comb: shift out of range for the load");

  a_vld_two_after :
  assert property (@(posedge clk) disable iff (!rst_n) cb_vld |-> ##2 dl_vld)
  else $error("kkp_sbuf_comb: load data not two cycles after its valid");

  a_vld_only_after :
  assert property (@(posedge clk) disable iff (!rst_n) dl_vld |-> $past(cb_vld, 2))
  else $error("kkp_sbuf_comb: load data without a valid two cycles before");

endmodule

bind kkp_sbuf_comb kkp_sbuf_comb_chk u_kkp_sbuf_comb_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .cb_vld  (cb_vld),
    .cb_shift(cb_shift),
    .cb_use  (cb_use),
    .dl_vld  (dl_vld)
);
