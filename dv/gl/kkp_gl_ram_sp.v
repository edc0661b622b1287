// ============================================================================
// kkp_gl_ram_sp.v : one-port macro model for netlist simulation
// ============================================================================

`timescale 1ps / 1ps

module kkp_gl_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output wire [        WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem  [0:DEPTH-1];
  reg [WIDTH-1:0] rd_q;

  // The read word holds through writes and idle cycles, as the wrapper's own
  // model does under RTL simulation.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_q <= mem[addr_in];
      end
    end
  end

  assign rd_out = rd_q;

endmodule
