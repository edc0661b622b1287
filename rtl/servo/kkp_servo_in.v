// ============================================================================
// kkp_servo_in.v : servo input register, DC removal and gain
// ============================================================================

module kkp_servo_in #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [LANES*8-1:0] adc_smp0,
    input wire               start,
    input wire [        7:0] gain,

    output reg [LANES*10-1:0] g_z
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XW = 8;
  localparam integer YW = 9;
  localparam integer ZW = 10;
  localparam integer SUMW = 11;
  localparam integer ACCW = 14;
  localparam integer PRODW = YW + 9;
  localparam integer CNTW = 8;
  localparam [CNTW-1:0] DC_SAMPLES = 8'd64;
  localparam [CNTW-1:0] LANE_STEP = LANES[CNTW-1:0];
  localparam signed [PRODW-1:0] ROUND = 18'sd8;
  localparam signed [PRODW-5:0] ZMAX = 14'sd511;
  localparam signed [PRODW-5:0] ZMIN = -14'sd512;

  integer lane;

  // ---------------------------------------------------------------------------
  // Stage R: port register
  // ---------------------------------------------------------------------------
  reg [LANES*XW-1:0] r_smp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_smp <= {LANES * XW{1'b0}};
    end else begin
      r_smp <= adc_smp0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: DC removal and lane sum
  // ---------------------------------------------------------------------------
  reg signed [      XW-1:0] dc_q;
  reg        [LANES*YW-1:0] d_y;
  reg signed [    SUMW-1:0] d_sum;
  reg signed [    SUMW-1:0] r_sum;

  always @(*) begin
    r_sum = {SUMW{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      r_sum = r_sum + {{(SUMW - XW) {r_smp[lane*XW+XW-1]}}, r_smp[lane*XW+:XW]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_y   <= {LANES * YW{1'b0}};
      d_sum <= {SUMW{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        d_y[lane*YW+:YW] <= {r_smp[lane*XW+XW-1], r_smp[lane*XW+:XW]} - {dc_q[XW-1], dc_q};
      end
      d_sum <= r_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // DC window
  // ---------------------------------------------------------------------------
  // The count is that of the samples already in the sum. The row of sample 0
  // reaches stage D at the start edge, so it is summed one edge later.
  reg         [CNTW-1:0] dc_cnt_q;
  reg signed  [ACCW-1:0] dc_acc_q;
  wire signed [ACCW-1:0] dc_acc_next;
  /* verilator lint_off UNUSEDSIGNAL */  // the bits below the DC LSB are rounded off
  wire signed [ACCW-1:0] dc_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dc_acc_next = ((dc_cnt_q == {CNTW{1'b0}}) ? {ACCW{1'b0}} : dc_acc_q) +
      {{(ACCW - SUMW) {d_sum[SUMW-1]}}, d_sum};
  assign dc_rounded = dc_acc_q + 14'sd32;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_cnt_q <= DC_SAMPLES + LANE_STEP;
      dc_acc_q <= {ACCW{1'b0}};
      dc_q     <= {XW{1'b0}};
    end else if (start) begin
      dc_cnt_q <= {CNTW{1'b0}};
      dc_q     <= {XW{1'b0}};
    end else if (dc_cnt_q < DC_SAMPLES) begin
      dc_cnt_q <= dc_cnt_q + LANE_STEP;
      dc_acc_q <= dc_acc_next;
    end else if (dc_cnt_q == DC_SAMPLES) begin
      dc_cnt_q <= dc_cnt_q + LANE_STEP;
      dc_q     <= dc_rounded[ACCW-1:6];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage G: gain and saturation
  // ---------------------------------------------------------------------------
  reg signed [PRODW-1:0] prod;
  /* verilator lint_off UNUSEDSIGNAL */  // its top bits only copy the sign
  reg signed [PRODW-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [PRODW-5:0] scaled;
  reg        [   ZW-1:0] z_lane  [0:LANES-1];

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      prod = $signed(d_y[lane*YW+:YW]) * $signed({1'b0, gain});
      shifted = (prod + ROUND) >>> 4;
      scaled = shifted[PRODW-5:0];
      if (scaled > ZMAX) begin
        z_lane[lane] = ZMAX[ZW-1:0];
      end else if (scaled < ZMIN) begin
        z_lane[lane] = ZMIN[ZW-1:0];
      end else begin
        z_lane[lane] = scaled[ZW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_z <= {LANES * ZW{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        g_z[lane*ZW+:ZW] <= z_lane[lane];
      end
    end
  end

endmodule
