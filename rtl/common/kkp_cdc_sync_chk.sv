// ============================================================================
// kkp_cdc_sync_chk.sv : synchronizer output assertions
// ============================================================================

module kkp_cdc_sync_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] q
);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(q))
  else $error("kkp_cdc_sync: unknown output");

endmodule

bind kkp_cdc_sync kkp_cdc_sync_chk #(
    .WIDTH(WIDTH)
) u_kkp_cdc_sync_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .q    (q)
);
