// ============================================================================
// kkp_gl_macros.v : memory macros named as in the netlist
// ============================================================================

`timescale 1ps / 1ps

// Each macro is a shell of the ASAP7 port names around one of the models

`define KKP_GL_RAM_SP(NAME, WORDS, BITS) \
module NAME ( \
    input  wire                     clk, \
    input  wire                     ce_in, \
    input  wire                     we_in, \
    input  wire [$clog2(WORDS)-1:0] addr_in, \
    input  wire [         BITS-1:0] wd_in, \
    output wire [         BITS-1:0] rd_out \
); \
  kkp_gl_ram_sp #( \
      .WIDTH(BITS), \
      .DEPTH(WORDS) \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define KKP_GL_RAM_RF(NAME, WORDS, BITS) \
module NAME ( \
    input  wire                     wclk, \
    input  wire                     rclk, \
    input  wire                     wen_in, \
    input  wire [$clog2(WORDS)-1:0] waddr_in, \
    input  wire [         BITS-1:0] wdata_in, \
    input  wire [         BITS-1:0] wmask_in, \
    input  wire                     ren_in, \
    input  wire [$clog2(WORDS)-1:0] raddr_in, \
    output wire [         BITS-1:0] rdata_out \
); \
  kkp_gl_ram_rf #( \
      .WIDTH(BITS), \
      .DEPTH(WORDS) \
  ) u_model ( \
      .wclk     (wclk), \
      .rclk     (rclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out) \
  ); \
endmodule

// ----------------------------------------------------------------------------
// One-port macros
// ----------------------------------------------------------------------------
`KKP_GL_RAM_SP(fakeram7_64x21, 64, 21)
`KKP_GL_RAM_SP(fakeram7_64x25, 64, 25)
`KKP_GL_RAM_SP(fakeram7_64x28, 64, 28)
`KKP_GL_RAM_SP(fakeram7_128x64, 128, 64)
`KKP_GL_RAM_SP(fakeram7_256x32, 256, 32)
`KKP_GL_RAM_SP(fakeram7_256x34, 256, 34)
`KKP_GL_RAM_SP(fakeram7_64x256, 64, 256)
`KKP_GL_RAM_SP(fakeram7_256x256, 256, 256)
`KKP_GL_RAM_SP(fakeram7_2048x39, 2048, 39)

// ----------------------------------------------------------------------------
// Register-file macros
// ----------------------------------------------------------------------------
`KKP_GL_RAM_RF(fakeregfile_128x64, 128, 64)
`KKP_GL_RAM_RF(fakeregfile_64x64, 64, 64)
`KKP_GL_RAM_RF(fakeregfile_32x46, 32, 46)

`undef KKP_GL_RAM_SP
`undef KKP_GL_RAM_RF
