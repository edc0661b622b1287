// ============================================================================
// kkp_itr_est_fits.v : three phase fits and the outlier test
// ============================================================================

module kkp_itr_est_fits #(
    parameter integer READERS = 2
) (
    input  wire                          clk,
    input  wire       [3*READERS*12-1:0] fs0_a7,
    input  wire       [3*READERS*21-1:0] fs1_a7,
    input  wire       [3*READERS*29-1:0] fs2_a7,
    input  wire       [3*READERS*28-1:0] ft0_a7,
    input  wire       [3*READERS*36-1:0] ft1_a7,
    input  wire       [   3*READERS-1:0] fused_a7,
    input  wire       [             3:0] lead_anchor_a3,
    input  wire       [             3:0] lead_count_a3,
    input  wire       [            10:0] lead_set_a3,
    input  wire       [       11*10-1:0] lead_x_a3,
    input  wire       [       11*16-1:0] lead_psi_a3,
    input  wire       [             3:0] top_a3,
    input  wire       [             3:0] next_a3,
    output reg signed [            31:0] bq_a16,
    output reg        [            11:0] s0_a16,
    output reg signed [            20:0] s1_a16,
    output reg signed [            27:0] t0_a16,
    output reg        [             3:0] phase_a16,
    output reg                           phase_ok_a16,
    output reg                           valid_a16
);

  localparam integer WINS = 11;
  localparam integer FITS = 3;

  integer k;
  integer e;

  // --------------------------------------------------------------------------
  // A8 to A12: the three fits side by side
  // --------------------------------------------------------------------------
  wire [FITS*32-1:0] slope;
  /* verilator lint_off UNUSEDSIGNAL */  // a fit without an end window has a slope whenever the full fit has
  wire [   FITS-1:0] slope_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gf;
  generate
    for (gf = 0; gf < FITS; gf = gf + 1) begin : g_fit
      kkp_itr_fit #(
          .READERS(READERS)
      ) u_fit (
          .clk     (clk),
          .s0      (fs0_a7[gf*READERS*12+:READERS*12]),
          .s1      (fs1_a7[gf*READERS*21+:READERS*21]),
          .s2      (fs2_a7[gf*READERS*29+:READERS*29]),
          .t0      (ft0_a7[gf*READERS*28+:READERS*28]),
          .t1      (ft1_a7[gf*READERS*36+:READERS*36]),
          .used    (fused_a7[gf*READERS+:READERS]),
          .slope   (slope[gf*32+:32]),
          .slope_ok(slope_ok[gf])
      );
    end
  endgenerate

  // Departure terms of the end windows from reader 0's moments without them,
  // ready long before the slopes
  reg signed [22:0] dep_a_a8[0:1];
  reg signed [28:0] dep_c_a8[0:1];
  reg [11:0] dep_s0_a8[0:1];
  reg signed [22:0] dep_a_n[0:1];
  reg signed [28:0] dep_c_n[0:1];
  reg signed [12:0] s0_e;
  reg signed [20:0] s1_e;
  reg signed [27:0] t0_e;
  /* verilator lint_off UNUSEDSIGNAL */  // an index of reader 0's windows
  integer end_e;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [9:0] x_e;
  reg signed [15:0] psi_e;

  always @(*) begin
    for (e = 0; e < 2; e = e + 1) begin
      end_e = (e == 0) ? {28'd0, lead_anchor_a3} : {28'd0, top_a3};
      x_e   = 10'sd0;
      psi_e = 16'sd0;
      for (k = 0; k < WINS; k = k + 1) begin
        if (end_e == k) begin
          x_e   = lead_x_a3[k*10+:10];
          psi_e = lead_psi_a3[k*16+:16];
        end
      end
      s0_e       = $signed({1'b0, fs0_a7[(e+1)*READERS*12+:12]});
      s1_e       = $signed(fs1_a7[(e+1)*READERS*21+:21]);
      t0_e       = $signed(ft0_a7[(e+1)*READERS*28+:28]);
      dep_a_n[e] = s0_e * x_e - $signed({{2{s1_e[20]}}, s1_e});
      dep_c_n[e] = s0_e * psi_e - $signed({t0_e[27], t0_e});
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_s0_a8[e] <= fs0_a7[(e+1)*READERS*12+:12];
      dep_a_a8[e]  <= dep_a_n[e];
      dep_c_a8[e]  <= dep_c_n[e];
    end
  end

  // --------------------------------------------------------------------------
  // A13 to A15: outlier test of the end windows
  // --------------------------------------------------------------------------
  reg signed [54:0] dep_p_a13[0:1];

  always @(posedge clk) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_p_a13[e] <= $signed(slope[(e+1)*32+:32]) * dep_a_a8[e];
    end
  end

  reg signed [40:0] dep_full[0:1];
  reg [40:0] dep_abs[0:1];
  /* verilator lint_off UNUSEDSIGNAL */  // the shifted product stays within 41 bits
  reg signed [54:0] dep_sh[0:1];
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // a departure stays below 2^40
  reg [40:0] dep_abs_a14[0:1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] out_a14;

  always @(*) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_sh[e]   = dep_p_a13[e] >>> 15;
      dep_full[e] = $signed({{12{dep_c_a8[e][28]}}, dep_c_a8[e]}) - $signed(dep_sh[e][40:0]);
      dep_abs[e]  = dep_full[e][40] ? $unsigned(-dep_full[e]) : $unsigned(dep_full[e]);
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_abs_a14[e] <= dep_abs[e];
      out_a14[e]     <= dep_abs[e] > {19'd0, dep_s0_a8[e], 10'd0};
    end
  end

  reg [1:0] pick_a15;
  reg [51:0] cross_lo;
  reg [51:0] cross_hi;
  reg dropping;

  always @(*) begin
    cross_lo = dep_abs_a14[0][39:0] * dep_s0_a8[1];
    cross_hi = dep_abs_a14[1][39:0] * dep_s0_a8[0];
    dropping = slope_ok[0] && (lead_count_a3 >= 4'd3);
  end

  always @(posedge clk) begin
    if (!dropping) pick_a15 <= 2'd0;
    else if (out_a14[0] && out_a14[1]) pick_a15 <= (cross_lo >= cross_hi) ? 2'd1 : 2'd2;
    else if (out_a14[0]) pick_a15 <= 2'd1;
    else if (out_a14[1]) pick_a15 <= 2'd2;
    else pick_a15 <= 2'd0;
  end

  // --------------------------------------------------------------------------
  // A16: the chosen fit and reader 0's moments of it
  // --------------------------------------------------------------------------
  // Phase window: the highest guaranteed window left in the set, else the
  // highest window left
  /* verilator lint_off UNUSEDSIGNAL */  // only the guaranteed windows are looked at
  reg [WINS-1:0] set_left;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [     3:0] phase_n;

  always @(*) begin
    set_left = lead_set_a3;
    for (k = 0; k < WINS; k = k + 1) begin
      if ((pick_a15 == 2'd1 && lead_anchor_a3 == k[3:0]) || (pick_a15 == 2'd2 && top_a3 == k[3:0])) begin
        set_left[k] = 1'b0;
      end
    end
    if (set_left[6]) phase_n = 4'd6;
    else if (set_left[5]) phase_n = 4'd5;
    else if (set_left[4]) phase_n = 4'd4;
    else if (pick_a15 == 2'd2) phase_n = next_a3;
    else phase_n = top_a3;
  end

  always @(posedge clk) begin
    // pick_a15 never reaches 3, and the case keeps every read in range
    case (pick_a15)
      2'd1: begin
        bq_a16 <= $signed(slope[32+:32]);
        s0_a16 <= fs0_a7[READERS*12+:12];
        s1_a16 <= $signed(fs1_a7[READERS*21+:21]);
        t0_a16 <= $signed(ft0_a7[READERS*28+:28]);
      end
      2'd2: begin
        bq_a16 <= $signed(slope[64+:32]);
        s0_a16 <= fs0_a7[2*READERS*12+:12];
        s1_a16 <= $signed(fs1_a7[2*READERS*21+:21]);
        t0_a16 <= $signed(ft0_a7[2*READERS*28+:28]);
      end
      default: begin
        bq_a16 <= $signed(slope[31:0]);
        s0_a16 <= fs0_a7[11:0];
        s1_a16 <= $signed(fs1_a7[20:0]);
        t0_a16 <= $signed(ft0_a7[27:0]);
      end
    endcase
    phase_a16    <= phase_n;
    phase_ok_a16 <= (lead_count_a3 != 4'd0);
    valid_a16    <= slope_ok[0];
  end

endmodule
