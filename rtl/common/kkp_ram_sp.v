// ============================================================================
// kkp_ram_sp.v : one-port RAM wrapper
// ============================================================================

module kkp_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);

  // ---------------------------------------------------------------------------
  // Macro choice (ASAP7 fakeram7, one port, no write mask)
  // ---------------------------------------------------------------------------
  // Index: 0 64x21, 1 64x25, 2 64x28, 3 128x64, 4 256x32, 5 256x34,
  // 6 64x256, 7 256x256, 8 2048x39 (words x bits).
  localparam integer MACROS = 9;

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0:       macro_width = 21;
        1:       macro_width = 25;
        2:       macro_width = 28;
        3:       macro_width = 64;
        4:       macro_width = 32;
        5:       macro_width = 34;
        6:       macro_width = 256;
        7:       macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0, 1, 2, 6: macro_depth = 64;
        3:          macro_depth = 128;
        4, 5, 7:    macro_depth = 256;
        default:    macro_depth = 2048;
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
      wire [COLS*MW-1:0] row_rdata [0:(1<<ROW_W)-1];
      wire [     MA-1:0] tile_addr;
      wire [  ROW_W-1:0] row;
      reg  [  ROW_W-1:0] row_q;

      assign wdata_pad = {{(COLS * MW - WIDTH) {1'b0}}, wdata};

      if (ADDR_W > MA) begin : g_rows
        assign tile_addr = addr[MA-1:0];
        assign row       = addr[ADDR_W-1:MA];
      end else begin : g_one_row
        assign tile_addr = {{(MA - ADDR_W) {1'b0}}, addr};
        assign row       = {ROW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (en && !we) begin
          row_q <= row;
        end
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          kkp_ram_sp_tile #(
              .MACRO(MACRO),
              .MW   (MW),
              .MD   (MD)
          ) u_tile (
              .clk  (clk),
              .en   (en && (row == r)),
              .we   (we),
              .addr (tile_addr),
              .wdata(wdata_pad[c*MW+:MW]),
              .rdata(row_rdata[r][c*MW+:MW])
          );
        end
      end

      // Rows past the last one read as zero, so the select never leaves the array
      for (r = ROWS; r < (1 << ROW_W); r = r + 1) begin : g_pad
        assign row_rdata[r] = {(COLS * MW) {1'b0}};
      end

      assign rdata = row_rdata[row_q][WIDTH-1:0];

    end else begin : g_array

      // -----------------------------------------------------------------------
      // Register array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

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

    end
  endgenerate

endmodule
