// ============================================================================
// kkp_gl_ram_rf.v : 1R1W register-file macro model for netlist simulation
// ============================================================================

`timescale 1ps / 1ps

module kkp_gl_ram_rf #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 64
) (
    input  wire                     wclk,
    input  wire                     rclk,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output wire [        WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  // Write with bit mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Registered read, held while ren_in is low
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_q <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_q;

endmodule
