// ============================================================================
// kkp_sdet_llr.v : extrinsic LLR from forward candidates and stored beta
// ============================================================================

module kkp_sdet_llr #(
    parameter integer MW = 17,
    parameter integer AW = 7
) (
    input wire clk,
    input wire rst_n,

    // forward step
    input wire             in_vld,
    input wire [32*MW-1:0] in_cand,
    input wire [   MW-1:0] in_ref,
    input wire [      5:0] in_prior,
    input wire [      2:0] in_shift,
    input wire             in_era,
    input wire [   AW-1:0] in_addr,

    // stored backward metrics, one cycle after the step
    input wire [16*MW-1:0] beta,

    // LLR to the output buffer
    output wire          out_we,
    output wire [AW-1:0] out_addr,
    output wire [   5:0] out_llr
);

  localparam integer TW = MW + 1;

  // ---------------------------------------------------------------------------
  // Stage 1: candidates
  // ---------------------------------------------------------------------------
  reg             vld_s1;
  reg [32*MW-1:0] cand_s1;
  reg [   MW-1:0] ref_s1;
  reg [      5:0] prior_s1;
  reg [      2:0] shift_s1;
  reg             era_s1;
  reg [   AW-1:0] addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= in_vld;
    end
  end

  always @(posedge clk) begin
    cand_s1  <= in_cand;
    ref_s1   <= in_ref;
    prior_s1 <= in_prior;
    shift_s1 <= in_shift;
    era_s1   <= in_era;
    addr_s1  <= in_addr;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: path totals, both metrics taken relative to state 0
  // ---------------------------------------------------------------------------
  reg              vld_s2;
  reg  [32*TW-1:0] total_s2;
  reg  [      5:0] prior_s2;
  reg  [      2:0] shift_s2;
  reg              era_s2;
  reg  [   AW-1:0] addr_s2;

  wire [32*TW-1:0] total_next;

  genvar j;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_total
      wire [MW-1:0] fwd = cand_s1[j*MW+:MW] - ref_s1;
      wire [MW-1:0] bwd = beta[(j%16)*MW+:MW] - beta[0+:MW];
      assign total_next[j*TW+:TW] = {fwd[MW-1], fwd} + {bwd[MW-1], bwd};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2 <= 1'b0;
    end else begin
      vld_s2 <= vld_s1;
    end
  end

  always @(posedge clk) begin
    total_s2 <= total_next;
    prior_s2 <= prior_s1;
    shift_s2 <= shift_s1;
    era_s2   <= era_s1;
    addr_s2  <= addr_s1;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: minimum of each group of four, per bit value
  // ---------------------------------------------------------------------------
  // Group g of bit value v holds branches 8g+v, 8g+v+2, 8g+v+4 and 8g+v+6.
  reg             vld_s3;
  reg  [8*TW-1:0] part_s3;
  reg  [     5:0] prior_s3;
  reg  [     2:0] shift_s3;
  reg             era_s3;
  reg  [  AW-1:0] addr_s3;

  wire [8*TW-1:0] part_next;

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_part
      localparam integer BASE = 8 * (g / 2) + (g % 2);
      wire signed [TW-1:0] t0 = total_s2[(BASE+0)*TW+:TW];
      wire signed [TW-1:0] t1 = total_s2[(BASE+2)*TW+:TW];
      wire signed [TW-1:0] t2 = total_s2[(BASE+4)*TW+:TW];
      wire signed [TW-1:0] t3 = total_s2[(BASE+6)*TW+:TW];
      wire signed [TW-1:0] m01 = (t1 < t0) ? t1 : t0;
      wire signed [TW-1:0] m23 = (t3 < t2) ? t3 : t2;
      assign part_next[g*TW+:TW] = (m23 < m01) ? m23 : m01;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s3 <= 1'b0;
    end else begin
      vld_s3 <= vld_s2;
    end
  end

  always @(posedge clk) begin
    part_s3  <= part_next;
    prior_s3 <= prior_s2;
    shift_s3 <= shift_s2;
    era_s3   <= era_s2;
    addr_s3  <= addr_s2;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: difference of the bit-value minima
  // ---------------------------------------------------------------------------
  reg                  vld_s4;
  reg         [  TW:0] diff_s4;
  reg         [   5:0] prior_s4;
  reg         [   2:0] shift_s4;
  reg                  era_s4;
  reg         [AW-1:0] addr_s4;

  // Parts 0, 2, 4, 6 hold bit value 0 and parts 1, 3, 5, 7 bit value 1.
  wire signed [TW-1:0] p0 = part_s3[0*TW+:TW];
  wire signed [TW-1:0] p1 = part_s3[1*TW+:TW];
  wire signed [TW-1:0] p2 = part_s3[2*TW+:TW];
  wire signed [TW-1:0] p3 = part_s3[3*TW+:TW];
  wire signed [TW-1:0] p4 = part_s3[4*TW+:TW];
  wire signed [TW-1:0] p5 = part_s3[5*TW+:TW];
  wire signed [TW-1:0] p6 = part_s3[6*TW+:TW];
  wire signed [TW-1:0] p7 = part_s3[7*TW+:TW];
  wire signed [TW-1:0] z02 = (p2 < p0) ? p2 : p0;
  wire signed [TW-1:0] z46 = (p6 < p4) ? p6 : p4;
  wire signed [TW-1:0] o13 = (p3 < p1) ? p3 : p1;
  wire signed [TW-1:0] o57 = (p7 < p5) ? p7 : p5;
  wire signed [TW-1:0] min0 = (z46 < z02) ? z46 : z02;
  wire signed [TW-1:0] min1 = (o57 < o13) ? o57 : o13;
  wire signed [  TW:0] diff_next = {min0[TW-1], min0} - {min1[TW-1], min1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s4 <= 1'b0;
    end else begin
      vld_s4 <= vld_s3;
    end
  end

  always @(posedge clk) begin
    diff_s4  <= diff_next;
    prior_s4 <= prior_s3;
    shift_s4 <= shift_s3;
    era_s4   <= era_s3;
    addr_s4  <= addr_s3;
  end

  // ---------------------------------------------------------------------------
  // Extrinsic part, rounding and clamp
  // ---------------------------------------------------------------------------
  wire signed [19:0] prior_cost = $signed({{14{prior_s4[5]}}, prior_s4}) <<< shift_s4;
  wire signed [19:0] extr = $signed({diff_s4[TW], diff_s4}) - prior_cost;
  wire signed [19:0] half = (shift_s4 == 3'd0) ? 20'sd0 : (20'sd1 <<< (shift_s4 - 3'd1));
  wire signed [19:0] scaled = (extr + half) >>> shift_s4;
  wire               over = (scaled > 20'sd31);
  wire               under = (scaled < -20'sd31);
  wire        [ 5:0] clamped = over ? 6'd31 : (under ? 6'b100001 : scaled[5:0]);

  assign out_we   = vld_s4;
  assign out_addr = addr_s4;
  assign out_llr  = era_s4 ? 6'd0 : clamped;

endmodule
