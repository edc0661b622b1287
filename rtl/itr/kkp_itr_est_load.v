// ============================================================================
// kkp_itr_est_load.v : frequency, phase and position loads
// ============================================================================

module kkp_itr_est_load (
    input  wire                    clk,
    input  wire        [     23:0] step_e,
    input  wire        [     23:0] ratio_e,
    input  wire        [16*11-1:0] win_start,
    input  wire        [     23:0] inc,
    input  wire        [      4:0] win_shift,
    input  wire                    lead_reader,
    input  wire        [16*16-1:0] lead_ang,
    input  wire        [      3:0] lead_anchor_a3,
    input  wire signed [     31:0] bq_a16,
    input  wire        [     11:0] s0_a16,
    input  wire signed [     20:0] s1_a16,
    input  wire signed [     27:0] t0_a16,
    input  wire        [      3:0] phase_a16,
    input  wire                    phase_ok_a16,
    input  wire                    valid_a16,
    output reg         [     10:0] sc_a17,
    output reg signed  [     27:0] integ_a19,
    output reg         [     24:0] step_a20,
    output reg         [     26:0] pos_a24
);

  localparam integer IDX_W = 11;
  localparam integer SLOTS = 16;
  localparam [26:0] POS_BASE = 27'h0C0_0000;
  localparam [25:0] STEP_MIN = 26'h040_4000;

  integer             k;

  // --------------------------------------------------------------------------
  // Window starts and the lead reader's angles
  // --------------------------------------------------------------------------
  reg     [IDX_W-1:0] wstart[0:SLOTS-1];
  reg     [     15:0] angv  [0:SLOTS-1];

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      wstart[k] = win_start[k*IDX_W+:IDX_W];
      angv[k]   = lead_ang[k*16+:16];
    end
  end

  // --------------------------------------------------------------------------
  // A17 to A20: frequency load, fitted angle at the phase window
  // --------------------------------------------------------------------------
  wire [15:0] recip_s0;
  wire [ 3:0] s0_lead;

  kkp_itr_lead_recip #(
      .WIDTH (12),
      .LEAD_W(4)
  ) u_recip_s0 (
      .value(s0_a16),
      .lead (s0_lead),
      .recip(recip_s0)
  );

  reg signed [22:0] ap_a17;
  reg [15:0] rs_a17;
  reg [3:0] es_a17;
  reg [11:0] s0_a17;
  /* verilator lint_off UNUSEDSIGNAL */  // the square of the step is kept to 2^-22
  reg [47:0] sq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [24:0] sq_a17;
  /* verilator lint_off UNUSEDSIGNAL */  // positions within the set differ by less than 512
  reg [IDX_W-1:0] xp_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    xp_diff = wstart[phase_a16] - wstart[lead_anchor_a3];
    sq_full = step_e * step_e;
  end

  always @(posedge clk) begin
    ap_a17 <= $signed({1'b0, s0_a16}) * $signed(xp_diff[9:0]) - $signed({{2{s1_a16[20]}}, s1_a16});
    rs_a17 <= recip_s0;
    es_a17 <= s0_lead;
    s0_a17 <= s0_a16;
    sc_a17 <= wstart[phase_a16] + 11'd16 + (lead_reader ? {{6{win_shift[4]}}, win_shift} : 11'd0);
    sq_a17 <= sq_full[46:22];
  end

  reg signed [54:0] gp_a18;
  reg signed [57:0] fp_a18;
  // One Newton step on the table's reciprocal of S0, whose 0.78% error would
  // otherwise scale the angle the fitted line adds to the anchor's
  /* verilator lint_off UNUSEDSIGNAL */  // the product over 2^e stays within 17 bits
  reg [27:0] sr_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [16:0] sr_a18;

  always @(*) begin
    sr_full = ({16'd0, s0_a17} * {12'd0, rs_a17}) >> es_a17;
  end

  always @(posedge clk) begin
    gp_a18 <= bq_a16 * ap_a17;
    fp_a18 <= bq_a16 * $signed({1'b0, sq_a17});
    sr_a18 <= sr_full[16:0];
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the refined reciprocal keeps bits 30:15
  reg [32:0] rn_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] rn_a19;

  always @(*) begin
    rn_full = {17'd0, rs_a17} * ({16'd0, 17'h1_0000} - {16'd0, sr_a18});
  end

  always @(posedge clk) begin
    rn_a19 <= rn_full[30:15];
  end

  reg signed  [40:0] g_a19;
  reg signed  [38:0] f_neg;
  wire signed [27:0] limit = $signed({1'b0, step_e, 3'd0});
  /* verilator lint_off UNUSEDSIGNAL */  // both shifted products stay within the bits kept
  reg signed  [57:0] fp_sh;
  reg signed  [54:0] gp_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    fp_sh = fp_a18 >>> 19;
    gp_sh = gp_a18 >>> 15;
    f_neg = -$signed(fp_sh[38:0]);
  end

  always @(posedge clk) begin
    g_a19 <= $signed({{13{t0_a16[27]}}, t0_a16}) + $signed(gp_sh[40:0]);
    if (!valid_a16) integ_a19 <= 28'sd0;
    else if (f_neg > $signed({{11{limit[27]}}, limit})) integ_a19 <= limit;
    else if (f_neg < -$signed({{11{limit[27]}}, limit})) integ_a19 <= -limit;
    else integ_a19 <= f_neg[27:0];
  end

  reg signed [56:0] gr_a20;
  reg [25:0] step_sum;

  always @(*) begin
    step_sum = {2'b00, step_e} + $unsigned({{8{integ_a19[27]}}, integ_a19[27:10]});
  end

  always @(posedge clk) begin
    gr_a20   <= g_a19 * $signed({1'b0, rn_a19});
    step_a20 <= (step_sum < STEP_MIN) ? STEP_MIN[24:0] : step_sum[24:0];
  end

  // --------------------------------------------------------------------------
  // A21 to A24: preamble phase at the window centre and start position
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // the phase of the centre wraps modulo one turn
  reg [34:0] phc;
  reg [56:0] gr_sh;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // four times the phase wraps
  reg [15:0] psi_a21;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [34:0] kc_a21;

  always @(*) begin
    phc   = {24'd0, sc_a17} * {11'd0, inc};
    gr_sh = $unsigned(gr_a20 >>> ({1'b0, es_a17} + 5'd15));
  end

  always @(posedge clk) begin
    psi_a21 <= angv[lead_anchor_a3] + gr_sh[15:0] + phc[23:8];
    kc_a21  <= {24'd0, sc_a17} * {11'd0, ratio_e};
  end

  reg [15:0] u_n;
  /* verilator lint_off UNUSEDSIGNAL */  // the baud count keeps bits 31:24
  reg [34:0] k_w;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [24:0] uk_a22;

  always @(*) begin
    u_n = 16'h8000 - {psi_a21[13:0], 2'b00};
    k_w = kc_a21 + {11'd0, u_n, 8'd0};
  end

  always @(posedge clk) begin
    uk_a22 <= $signed({9'd0, u_n}) - $signed({1'b0, k_w[31:24], 16'd0});
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the product is kept to 2^-22 and the start lies below 2^27
  reg signed [50:0] ps_full;
  reg signed [33:0] p_plus;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [33:0] pos_a23;
  reg [26:0] pos_n;

  always @(*) begin
    ps_full = $signed({{26{uk_a22[24]}}, uk_a22}) * $signed({26'd0, step_a20});
  end

  always @(posedge clk) begin
    pos_a23 <= $signed({1'b0, sc_a17, 22'd0}) + $signed(ps_full[49:16]);
  end

  always @(*) begin
    p_plus = pos_a23[33] ? pos_a23 + $signed({9'd0, step_a20}) : pos_a23;
    pos_n  = phase_ok_a16 ? p_plus[26:0] + POS_BASE : POS_BASE;
  end

  always @(posedge clk) begin
    pos_a24 <= pos_n;
  end

endmodule
