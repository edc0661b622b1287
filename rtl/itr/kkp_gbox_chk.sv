// ============================================================================
// kkp_gbox_chk.sv : gearbox packing invariants
// ============================================================================

module kkp_gbox_chk #(
    parameter int LANES = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] ld_cnt,
    input logic       ld_sof,
    input logic       ld_eof,
    input logic       pk_vld,
    input logic [3:0] pk_cnt,
    input logic       pk_eof,
    input logic [4:0] held_cnt,
    input logic       held_sof,
    input logic       flush
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_held :
  assert property (held_cnt < 5'(LANES));
  a_pk_cnt :
  assert property (pk_vld |-> pk_cnt <= 4'(LANES));
  a_partial_last :
  assert property (pk_vld && pk_cnt != 4'(LANES) |-> pk_eof);
  a_flush_idle :
  assert property (flush |-> ld_cnt == 4'd0 && !ld_sof);
  a_sof_gap :
  assert property (ld_eof |=> !ld_sof);

  // The previous fragment's bauds and start mark have all left when the next
  // fragment starts, however short either is, so a start never drops them
  a_start_clean :
  assert property (ld_sof |-> held_cnt == 5'd0 && !held_sof && !flush);

endmodule

bind kkp_gbox kkp_gbox_chk #(
    .LANES(LANES)
) u_kkp_gbox_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ld_cnt  (ld_cnt),
    .ld_sof  (ld_sof),
    .ld_eof  (ld_eof),
    .pk_vld  (pk_vld),
    .pk_cnt  (pk_cnt),
    .pk_eof  (pk_eof),
    .held_cnt(held_cnt),
    .held_sof(held_sof),
    .flush   (flush)
);
