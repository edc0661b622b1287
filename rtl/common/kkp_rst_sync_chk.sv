// ============================================================================
// kkp_rst_sync_chk.sv : reset synchronizer assertions
// ============================================================================

module kkp_rst_sync_chk (
    input logic clk,
    input logic arst_n,
    input logic rst_n
);

  a_assert_async :
  assert property (@(posedge clk) !arst_n |-> !rst_n)
  else $error("kkp_rst_sync: reset output high while input low");

  a_release_sync :
  assert property (@(posedge clk) $rose(rst_n) |-> $past(arst_n))
  else $error("kkp_rst_sync: release not synchronized");

endmodule

bind kkp_rst_sync kkp_rst_sync_chk u_kkp_rst_sync_chk (
    .clk   (clk),
    .arst_n(arst_n),
    .rst_n (rst_n)
);
