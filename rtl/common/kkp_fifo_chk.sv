// ============================================================================
// kkp_fifo_chk.sv : FIFO handshake and level assertions
// ============================================================================

module kkp_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_vld,
    input logic                       in_rdy,
    input logic                       out_vld,
    input logic                       out_rdy,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  // Closed while in reset
  // Reset held over a clock edge, so that a random start state has met it
  logic reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  a_reset_closed :
  assert property (@(posedge clk) !rst_n && reset_held |-> !in_rdy && !out_vld)
  else $error("kkp_fifo: port open in reset");

  // Level bounds
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
  else $error("kkp_fifo: level above depth");

  a_ready_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> in_rdy == (level < DEPTH))
  else $error("kkp_fifo: in_rdy disagrees with level");

  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) out_vld |-> level != 0)
  else $error("kkp_fifo: out_vld with level zero");

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_vld && !out_rdy |=> out_vld && $stable(
      out_data
  ))
  else $error("kkp_fifo: output changed before it was taken");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_rdy, out_vld, level}))
  else $error("kkp_fifo: unknown control output");

endmodule

bind kkp_fifo kkp_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_kkp_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_vld  (in_vld),
    .in_rdy  (in_rdy),
    .out_vld (out_vld),
    .out_rdy (out_rdy),
    .out_data(out_data),
    .level   (level)
);
