// ============================================================================
// kkp_itr_nco.v : baud-instant NCO and proportional-integral loop filter
// ============================================================================

module kkp_itr_nco #(
    parameter integer LANES = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [        23:0] step,
    input  wire                load,
    input  wire                in_block,
    input  wire                hold,
    input  wire                warm_load,
    input  wire [        27:0] warm_integ,
    input  wire [        26:0] load_pos,
    input  wire [        27:0] load_integ,
    input  wire [        24:0] load_step,
    input  wire [LANES*28-1:0] load_mul,
    input  wire [        23:0] e_mm,
    input  wire [         4:0] kp,
    input  wire [         4:0] ki,
    output reg  [LANES*27-1:0] nco_pos,
    output reg  [LANES*27-1:0] nco_pos_n,
    output reg  [         3:0] nco_cnt,
    output reg  [        24:0] nco_step,
    output reg signed [  27:0] integ
);

  localparam [27:0] BLOCK = {LANES[5:0], 22'd0};
  localparam signed [40:0] INTEG_MAX = 41'sd134217727;
  localparam signed [40:0] INTEG_MIN = -41'sd134217728;
  localparam [25:0] STEP_MIN = 26'h040_4000;
  localparam signed [33:0] P_MAX = 34'sd134217727;

  integer                   k;

  reg        [        26:0] nco_p;
  reg        [LANES*28-1:0] mul;

  // --------------------------------------------------------------------------
  // Positions of this block's bauds: the running and the loaded branch side
  // by side, the load selects last
  // --------------------------------------------------------------------------
  reg        [        27:0] pos_r [0:LANES];
  reg        [        27:0] pos_l [0:LANES];
  reg        [         3:0] cnt_r;
  reg        [         3:0] cnt_l;
  reg        [        27:0] pn_r;
  reg        [        27:0] pn_l;
  reg        [         3:0] count;

  always @(*) begin
    pos_r[0] = {1'b0, nco_p};
    pos_l[0] = {1'b0, load_pos};
    for (k = 1; k <= LANES; k = k + 1) begin
      pos_r[k] = {1'b0, nco_p} + mul[(k-1)*28+:28];
      pos_l[k] = {1'b0, load_pos} + load_mul[(k-1)*28+:28];
    end
    cnt_r = 4'd0;
    cnt_l = 4'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      if (pos_r[k] < BLOCK) cnt_r = cnt_r + 4'd1;
      if (pos_l[k] < BLOCK) cnt_l = cnt_l + 4'd1;
    end
    pn_r = pos_r[0];
    pn_l = pos_l[0];
    for (k = 1; k <= LANES; k = k + 1) begin
      if (cnt_r == k[3:0]) pn_r = pos_r[k];
      if (cnt_l == k[3:0]) pn_l = pos_l[k];
    end
    count = load ? cnt_l : cnt_r;
  end

  // --------------------------------------------------------------------------
  // Loop filter terms
  // --------------------------------------------------------------------------
  wire signed [33:0] e_prop = $signed({{2{e_mm[23]}}, e_mm, 8'd0});
  wire signed [40:0] e_int = $signed({e_mm[23], e_mm, 16'd0});
  // The errors of the last fragment's tail are held off once the next one is loaded
  wire signed [33:0] prop = (kp == 5'd0 || hold) ? 34'sd0 : (e_prop >>> kp);
  // The load takes its integrator whole, so the update needs no load term
  wire signed [40:0] iupd = (ki == 5'd0 || hold) ? 41'sd0 : (e_int >>> ki);

  wire signed [33:0] p_run = $signed({6'd0, pn_r}) - $signed({6'd0, BLOCK}) + prop;
  wire signed [33:0] p_load = $signed({6'd0, pn_l}) - $signed({6'd0, BLOCK});
  reg [26:0] p_run_c;
  reg [26:0] p_load_c;

  always @(*) begin
    if (p_run < 34'sd0) p_run_c = 27'd0;
    else if (p_run > P_MAX) p_run_c = 27'h7FF_FFFF;
    else p_run_c = p_run[26:0];
    if (p_load < 34'sd0) p_load_c = 27'd0;
    else if (p_load > P_MAX) p_load_c = 27'h7FF_FFFF;
    else p_load_c = p_load[26:0];
  end

  wire signed [40:0] i_next = $signed({{13{integ[27]}}, integ}) + iupd;
  wire [25:0] step_sum = {2'b00, step} + $unsigned({{8{integ[27]}}, integ[27:10]});

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg signed [27:0] integ_new;
  reg [24:0] step_new;
  reg [27:0] mul_new[0:LANES-1];
  reg [27:0] mul_full;

  always @(*) begin
    if (load) integ_new = $signed(load_integ);
    else if (warm_load) integ_new = $signed(warm_integ);
    else if (i_next > INTEG_MAX) integ_new = $signed(INTEG_MAX[27:0]);
    else if (i_next < INTEG_MIN) integ_new = $signed(INTEG_MIN[27:0]);
    else integ_new = $signed(i_next[27:0]);
    if (load || !in_block) step_new = load_step;
    else if (step_sum < STEP_MIN) step_new = STEP_MIN[24:0];
    else step_new = step_sum[24:0];
    for (k = 0; k < LANES; k = k + 1) begin
      mul_full   = {3'd0, nco_step} * (k[27:0] + 28'd1);
      mul_new[k] = load ? load_mul[k*28+:28] : mul_full;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_p    <= 27'h0C0_0000;
      integ    <= 28'sd0;
      nco_step <= STEP_MIN[24:0];
      for (k = 0; k < LANES; k = k + 1) begin
        mul[k*28+:28] <= {k[5:0] + 6'd1, 22'd0};
      end
      nco_cnt <= 4'd0;
    end else begin
      nco_p    <= load ? p_load_c : p_run_c;
      integ    <= integ_new;
      nco_step <= step_new;
      for (k = 0; k < LANES; k = k + 1) begin
        mul[k*28+:28] <= mul_new[k];
      end
      nco_cnt <= count;
    end
  end

  // Next positions, for the interpolators' registers at the same edge
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      nco_pos_n[k*27+:27] = load ? pos_l[k][26:0] : pos_r[k][26:0];
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      nco_pos[k*27+:27] <= nco_pos_n[k*27+:27];
    end
  end

endmodule
