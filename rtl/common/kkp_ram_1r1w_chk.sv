// ============================================================================
// kkp_ram_1r1w_chk.sv : one-read one-write RAM access assertions
// ============================================================================

module kkp_ram_1r1w_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     wen,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic                     ren,
    input logic [$clog2(DEPTH)-1:0] raddr
);

  // The first edge after time zero is not checked. With a random start the
  // reset synchronizer can already be low, so its flops see no falling edge and
  // the logic behind them takes its reset only at that edge.

  a_en_known :
  assert property (@(posedge clk) 1'b1 |=> !$isunknown({wen, ren}))
  else $error("kkp_ram_1r1w: unknown enable");

  a_write_range :
  assert property (@(posedge clk) 1'b1 |=> (wen |-> !$isunknown(waddr) && waddr < DEPTH))
  else $error("kkp_ram_1r1w: bad write address");

  a_read_range :
  assert property (@(posedge clk) 1'b1 |=> (ren |-> !$isunknown(raddr) && raddr < DEPTH))
  else $error("kkp_ram_1r1w: bad read address");

  // The macros give no defined data for a read of the word being written
  a_no_collision :
  assert property (@(posedge clk) 1'b1 |=> (wen && ren |-> waddr != raddr))
  else $error("kkp_ram_1r1w: read and write of one address in one cycle");

endmodule

bind kkp_ram_1r1w kkp_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_kkp_ram_1r1w_chk (
    .clk  (clk),
    .wen  (wen),
    .waddr(waddr),
    .ren  (ren),
    .raddr(raddr)
);
