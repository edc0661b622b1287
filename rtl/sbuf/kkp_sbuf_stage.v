// ============================================================================
// kkp_sbuf_stage.v : averaging staging region and column flags
// ============================================================================

module kkp_sbuf_stage #(
    parameter integer COLS = 96
) (
    input wire clk,
    input wire rst_n,

    // owner change
    input wire sg_clr,

    // capture column write
    input wire          sg_wr,
    input wire [   6:0] sg_wr_col,
    input wire [2303:0] sg_wr_data,

    // sweep read
    input  wire          sg_rd,
    input  wire [   6:0] sg_rd_col,
    output wire [2303:0] sg_rd_data
);

  localparam integer COL_W = 2304;
  localparam integer COL_SPAN = 128;
  localparam integer ADDR_W = $clog2(COLS);

  // ------------------------------------------------------------------------
  // Written flags
  // ------------------------------------------------------------------------
  reg     [    COLS-1:0] col_written;
  reg                    rd_written;

  // Widened with clear entries so that any column index stays in the vector
  wire    [COL_SPAN-1:0] written_span = {{(COL_SPAN - COLS) {1'b0}}, col_written};

  integer                c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_written <= {COLS{1'b0}};
      rd_written  <= 1'b0;
    end else begin
      for (c = 0; c < COLS; c = c + 1) begin
        if (sg_wr && (sg_wr_col == c[6:0])) begin
          col_written[c] <= 1'b1;
        end else if (sg_clr) begin
          col_written[c] <= 1'b0;
        end
      end
      if (sg_rd) begin
        rd_written <= written_span[sg_rd_col];
      end
    end
  end

  // ------------------------------------------------------------------------
  // Staging RAM
  // ------------------------------------------------------------------------
  wire [ADDR_W-1:0] ram_addr = sg_wr ? sg_wr_col[ADDR_W-1:0] : sg_rd_col[ADDR_W-1:0];
  wire [ COL_W-1:0] ram_rdata;

  kkp_ram_sp #(
      .WIDTH(COL_W),
      .DEPTH(COLS)
  ) u_ram (
      .clk  (clk),
      .en   (sg_wr || sg_rd),
      .we   (sg_wr),
      .addr (ram_addr),
      .wdata(sg_wr_data),
      .rdata(ram_rdata)
  );

  assign sg_rd_data = rd_written ? ram_rdata : {COL_W{1'b0}};

endmodule
