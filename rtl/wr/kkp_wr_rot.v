// ============================================================================
// kkp_wr_rot.v : two-stage column rotator for the encoder
// ============================================================================

module kkp_wr_rot #(
    parameter integer Z     = 384,
    parameter integer SW    = 9,
    parameter integer TAG_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_rot_vld,
    input  wire [    Z-1:0] wr_rot_col,
    input  wire [   SW-1:0] wr_rot_shift,
    input  wire [TAG_W-1:0] wr_rot_tag,
    output reg              wr_rot_vld_s2,
    output reg  [    Z-1:0] wr_rot_col_s2,
    output reg  [TAG_W-1:0] wr_rot_tag_s2,
    output wire             wr_rot_busy
);

  localparam integer HIGH_BITS = 5;
  localparam integer LOW_BITS = SW - HIGH_BITS;

  // Element m of the result is element (m + amount) mod Z of the input
  function [Z-1:0] rotate_by;
    input [Z-1:0] column;
    input integer amount;
    integer m;
    integer source;
    begin
      rotate_by = column;
      for (m = 0; m < Z; m = m + 1) begin
        source = m + amount;
        if (source >= Z) source = source - Z;
        rotate_by[m] = column[source];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: rotations by 256 to 16
  // ---------------------------------------------------------------------------
  reg     [       Z-1:0] level_hi      [0:HIGH_BITS];
  reg                    wr_rot_vld_s1;
  reg     [       Z-1:0] wr_rot_col_s1;
  reg     [LOW_BITS-1:0] wr_rot_low_s1;
  reg     [   TAG_W-1:0] wr_rot_tag_s1;
  integer                h;

  always @(*) begin
    level_hi[0] = wr_rot_col;
    for (h = 0; h < HIGH_BITS; h = h + 1) begin
      level_hi[h+1] = wr_rot_shift[SW-1-h] ? rotate_by(level_hi[h], 1 << (SW - 1 - h)) :
          level_hi[h];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rot_vld_s1 <= 1'b0;
      wr_rot_tag_s1 <= {TAG_W{1'b0}};
      wr_rot_low_s1 <= {LOW_BITS{1'b0}};
    end else begin
      wr_rot_vld_s1 <= wr_rot_vld;
      wr_rot_tag_s1 <= wr_rot_tag;
      wr_rot_low_s1 <= wr_rot_shift[LOW_BITS-1:0];
    end
  end

  always @(posedge clk) begin
    wr_rot_col_s1 <= level_hi[HIGH_BITS];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: rotations by 8 to 1
  // ---------------------------------------------------------------------------
  reg     [Z-1:0] level_lo[0:LOW_BITS];
  integer         l;

  always @(*) begin
    level_lo[0] = wr_rot_col_s1;
    for (l = 0; l < LOW_BITS; l = l + 1) begin
      level_lo[l+1] = wr_rot_low_s1[LOW_BITS-1-l] ?
          rotate_by(level_lo[l], 1 << (LOW_BITS - 1 - l)) : level_lo[l];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rot_vld_s2 <= 1'b0;
      wr_rot_tag_s2 <= {TAG_W{1'b0}};
    end else begin
      wr_rot_vld_s2 <= wr_rot_vld_s1;
      wr_rot_tag_s2 <= wr_rot_tag_s1;
    end
  end

  always @(posedge clk) begin
    wr_rot_col_s2 <= level_lo[LOW_BITS];
  end

  assign wr_rot_busy = wr_rot_vld_s1 || wr_rot_vld_s2;

endmodule
