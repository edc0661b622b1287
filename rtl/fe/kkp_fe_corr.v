// ============================================================================
// kkp_fe_corr.v : DC, asymmetry, gain and baseline corrections
// ============================================================================

module kkp_fe_corr #(
    parameter integer LANES = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ LANES*8-1:0] d_smp,
    input  wire [   LANES-1:0] d_era,
    input  wire                d_gate,
    input  wire                d_sof,
    input  wire                d_cmd,
    input  wire                d_eof,
    input  wire                d_vld,
    input  wire [         7:0] asym,
    input  wire [         3:0] kdc,
    input  wire [         3:0] kbl,
    input  wire [         3:0] kg,
    input  wire [        13:0] acq_dc,
    input  wire                acq_dc_ok,
    input  wire [        15:0] acq_gain,
    input  wire                acq_gain_ok,
    input  wire [        11:0] gerr,
    input  wire [        11:0] berr,
    output reg                 fe_vld,
    output reg  [LANES*10-1:0] fe_smp,
    output reg  [   LANES-1:0] fe_era,
    output reg                 fe_sof,
    output reg                 fe_sof_cmd,
    output reg                 fe_eof,
    output wire                fe_sof_next
);

  localparam integer MARK_W = 5;
  localparam integer STAGES = 6;
  localparam integer M_GATE = 0;
  localparam integer M_SOF = 1;
  localparam integer M_CMD = 2;
  localparam integer M_EOF = 3;
  localparam integer M_VLD = 4;

  integer s;
  integer l;

  // --------------------------------------------------------------------------
  // Markers and flags through F1 to F6
  // --------------------------------------------------------------------------
  reg [MARK_W-1:0] mark[1:STAGES];
  reg [LANES-1:0] era[1:STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= STAGES; s = s + 1) begin
        mark[s] <= {MARK_W{1'b0}};
      end
    end else begin
      mark[1] <= {d_vld, d_eof, d_cmd & d_sof, d_sof, d_gate};
      for (s = 2; s <= STAGES; s = s + 1) begin
        mark[s] <= mark[s-1];
      end
    end
  end

  always @(posedge clk) begin
    era[1] <= d_era;
    for (s = 2; s <= STAGES; s = s + 1) begin
      era[s] <= era[s-1];
    end
  end

  assign fe_sof_next = mark[6][M_SOF];

  // --------------------------------------------------------------------------
  // Loop state and loads
  // --------------------------------------------------------------------------
  reg signed  [21:0] dc;
  reg         [19:0] gain;
  reg signed  [15:0] bl;
  reg signed  [19:0] dsum_f2;

  wire               load_dc = d_sof & acq_dc_ok;
  wire signed [13:0] dcq_use = load_dc ? $signed(acq_dc) : $signed(dc[21:8]);
  wire               load_gain = mark[4][M_SOF] & acq_gain_ok;
  wire        [15:0] gq_use = load_gain ? acq_gain : gain[19:4];

  // --------------------------------------------------------------------------
  // F1: DC removal
  // --------------------------------------------------------------------------
  reg signed  [15:0] x1                                                      [0:LANES-1];
  reg signed  [15:0] x1_f1                                                   [0:LANES-1];

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      x1[l] = $signed({{2{d_smp[l*8+7]}}, d_smp[l*8+:8], 6'd0}) -
          $signed({{2{dcq_use[13]}}, dcq_use});
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      x1_f1[l] <= x1[l];
    end
  end

  // --------------------------------------------------------------------------
  // DC loop
  // --------------------------------------------------------------------------
  reg signed [19:0] dsum;
  reg signed [27:0] dc_step;
  reg signed [28:0] dc_sum;

  always @(*) begin
    dsum = 20'sd0;
    for (l = 0; l < LANES; l = l + 1) begin
      if (mark[1][M_GATE] && !era[1][l]) dsum = dsum + $signed({{4{x1_f1[l][15]}}, x1_f1[l]});
    end
    dc_step = $signed({dsum_f2, 8'd0}) >>> kdc;
    dc_sum  = $signed({{7{dc[21]}}, dc}) + $signed({dc_step[27], dc_step});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsum_f2 <= 20'sd0;
      dc      <= 22'sd0;
    end else begin
      dsum_f2 <= dsum;
      if (load_dc) begin
        dc <= $signed({acq_dc, 8'd0});
      end else if (kdc != 4'd0) begin
        if (dc_sum > 29'sd2097151) dc <= 22'sd2097151;
        else if (dc_sum < -29'sd2097152) dc <= -22'sd2097152;
        else dc <= $signed(dc_sum[21:0]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // F2 to F4: quadratic asymmetry correction
  // --------------------------------------------------------------------------
  reg signed [15:0] x1_f2     [0:LANES-1];
  reg signed [15:0] x1_f3     [0:LANES-1];
  reg        [18:0] sq_f2     [0:LANES-1];
  reg signed [19:0] corr_f3   [0:LANES-1];
  reg signed [15:0] x2_f4     [0:LANES-1];
  reg        [18:0] sq        [0:LANES-1];
  reg signed [19:0] corr      [0:LANES-1];
  reg signed [15:0] x2        [0:LANES-1];
  reg signed [19:0] x1_int;
  /* verilator lint_off UNUSEDSIGNAL */  // the square's sign bit and the bits below the output LSB are dropped
  reg signed [19:0] sq_full;
  reg signed [27:0] corr_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [20:0] x2_wide;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      x1_int    = $signed({{10{x1_f1[l][15]}}, x1_f1[l][15:6]});
      sq_full   = x1_int * x1_int;
      sq[l]     = sq_full[18:0];

      corr_full = $signed({1'b0, sq_f2[l]}) * $signed({{12{asym[7]}}, asym});
      corr[l]   = $signed(corr_full[27:8]);

      x2_wide   = $signed({{5{x1_f3[l][15]}}, x1_f3[l]}) - $signed({corr_f3[l][19], corr_f3[l]});
      if (x2_wide > 21'sd32767) x2[l] = 16'sd32767;
      else if (x2_wide < -21'sd32768) x2[l] = -16'sd32768;
      else x2[l] = $signed(x2_wide[15:0]);
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      sq_f2[l]   <= sq[l];
      x1_f2[l]   <= x1_f1[l];
      corr_f3[l] <= corr[l];
      x1_f3[l]   <= x1_f2[l];
      x2_f4[l]   <= x2[l];
    end
  end

  // --------------------------------------------------------------------------
  // F5 to F7: gain, baseline and output rounding
  // --------------------------------------------------------------------------
  reg signed [31:0] p_f5     [0:LANES-1];
  reg signed [13:0] x4_f6    [0:LANES-1];
  reg signed [31:0] p        [0:LANES-1];
  reg signed [13:0] x4       [0:LANES-1];
  reg        [ 9:0] out      [0:LANES-1];
  reg signed [18:0] x4_wide;
  reg signed [14:0] x4_round;
  reg signed [31:0] p_full;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      p_full = $signed({{16{x2_f4[l][15]}}, x2_f4[l]}) * $signed({16'd0, gq_use});
      p[l] = p_full;

      x4_wide = $signed({p_f5[l][31], p_f5[l][31:14]}) - $signed({{9{bl[15]}}, bl[15:6]});
      if (x4_wide > 19'sd8191) x4[l] = 14'sd8191;
      else if (x4_wide < -19'sd8192) x4[l] = -14'sd8192;
      else x4[l] = $signed(x4_wide[13:0]);

      x4_round = ($signed({x4_f6[l][13], x4_f6[l]}) + 15'sd2) >>> 2;
      if (x4_round > 15'sd511) out[l] = 10'h1FF;
      else if (x4_round < -15'sd512) out[l] = 10'h200;
      else out[l] = x4_round[9:0];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      p_f5[l] <= p[l];
      x4_f6[l] <= x4[l];
      fe_smp[l*10+:10] <= out[l];
    end
    fe_era <= era[6];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_vld     <= 1'b0;
      fe_sof     <= 1'b0;
      fe_sof_cmd <= 1'b0;
      fe_eof     <= 1'b0;
    end else begin
      fe_vld     <= mark[6][M_VLD];
      fe_sof     <= mark[6][M_SOF];
      fe_sof_cmd <= mark[6][M_CMD];
      fe_eof     <= mark[6][M_EOF];
    end
  end

  // --------------------------------------------------------------------------
  // Gain and baseline loops
  // --------------------------------------------------------------------------
  wire signed [19:0] gain_step = $signed({gerr, 8'd0}) >>> kg;
  wire signed [21:0] gain_sum = $signed({2'b00, gain}) - $signed({{2{gain_step[19]}}, gain_step});
  wire signed [19:0] bl_step = $signed({berr, 8'd0}) >>> kbl;
  wire signed [20:0] bl_sum = $signed({{5{bl[15]}}, bl}) + $signed({bl_step[19], bl_step});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain <= 20'h10000;
      bl   <= 16'sd0;
    end else begin
      if (load_gain) begin
        gain <= {acq_gain, 4'd0};
      end else if (kg != 4'd0) begin
        if (gain_sum < 22'sd0) gain <= 20'd0;
        else if (gain_sum > 22'sd1048575) gain <= 20'hFFFFF;
        else gain <= gain_sum[19:0];
      end
      if (kbl != 4'd0) begin
        if (bl_sum > 21'sd32767) bl <= 16'sd32767;
        else if (bl_sum < -21'sd32768) bl <= -16'sd32768;
        else bl <= $signed(bl_sum[15:0]);
      end
    end
  end

endmodule
