// ============================================================================
// kkp_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module kkp_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     wen,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);

  // ---------------------------------------------------------------------------
  // Macro choice (ASAP7 fakeregfile, one read and one write port)
  // ---------------------------------------------------------------------------
  // Index: 0 32x46, 1 64x64, 2 128x64 (words x bits).
  localparam integer MACROS = 3;

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0:       macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0:       macro_depth = 32;
        1:       macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  // Fewest macro bits, then fewest tiles
  function integer pick_macro;
    input integer width;
    input integer depth;
    integer index;
    integer tiles;
    integer bits;
    integer best_bits;
    integer best_tiles;
    begin
      pick_macro = 0;
      best_bits  = 0;
      best_tiles = 0;
      for (index = 0; index < MACROS; index = index + 1) begin
        tiles = ((width + macro_width(index) - 1) / macro_width(index)) *
            ((depth + macro_depth(index) - 1) / macro_depth(index));
        bits = tiles * macro_width(index) * macro_depth(index);
        if (index == 0 || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
          pick_macro = index;
          best_bits  = bits;
          best_tiles = tiles;
        end
      end
    end
  endfunction

`ifdef SYNTHESIS
  localparam integer USE_TILES = (WIDTH * DEPTH > 4096) ? 1 : 0;
`elsif KKP_RAM_TILE_MODEL
  localparam integer USE_TILES = (WIDTH * DEPTH > 4096) ? 1 : 0;
`else
  localparam integer USE_TILES = 0;
`endif

  generate
    if (USE_TILES != 0) begin : g_tiles

      // -----------------------------------------------------------------------
      // Tiled macros
      // -----------------------------------------------------------------------
      localparam integer MACRO = pick_macro(WIDTH, DEPTH);
      localparam integer MW = macro_width(MACRO);
      localparam integer MD = macro_depth(MACRO);
      localparam integer MA = $clog2(MD);
      localparam integer COLS = (WIDTH + MW - 1) / MW;
      localparam integer ROWS = (DEPTH + MD - 1) / MD;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [COLS*MW-1:0] wdata_pad;
      wire [COLS*MW-1:0] row_rdata  [0:(1<<ROW_W)-1];
      wire [     MA-1:0] tile_waddr;
      wire [     MA-1:0] tile_raddr;
      wire [  ROW_W-1:0] wrow;
      wire [  ROW_W-1:0] rrow;
      reg  [  ROW_W-1:0] rrow_q;

      assign wdata_pad = {{(COLS * MW - WIDTH) {1'b0}}, wdata};

      if (ADDR_W > MA) begin : g_rows
        assign tile_waddr = waddr[MA-1:0];
        assign tile_raddr = raddr[MA-1:0];
        assign wrow       = waddr[ADDR_W-1:MA];
        assign rrow       = raddr[ADDR_W-1:MA];
      end else begin : g_one_row
        assign tile_waddr = {{(MA - ADDR_W) {1'b0}}, waddr};
        assign tile_raddr = {{(MA - ADDR_W) {1'b0}}, raddr};
        assign wrow       = {ROW_W{1'b0}};
        assign rrow       = {ROW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (ren) begin
          rrow_q <= rrow;
        end
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          kkp_ram_rf_tile #(
              .MACRO(MACRO),
              .MW   (MW),
              .MD   (MD)
          ) u_tile (
              .clk  (clk),
              .wen  (wen && (wrow == r)),
              .waddr(tile_waddr),
              .wdata(wdata_pad[c*MW+:MW]),
              .ren  (ren && (rrow == r)),
              .raddr(tile_raddr),
              .rdata(row_rdata[r][c*MW+:MW])
          );
        end
      end

      // Rows past the last one read as zero, so the select never leaves the array
      for (r = ROWS; r < (1 << ROW_W); r = r + 1) begin : g_pad
        assign row_rdata[r] = {(COLS * MW) {1'b0}};
      end

      assign rdata = row_rdata[rrow_q][WIDTH-1:0];

    end else begin : g_array

      // -----------------------------------------------------------------------
      // Register array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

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

    end
  endgenerate

endmodule
