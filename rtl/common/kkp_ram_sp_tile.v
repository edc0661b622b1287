// ============================================================================
// kkp_ram_sp_tile.v : one fakeram7 macro of a RAM tiling
// ============================================================================

module kkp_ram_sp_tile #(
    /* verilator lint_off UNUSEDPARAM */  // selects the macro under synthesis only
    parameter integer MACRO = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer MW    = 21,
    parameter integer MD    = 64
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [$clog2(MD)-1:0] addr,
    input  wire [        MW-1:0] wdata,
    output wire [        MW-1:0] rdata
);

`ifdef SYNTHESIS

  // ---------------------------------------------------------------------------
  // Macro instance
  // ---------------------------------------------------------------------------
  generate
    case (MACRO)
      0: begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      1: begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      2: begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      3: begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      4: begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      5: begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      6: begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      7: begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      default:
      begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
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
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_q <= mem[addr];
      end
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
