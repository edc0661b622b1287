// ============================================================================
// kkp_itr_fit.v : least-squares phase slope over the readers
// ============================================================================

module kkp_itr_fit #(
    parameter integer READERS = 2
) (
    input  wire                   clk,
    input  wire [ READERS*12-1:0] s0,
    input  wire [ READERS*21-1:0] s1,
    input  wire [ READERS*29-1:0] s2,
    input  wire [ READERS*28-1:0] t0,
    input  wire [ READERS*36-1:0] t1,
    input  wire [    READERS-1:0] used,
    output reg  [           31:0] slope,
    output reg                    slope_ok
);

  localparam signed [66:0] SLOPE_MAX = 67'sd2147483647;
  localparam signed [66:0] SLOPE_MIN = -67'sd2147483648;

  integer r;

  // --------------------------------------------------------------------------
  // F1: cross products per reader
  // --------------------------------------------------------------------------
  reg signed [47:0] pa_f1[0:READERS-1];
  reg signed [48:0] pb_f1[0:READERS-1];
  reg signed [41:0] pc_f1[0:READERS-1];
  reg signed [41:0] pd_f1[0:READERS-1];
  reg        [READERS-1:0] used_f1;

  reg signed [47:0] pa[0:READERS-1];
  reg signed [48:0] pb[0:READERS-1];
  reg signed [41:0] pc[0:READERS-1];
  reg signed [41:0] pd[0:READERS-1];
  reg signed [12:0] s0_r;
  reg signed [20:0] s1_r;
  reg signed [29:0] s2_r;
  reg signed [27:0] t0_r;
  reg signed [35:0] t1_r;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      s0_r  = $signed({1'b0, s0[r*12+:12]});
      s1_r  = $signed(s1[r*21+:21]);
      s2_r  = $signed({1'b0, s2[r*29+:29]});
      t0_r  = $signed(t0[r*28+:28]);
      t1_r  = $signed(t1[r*36+:36]);
      pa[r] = s0_r * t1_r;
      pb[r] = s1_r * t0_r;
      pc[r] = s0_r * s2_r;
      pd[r] = s1_r * s1_r;
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      pa_f1[r] <= pa[r];
      pb_f1[r] <= pb[r];
      pc_f1[r] <= pc[r];
      pd_f1[r] <= pd[r];
    end
    used_f1 <= used;
  end

  // --------------------------------------------------------------------------
  // F2: numerator and denominator
  // --------------------------------------------------------------------------
  reg signed [50:0] num_n;
  reg signed [43:0] den_n;
  reg signed [50:0] num_f2;
  reg signed [43:0] den_f2;

  always @(*) begin
    num_n = 51'sd0;
    den_n = 44'sd0;
    for (r = 0; r < READERS; r = r + 1) begin
      if (used_f1[r]) begin
        num_n = num_n + $signed({{3{pa_f1[r][47]}}, pa_f1[r]}) -
            $signed({{2{pb_f1[r][48]}}, pb_f1[r]});
        den_n = den_n + $signed({{2{pc_f1[r][41]}}, pc_f1[r]}) -
            $signed({{2{pd_f1[r][41]}}, pd_f1[r]});
      end
    end
  end

  always @(posedge clk) begin
    num_f2 <= num_n;
    den_f2 <= den_n;
  end

  // --------------------------------------------------------------------------
  // F3: reciprocal of the denominator from its leading one
  // --------------------------------------------------------------------------
  wire [ 5:0] lead;
  wire [15:0] recip;

  kkp_itr_lead_recip #(
      .WIDTH (43),
      .LEAD_W(6)
  ) u_recip (
      .value(den_f2[42:0]),
      .lead (lead),
      .recip(recip)
  );

  reg signed [50:0] num_f3;
  reg        [15:0] recip_f3;
  reg        [ 5:0] lead_f3;
  reg               ok_f3;

  always @(posedge clk) begin
    num_f3   <= num_f2;
    recip_f3 <= recip;
    lead_f3  <= lead;
    ok_f3    <= (den_f2 > 44'sd0);
  end

  // --------------------------------------------------------------------------
  // F4: numerator over the denominator; F5: scale and saturate
  // --------------------------------------------------------------------------
  reg signed [66:0] prod_f4;
  reg        [ 5:0] lead_f4;
  reg               ok_f4;
  reg signed [66:0] scaled;

  always @(posedge clk) begin
    prod_f4 <= num_f3 * $signed({1'b0, recip_f3});
    lead_f4 <= lead_f3;
    ok_f4   <= ok_f3;
  end

  always @(*) begin
    scaled = prod_f4 >>> lead_f4;
  end

  always @(posedge clk) begin
    if (!ok_f4) slope <= 32'd0;
    else if (scaled > SLOPE_MAX) slope <= 32'h7FFF_FFFF;
    else if (scaled < SLOPE_MIN) slope <= 32'h8000_0000;
    else slope <= $unsigned(scaled[31:0]);
    slope_ok <= ok_f4;
  end

endmodule
