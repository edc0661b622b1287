// ============================================================================
// kkp_sdet_bm.v : noise-predictive branch metrics of one step
// ============================================================================

module kkp_sdet_bm #(
    parameter integer GW    = 14,
    parameter integer CW    = 19,
    parameter integer TAG_W = 8,
    parameter integer FIRST = 0
) (
    input wire clk,
    input wire rst_n,

    // step data, as read
    input wire             in_vld,
    input wire             in_void,
    input wire             in_clean,
    input wire [      7:0] in_y0,
    input wire [      7:0] in_y1,
    input wire [      7:0] in_y2,
    input wire [      5:0] in_prior,
    input wire [TAG_W-1:0] in_tag,

    // window set, each field read by its own stage
    input wire [     63:0] set_p1,
    input wire [     63:0] set_p2,
    input wire [      2:0] set_k,
    input wire [32*CW-1:0] set_c,
    input wire [      2:0] set_r,
    input wire [     63:0] set_bias,

    // branch metrics, four cycles after the read
    output wire             nxt_first,
    output reg              out_vld,
    output reg  [TAG_W-1:0] out_tag,
    output reg  [32*GW-1:0] out_gamma,
    output reg  [      2:0] out_shift
);

  // ---------------------------------------------------------------------------
  // Stage 1: read data
  // ---------------------------------------------------------------------------
  reg             vld_s1;
  reg             void_s1;
  reg             clean_s1;
  reg [      7:0] y0_s1;
  reg [      7:0] y1_s1;
  reg [      7:0] y2_s1;
  reg [      5:0] prior_s1;
  reg [TAG_W-1:0] tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= in_vld;
    end
  end

  always @(posedge clk) begin
    void_s1  <= in_void;
    clean_s1 <= in_clean;
    y0_s1    <= in_y0;
    y1_s1    <= in_y1;
    y2_s1    <= in_y2;
    prior_s1 <= in_prior;
    tag_s1   <= in_tag;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: predictor-filtered sample per pattern
  // ---------------------------------------------------------------------------
  // z[p] = 64*y0 - P1[p]*y1 - P2[p]*y2, so that stage 3 only subtracts the
  // ideal-sample constant of each branch.
  reg              vld_s2;
  reg              void_s2;
  reg              clean_s2;
  reg  [      5:0] prior_s2;
  reg  [      2:0] shift_k_s2;
  reg  [TAG_W-1:0] tag_s2;
  reg  [ 8*18-1:0] filt_s2;

  wire [ 8*18-1:0] filt_next;

  genvar p;
  generate
    for (p = 0; p < 8; p = p + 1) begin : g_filt
      wire signed [ 7:0] p1 = set_p1[p*8+:8];
      wire signed [ 7:0] p2 = set_p2[p*8+:8];
      wire signed [15:0] m1 = p1 * $signed(y1_s1);
      wire signed [15:0] m2 = p2 * $signed(y2_s1);
      assign filt_next[p*18+:18] = $signed(
          {{4{y0_s1[7]}}, y0_s1, 6'd0}
      ) - $signed(
          {{2{m1[15]}}, m1}
      ) - $signed(
          {{2{m2[15]}}, m2}
      );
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
    void_s2    <= void_s1;
    clean_s2   <= clean_s1;
    prior_s2   <= prior_s1;
    shift_k_s2 <= set_k;
    tag_s2     <= tag_s1;
    filt_s2    <= filt_next;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: whitened error, rounded and clamped
  // ---------------------------------------------------------------------------
  reg              vld_s3;
  reg              void_s3;
  reg              clean_s3;
  reg  [      5:0] prior_s3;
  reg  [      2:0] shift_r_s3;
  reg  [TAG_W-1:0] tag_s3;
  reg  [ 32*7-1:0] err_s3;

  wire [ 32*7-1:0] err_next;
  wire [     19:0] half_k = 20'd32 << shift_k_s2;
  wire [      3:0] shift_e = {1'b0, shift_k_s2} + 4'd6;

  genvar j;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_err
      wire        [CW-1:0] cst = set_c[j*CW+:CW];
      wire        [  17:0] filt = filt_s2[(j%8)*18+:18];
      wire signed [  19:0] full = $signed({{2{filt[17]}}, filt}) - $signed({cst[CW-1], cst});
      wire signed [  19:0] sum = full + $signed(half_k);
      wire signed [  19:0] quot = sum >>> shift_e;
      wire                 hi = (quot > 20'sd63);
      wire                 lo = (quot < -20'sd63);
      assign err_next[j*7+:7] = hi ? 7'sd63 : (lo ? -7'sd63 : quot[6:0]);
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
    void_s3    <= void_s2;
    clean_s3   <= clean_s2;
    prior_s3   <= prior_s2;
    shift_r_s3 <= set_r;
    tag_s3     <= tag_s2;
    err_s3     <= err_next;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: square, bias and prior cost
  // ---------------------------------------------------------------------------
  wire             prior_neg = prior_s3[5];
  wire [      5:0] prior_mag = prior_neg ? (6'd0 - prior_s3) : prior_s3;
  wire [     12:0] cost = {7'd0, prior_mag} << shift_r_s3;
  wire [32*GW-1:0] gamma_next;

  // first flag of the tag, one cycle ahead of out_tag
  assign nxt_first = tag_s3[FIRST];

  generate
    for (j = 0; j < 32; j = j + 1) begin : g_gamma
      wire signed [ 6:0] err = err_s3[j*7+:7];
      wire        [ 5:0] mag = err[6] ? (6'd0 - err[5:0]) : err[5:0];
      wire        [11:0] sq = mag * mag;
      wire        [ 7:0] bias = set_bias[(j%8)*8+:8];
      wire        [12:0] chan = clean_s3 ? ({1'b0, sq} + {5'd0, bias}) : 13'd0;
      wire               pays = ((j % 2) == 1) ? prior_neg : !prior_neg;
      wire        [12:0] bit_cost = pays ? cost : 13'd0;
      assign gamma_next[j*GW+:GW] = void_s3 ? {GW{1'b0}}
                                            : ({{(GW - 13) {1'b0}}, chan} + {{(GW - 13) {1'b0}}, bit_cost});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vld <= 1'b0;
    end else begin
      out_vld <= vld_s3;
    end
  end

  always @(posedge clk) begin
    out_tag   <= tag_s3;
    out_gamma <= gamma_next;
    out_shift <= shift_r_s3;
  end

endmodule
