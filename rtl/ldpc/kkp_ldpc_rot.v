// ============================================================================
// kkp_ldpc_rot.v : two-stage 384-element circulant rotator
// ============================================================================

module kkp_ldpc_rot #(
    parameter integer Z  = 384,
    parameter integer W  = 8,
    parameter integer SW = 9
) (
    input  wire           clk,
    input  wire [ SW-1:0] dc_delta_s1,
    input  wire [Z*W-1:0] dc_data_s1,
    output reg  [Z*W-1:0] dc_data_s3
);

  localparam integer LOW_BITS = 5;

  // Element k of the result is element (k + delta) mod Z of the input
  function [Z*W-1:0] rotate_by;
    input [Z*W-1:0] data;
    input integer amount;
    integer k;
    begin
      rotate_by = data;
      for (k = 0; k < Z; k = k + 1) begin
        rotate_by[k*W+:W] = data[((k+amount)%Z)*W+:W];
      end
    end
  endfunction

  // ===========================================================================
  // Stage 1: rotations by 1 to 16
  // ===========================================================================
  reg     [Z*W-1:0] level_lo    [0:LOW_BITS];
  reg     [Z*W-1:0] dc_data_s2;
  reg     [ SW-1:0] dc_delta_s2;
  integer           b;

  always @(*) begin
    level_lo[0] = dc_data_s1;
    for (b = 0; b < LOW_BITS; b = b + 1) begin
      level_lo[b+1] = dc_delta_s1[b] ? rotate_by(level_lo[b], 1 << b) : level_lo[b];
    end
  end

  always @(posedge clk) begin
    dc_data_s2  <= level_lo[LOW_BITS];
    dc_delta_s2 <= dc_delta_s1;
  end

  // ===========================================================================
  // Stage 2: rotations by 32 to 256
  // ===========================================================================
  reg     [Z*W-1:0] level_hi[0:SW-LOW_BITS];
  integer           h;

  always @(*) begin
    level_hi[0] = dc_data_s2;
    for (h = 0; h < SW - LOW_BITS; h = h + 1) begin
      level_hi[h+1] = dc_delta_s2[LOW_BITS+h] ? rotate_by(level_hi[h], 1 << (LOW_BITS + h)) :
          level_hi[h];
    end
  end

  always @(posedge clk) begin
    dc_data_s3 <= level_hi[SW-LOW_BITS];
  end

endmodule
