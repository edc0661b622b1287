// ============================================================================
// kkp_sbuf_comb.v : store and slot LLR combination on the load path
// ============================================================================

module kkp_sbuf_comb (
    input wire clk,
    input wire rst_n,

    // granted load, one cycle after the grant
    input wire          cb_vld,
    input wire [   2:0] cb_shift,
    input wire          cb_use,
    input wire [2303:0] cb_slot,
    input wire [3455:0] cb_store,

    // decoder load data
    output reg          dl_vld,
    output reg [2303:0] dl_data
);

  localparam integer ROWS = 384;
  localparam integer LLR_W = 6;
  localparam integer SUM_W = 9;
  localparam integer WIDE_W = 10;
  localparam integer COL_W = ROWS * LLR_W;
  localparam integer STORE_W = ROWS * SUM_W;
  localparam signed [WIDE_W-1:0] LLR_MAX = 10'sd31;
  localparam signed [WIDE_W-1:0] LLR_MIN = -10'sd31;

  // ------------------------------------------------------------------------
  // Input registers
  // ------------------------------------------------------------------------
  reg               in_vld;
  reg [        2:0] in_shift;
  reg               in_use;
  reg [  COL_W-1:0] in_slot;
  reg [STORE_W-1:0] in_store;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_vld   <= 1'b0;
      in_shift <= 3'd0;
      in_use   <= 1'b0;
    end else begin
      in_vld <= cb_vld;
      if (cb_vld) begin
        in_shift <= cb_shift;
        in_use   <= cb_use;
      end
    end
  end

  always @(posedge clk) begin
    if (cb_vld) begin
      in_slot  <= cb_slot;
      in_store <= cb_store;
    end
  end

  // ------------------------------------------------------------------------
  // Sum, rounding, shift and clamp
  // ------------------------------------------------------------------------
  // The rounding half is 2^(s-1), none for s = 0
  reg signed [WIDE_W-1:0] half;

  always @(*) begin
    case (in_shift)
      3'd1:    half = 10'sd1;
      3'd2:    half = 10'sd2;
      3'd3:    half = 10'sd4;
      3'd4:    half = 10'sd8;
      default: half = 10'sd0;
    endcase
  end

  reg        [ COL_W-1:0] comb_data;
  reg signed [WIDE_W-1:0] total;
  reg signed [WIDE_W-1:0] scaled;
  integer                 r;

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      total = $signed({in_store[r*SUM_W+SUM_W-1], in_store[r*SUM_W+:SUM_W]}) +
          $signed({{(WIDE_W - LLR_W) {in_slot[r*LLR_W+LLR_W-1]}}, in_slot[r*LLR_W+:LLR_W]}) + half;
      scaled = total >>> in_shift;
      if (scaled > LLR_MAX) begin
        comb_data[r*LLR_W+:LLR_W] = LLR_MAX[LLR_W-1:0];
      end else if (scaled < LLR_MIN) begin
        comb_data[r*LLR_W+:LLR_W] = LLR_MIN[LLR_W-1:0];
      end else begin
        comb_data[r*LLR_W+:LLR_W] = scaled[LLR_W-1:0];
      end
    end
  end

  // ------------------------------------------------------------------------
  // Output registers
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_vld <= 1'b0;
    end else begin
      dl_vld <= in_vld;
    end
  end

  always @(posedge clk) begin
    if (in_vld) begin
      dl_data <= in_use ? comb_data : in_slot;
    end
  end

endmodule
