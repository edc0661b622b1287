// ============================================================================
// kkp_ram_rf_tile.v : one fakeregfile macro of a RAM tiling
// ============================================================================

module kkp_ram_rf_tile #(
    /* verilator lint_off UNUSEDPARAM */  // selects the macro under synthesis only
    parameter integer MACRO = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer MW    = 46,
    parameter integer MD    = 32
) (
    input  wire                  clk,
    input  wire                  wen,
    input  wire [$clog2(MD)-1:0] waddr,
    input  wire [        MW-1:0] wdata,
    input  wire                  ren,
    input  wire [$clog2(MD)-1:0] raddr,
    output wire [        MW-1:0] rdata
);

`ifdef SYNTHESIS

  // ---------------------------------------------------------------------------
  // Macro instance
  // ---------------------------------------------------------------------------
  generate
    case (MACRO)
      0: begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({MW{1'b1}}),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
      1: begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({MW{1'b1}}),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
      default:
      begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({MW{1'b1}}),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
    endcase
  endgenerate

`else

  // ---------------------------------------------------------------------------
  // Macro model
  // ---------------------------------------------------------------------------
  reg [MW-1:0] mem[0:MD-1];
  reg [MW-1:0] rdata_q;

  always @(posedge clk) begin
    if (wen) begin
      mem[waddr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (ren) begin
      rdata_q <= mem[raddr];
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
