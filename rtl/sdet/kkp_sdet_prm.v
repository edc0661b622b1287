// ============================================================================
// kkp_sdet_prm.v : predictor table and current fragment's set
// ============================================================================

module kkp_sdet_prm #(
    parameter integer CW = 19
) (
    input wire clk,
    input wire rst_n,

    // table port
    input wire        cfg_np_wr,
    /* verilator lint_off UNUSEDSIGNAL */  // whole register values, upper fields unused
    input wire [31:0] cfg_np_idx,
    input wire [31:0] cfg_np_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // fragment start
    input wire        latch,
    input wire [23:0] eq_tgt,

    // set of the latest fragment
    output reg [     63:0] prm_p1,
    output reg [     63:0] prm_p2,
    output reg [     63:0] prm_bias,
    output reg [      2:0] prm_k,
    output reg [      2:0] prm_r,
    output reg [32*CW-1:0] prm_c
);

  // Reset table: noise predictors and biases trained on the nominal channel
  // (density 2.0, 2% jitter, 24 dB, target gpr3), entry 0 in the low byte.
  // R is 7 because a shift of 6 saturates the LLRs near the 1e-2 failure
  // rate of that channel (about 21 dB) and costs most of the fixed-point loss.
  localparam [63:0] P1_RESET = 64'h08_01_ff_ff_fe_00_02_0a;
  localparam [63:0] P2_RESET = 64'hef_ea_ec_e7_e7_ed_ea_f0;
  localparam [63:0] BIAS_RESET = 64'h15_00_00_0b_07_01_01_19;
  localparam [2:0] K_RESET = 3'd0;
  localparam [2:0] R_RESET = 3'd7;

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  reg  [63:0] tab_p1;
  reg  [63:0] tab_p2;
  reg  [63:0] tab_bias;
  reg  [ 2:0] tab_k;
  reg  [ 2:0] tab_r;

  wire [ 3:0] idx = cfg_np_idx[3:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_p1   <= P1_RESET;
      tab_p2   <= P2_RESET;
      tab_bias <= BIAS_RESET;
      tab_k    <= K_RESET;
      tab_r    <= R_RESET;
    end else if (cfg_np_wr) begin
      if (idx[3] == 1'b0) begin
        tab_p1[idx[2:0]*8+:8]   <= cfg_np_data[7:0];
        tab_p2[idx[2:0]*8+:8]   <= cfg_np_data[15:8];
        tab_bias[idx[2:0]*8+:8] <= cfg_np_data[23:16];
      end else if (idx[2:0] == 3'd0) begin
        tab_k <= cfg_np_data[2:0];
        tab_r <= cfg_np_data[6:4];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Set latched at fragment start
  // ---------------------------------------------------------------------------
  // One set is enough, because the engines copy it for every window by the
  // fourth cycle after the fragment's pk_eof, before the next latch.
  reg [23:0] set_tgt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prm_p1   <= P1_RESET;
      prm_p2   <= P2_RESET;
      prm_bias <= BIAS_RESET;
      prm_k    <= K_RESET;
      prm_r    <= R_RESET;
      set_tgt  <= 24'd0;
    end else if (latch) begin
      prm_p1   <= tab_p1;
      prm_p2   <= tab_p2;
      prm_bias <= tab_bias;
      prm_k    <= tab_k;
      prm_r    <= tab_r;
      set_tgt  <= eq_tgt;
    end
  end

  // ---------------------------------------------------------------------------
  // Ideal-sample constants, two cycles after the latch
  // ---------------------------------------------------------------------------
  // Constant j is 64*d0 - P1*d1 - P2*d2 for branch j, so that a branch metric
  // needs only the sample products of its pattern.
  reg             calc_s1;
  reg             calc_s2;
  reg [32*10-1:0] ideal_s2;
  reg [32*18-1:0] prod1_s2;
  reg [32*18-1:0] prod2_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_s1 <= 1'b0;
      calc_s2 <= 1'b0;
    end else begin
      calc_s1 <= latch;
      calc_s2 <= calc_s1;
    end
  end

  wire signed [7:0] g0 = set_tgt[7:0];
  wire signed [7:0] g1 = set_tgt[15:8];
  wire signed [7:0] g2 = set_tgt[23:16];

  wire [32*10-1:0] ideal_next;
  wire [32*18-1:0] prod1_next;
  wire [32*18-1:0] prod2_next;

  genvar j;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_const
      localparam integer B0 = j % 2;
      localparam integer B1 = (j / 2) % 2;
      localparam integer B2 = (j / 4) % 2;
      localparam integer B3 = (j / 8) % 2;
      localparam integer B4 = (j / 16) % 2;
      wire signed [ 9:0] t0a = (B0 != 0) ? {{2{g0[7]}}, g0} : -{{2{g0[7]}}, g0};
      wire signed [ 9:0] t1a = (B1 != 0) ? {{2{g1[7]}}, g1} : -{{2{g1[7]}}, g1};
      wire signed [ 9:0] t2a = (B2 != 0) ? {{2{g2[7]}}, g2} : -{{2{g2[7]}}, g2};
      wire signed [ 9:0] t0b = (B1 != 0) ? {{2{g0[7]}}, g0} : -{{2{g0[7]}}, g0};
      wire signed [ 9:0] t1b = (B2 != 0) ? {{2{g1[7]}}, g1} : -{{2{g1[7]}}, g1};
      wire signed [ 9:0] t2b = (B3 != 0) ? {{2{g2[7]}}, g2} : -{{2{g2[7]}}, g2};
      wire signed [ 9:0] t0c = (B2 != 0) ? {{2{g0[7]}}, g0} : -{{2{g0[7]}}, g0};
      wire signed [ 9:0] t1c = (B3 != 0) ? {{2{g1[7]}}, g1} : -{{2{g1[7]}}, g1};
      wire signed [ 9:0] t2c = (B4 != 0) ? {{2{g2[7]}}, g2} : -{{2{g2[7]}}, g2};
      wire signed [ 9:0] d0 = t0a + t1a + t2a;
      wire signed [ 9:0] d1 = t0b + t1b + t2b;
      wire signed [ 9:0] d2 = t0c + t1c + t2c;
      wire signed [ 7:0] p1 = prm_p1[(j%8)*8+:8];
      wire signed [ 7:0] p2 = prm_p2[(j%8)*8+:8];
      wire signed [17:0] m1 = p1 * d1;
      wire signed [17:0] m2 = p2 * d2;
      assign ideal_next[j*10+:10] = d0;
      assign prod1_next[j*18+:18] = m1;
      assign prod2_next[j*18+:18] = m2;
    end
  endgenerate

  always @(posedge clk) begin
    if (calc_s1) begin
      ideal_s2 <= ideal_next;
      prod1_s2 <= prod1_next;
      prod2_s2 <= prod2_next;
    end
  end

  wire [32*CW-1:0] const_next;

  generate
    for (j = 0; j < 32; j = j + 1) begin : g_sum
      wire [ 9:0] d0 = ideal_s2[j*10+:10];
      wire [17:0] m1 = prod1_s2[j*18+:18];
      wire [17:0] m2 = prod2_s2[j*18+:18];
      assign const_next[j*CW+:CW] = {{(CW - 16) {d0[9]}}, d0, 6'd0} - {m1[17], m1} - {m2[17], m2};
    end
  endgenerate

  always @(posedge clk) begin
    if (calc_s2) begin
      prm_c <= const_next;
    end
  end

endmodule
