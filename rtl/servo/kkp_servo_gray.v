// ============================================================================
// kkp_servo_gray.v : servo Gray dibit decisions and confidence
// ============================================================================

module kkp_servo_gray #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [LANES*14-1:0] gd_dibit,
    input wire [        15:0] gd_base,
    input wire                start,
    input wire                enable,
    input wire [        15:0] position,
    input wire [         4:0] gray_bits,
    input wire [         7:0] conf_thr,

    output reg  [15:0] track,
    output reg  [ 7:0] confidence,
    output wire        low_conf
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer DW = 14;
  localparam integer MW = 13;
  localparam integer IW = 16;
  localparam integer GW = 16;
  localparam [4:0] GRAY_MAX = 5'd16;

  integer lane;
  integer bit_index;

  wire [4:0] bits_used;

  assign bits_used = (gray_bits > GRAY_MAX) ? GRAY_MAX : gray_bits;

  // ---------------------------------------------------------------------------
  // Stage GS1: dibit select
  // ---------------------------------------------------------------------------
  // A dibit ends every 16 samples after the mark, so at most one lane of a row
  // holds one.
  reg [IW-1:0] offset;
  reg          hit;
  reg [DW-1:0] hit_value;
  reg          gs1_vld;
  reg [DW-1:0] gs1_dibit;

  always @(*) begin
    hit       = 1'b0;
    hit_value = {DW{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      offset = gd_base + lane[IW-1:0] - position;
      if (enable && !offset[IW-1] && (offset[3:0] == 4'd0) && (offset[IW-1:4] != 12'd0) &&
          (offset[IW-1:4] <= {7'd0, bits_used})) begin
        hit       = 1'b1;
        hit_value = gd_dibit[lane*DW+:DW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs1_vld   <= 1'b0;
      gs1_dibit <= {DW{1'b0}};
    end else begin
      gs1_vld   <= hit;
      gs1_dibit <= hit_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage GS2: Gray word and weakest dibit
  // ---------------------------------------------------------------------------
  reg  [GW-1:0] gray_q;
  reg  [MW-1:0] weakest_q;
  wire [MW-1:0] magnitude;

  assign magnitude = gs1_dibit[DW-1] ? (~gs1_dibit[MW-1:0] + 1'b1) : gs1_dibit[MW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gray_q    <= {GW{1'b0}};
      weakest_q <= {MW{1'b1}};
    end else if (start) begin
      gray_q    <= {GW{1'b0}};
      weakest_q <= {MW{1'b1}};
    end else if (gs1_vld) begin
      gray_q <= {gray_q[GW-2:0], !gs1_dibit[DW-1] && (gs1_dibit != {DW{1'b0}})};
      if (magnitude < weakest_q) begin
        weakest_q <= magnitude;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Track ID and confidence
  // ---------------------------------------------------------------------------
  always @(*) begin
    for (bit_index = 0; bit_index < GW; bit_index = bit_index + 1) begin
      track[bit_index] = ^(gray_q >> bit_index);
    end
    if (weakest_q[MW-1:4] > 9'd255) begin
      confidence = 8'd255;
    end else begin
      confidence = weakest_q[11:4];
    end
  end

  assign low_conf = (confidence < conf_thr);

endmodule
