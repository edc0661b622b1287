// ============================================================================
// kkp_itr_interp.v : 64-phase polyphase interpolator of one reader
// ============================================================================

module kkp_itr_interp #(
    parameter integer LANES = 8
) (
    input  wire                clk,
    input  wire [LANES*10-1:0] fe_smp,
    input  wire [   LANES-1:0] fe_era,
    input  wire [LANES*27-1:0] pos_n,
    input  wire [        26:0] off_n,
    input  wire [   LANES-1:0] lane_on,
    output reg  [LANES*10-1:0] bd_smp,
    output reg  [   LANES-1:0] bd_era
);

  localparam integer HIST = 16;
  localparam integer WIN = HIST + LANES;
  localparam integer TAPS = 6;
  // Every 5-bit tap index stays inside the window
  localparam integer SPAN = 32;

  integer               l;
  integer               t;

  // --------------------------------------------------------------------------
  // Sample window: sixteen older samples and this block, zeros above
  // --------------------------------------------------------------------------
  reg     [HIST*10-1:0] hist;
  reg     [   HIST-1:0] hist_era;
  wire    [SPAN*10-1:0] win = {{(SPAN - WIN) * 10{1'b0}}, fe_smp, hist};
  wire    [   SPAN-1:0] win_era = {{(SPAN - WIN) {1'b0}}, fe_era, hist_era};

  always @(posedge clk) begin
    hist     <= win[WIN*10-1-:HIST*10];
    hist_era <= win_era[WIN-1-:HIST];
  end

  // --------------------------------------------------------------------------
  // Sample index and phase, registered with the NCO positions; one copy of
  // each per tap
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // only the whole samples and the phase are used
  reg [LANES*27-1:0] q_n;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] idx_s0[0:LANES*TAPS-1];
  reg [3:0] idx_lo_s0[0:LANES*TAPS-1];
  reg [LANES*TAPS*6-1:0] phase_s0;
  reg [4:0] idx_n[0:LANES*TAPS-1];

  // q >> 22 lies in 2 to LANES + 11: the offset holds the 11 older samples
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      q_n[l*27+:27] = pos_n[l*27+:27] + off_n;
      for (t = 0; t < TAPS; t = t + 1) begin
        idx_n[l*TAPS+t] = q_n[l*27+22+:5] + t[4:0];
      end
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        idx_s0[l*TAPS+t]    <= idx_n[l*TAPS+t];
        idx_lo_s0[l*TAPS+t] <= 4'b0001 << idx_n[l*TAPS+t][1:0];
        phase_s0[(l*TAPS+t)*6+:6] <= q_n[l*27+16+:6];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Select and multiply
  // --------------------------------------------------------------------------
  wire [LANES*TAPS*10-1:0] coef;

  genvar gt;
  generate
    for (gt = 0; gt < LANES * TAPS; gt = gt + 1) begin : g_tap
      /* verilator lint_off UNUSEDSIGNAL */  // each copy reads its own tap
      wire [TAPS*10-1:0] coef_all;
      /* verilator lint_on UNUSEDSIGNAL */
      kkp_itr_coef u_coef (
          .phase(phase_s0[gt*6+:6]),
          .coef (coef_all)
      );
      assign coef[gt*10+:10] = coef_all[(gt%TAPS)*10+:10];
    end
  endgenerate

  reg signed [     19:0] prod     [0:LANES*TAPS-1];
  reg signed [     19:0] prod_m   [0:LANES*TAPS-1];
  reg        [LANES-1:0] era_m;
  reg        [LANES-1:0] era_s;
  reg signed [      9:0] tap_smp;
  reg signed [      9:0] tap_coef;

  // The low two index bits arrive one-hot, so the first select level is an
  // AND-OR rather than two levels of 2:1 muxes on the interpolator's
  // critical path.
  function automatic [9:0] pick;
    input [SPAN*10-1:0] window;
    input [2:0] high;
    input [3:0] low;
    reg [9:0] group[0:SPAN/4-1];
    integer g;
    integer k;
    begin
      for (g = 0; g < SPAN / 4; g = g + 1) begin
        group[g] = 10'd0;
        for (k = 0; k < 4; k = k + 1) begin
          group[g] = group[g] | ({10{low[k]}} & window[(4*g+k)*10+:10]);
        end
      end
      pick = group[high];
    end
  endfunction

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        tap_smp = $signed(pick(win, idx_s0[l*TAPS+t][4:2], idx_lo_s0[l*TAPS+t]));
        tap_coef = $signed(coef[(l*TAPS+t)*10+:10]);
        prod_m[l*TAPS+t] = $signed({{10{tap_coef[9]}}, tap_coef}) *
            $signed({{10{tap_smp[9]}}, tap_smp});
      end
      era_s[l] = win_era[idx_s0[l*TAPS+2]] | win_era[idx_s0[l*TAPS+3]];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES * TAPS; l = l + 1) begin
      prod[l] <= prod_m[l];
    end
    era_m <= era_s;
  end

  // --------------------------------------------------------------------------
  // Sum, round and lane mask
  // --------------------------------------------------------------------------
  reg signed [22:0] acc;
  reg signed [14:0] rounded;
  reg        [ 9:0] out     [0:LANES-1];

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      acc = 23'sd128;
      for (t = 0; t < TAPS; t = t + 1) begin
        acc = acc + $signed({{3{prod[l*TAPS+t][19]}}, prod[l*TAPS+t]});
      end
      rounded = $signed(acc[22:8]);
      if (rounded > 15'sd511) out[l] = 10'h1FF;
      else if (rounded < -15'sd512) out[l] = 10'h200;
      else out[l] = acc[17:8];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      bd_smp[l*10+:10] <= lane_on[l] ? out[l] : 10'd0;
    end
    bd_era <= era_m & lane_on;
  end

endmodule
