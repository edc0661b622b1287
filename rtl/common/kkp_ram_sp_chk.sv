// ============================================================================
// kkp_ram_sp_chk.sv : one-port RAM access assertions
// ============================================================================

module kkp_ram_sp_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // The first edge after time zero is not checked. With a random start the
  // reset synchronizer can already be low, so its flops see no falling edge and
  // the logic behind them takes its reset only at that edge.

  a_en_known :
  assert property (@(posedge clk) 1'b1 |=> !$isunknown(en))
  else $error("kkp_ram_sp: unknown enable");

  a_access_known :
  assert property (@(posedge clk) 1'b1 |=> (en |-> !$isunknown({we, addr})))
  else $error("kkp_ram_sp: unknown write enable or address");

  a_addr_range :
  assert property (@(posedge clk) 1'b1 |=> (en |-> addr < DEPTH))
  else $error("kkp_ram_sp: address beyond depth");

endmodule

bind kkp_ram_sp kkp_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_kkp_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
