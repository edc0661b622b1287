// ============================================================================
// kkp_sdet_sets.v : parameter sets of an engine's windows
// ============================================================================

module kkp_sdet_sets #(
    parameter integer CW = 19
) (
    input wire clk,
    input wire rst_n,

    // set of the latest fragment
    input wire [     63:0] prm_p1,
    input wire [     63:0] prm_p2,
    input wire [     63:0] prm_bias,
    input wire [      2:0] prm_k,
    input wire [      2:0] prm_r,
    input wire [32*CW-1:0] prm_c,

    // window moves
    input wire disp,
    input wire load,
    input wire load_queued,
    input wire a_done,
    input wire b_done,

    // backward warm-up
    output reg [     63:0] a_p1,
    output reg [     63:0] a_p2,
    output reg [      2:0] a_k,
    output reg [32*CW-1:0] a_c,
    output reg [      2:0] a_r,
    output reg [     63:0] a_bias,

    // backward recursion and forward warm-up
    output reg [     63:0] b_p1,
    output reg [     63:0] b_p2,
    output reg [      2:0] b_k,
    output reg [32*CW-1:0] b_c,
    output reg [      2:0] b_r,
    output reg [     63:0] b_bias,

    // forward recursion
    output reg [     63:0] c_p1,
    output reg [     63:0] c_p2,
    output reg [      2:0] c_k,
    output reg [32*CW-1:0] c_c,
    output reg [      2:0] c_r,
    output reg [     63:0] c_bias
);

  // A field group is replaced one, two or three cycles after its window
  // moves, between the last step of the window before and the first step of
  // the new one at the branch-metric stage that reads it. Stage 2 reads P1,
  // P2 and K, stage 3 the constants and R, stage 4 the bias.
  localparam integer DELAYS = 3;

  // ===========================================================================
  // Move strobes, one stage per field group
  // ===========================================================================
  reg [DELAYS-1:0] disp_d;
  reg [DELAYS-1:0] load_d;
  reg [DELAYS-1:0] queued_d;
  reg [DELAYS-1:0] a_done_d;
  reg [DELAYS-1:0] b_done_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_d   <= {DELAYS{1'b0}};
      load_d   <= {DELAYS{1'b0}};
      queued_d <= {DELAYS{1'b0}};
      a_done_d <= {DELAYS{1'b0}};
      b_done_d <= {DELAYS{1'b0}};
    end else begin
      disp_d   <= {disp_d[DELAYS-2:0], disp};
      load_d   <= {load_d[DELAYS-2:0], load};
      queued_d <= {queued_d[DELAYS-2:0], load_queued};
      a_done_d <= {a_done_d[DELAYS-2:0], a_done};
      b_done_d <= {b_done_d[DELAYS-2:0], b_done};
    end
  end

  // ===========================================================================
  // Queued window
  // ===========================================================================
  // Copied at every dispatch, because a window that finds the warm-up busy
  // can start after the next fragment has replaced the latest set.
  reg [     63:0] q_p1;
  reg [     63:0] q_p2;
  reg [      2:0] q_k;
  reg [32*CW-1:0] q_c;
  reg [      2:0] q_r;
  reg [     63:0] q_bias;

  always @(posedge clk) begin
    if (disp_d[0]) begin
      q_p1 <= prm_p1;
      q_p2 <= prm_p2;
      q_k  <= prm_k;
    end
    if (disp_d[1]) begin
      q_c <= prm_c;
      q_r <= prm_r;
    end
    if (disp_d[2]) begin
      q_bias <= prm_bias;
    end
  end

  // ===========================================================================
  // Recursion phases
  // ===========================================================================
  always @(posedge clk) begin
    if (load_d[0]) begin
      a_p1 <= queued_d[0] ? q_p1 : prm_p1;
      a_p2 <= queued_d[0] ? q_p2 : prm_p2;
      a_k  <= queued_d[0] ? q_k : prm_k;
    end
    if (load_d[1]) begin
      a_c <= queued_d[1] ? q_c : prm_c;
      a_r <= queued_d[1] ? q_r : prm_r;
    end
    if (load_d[2]) begin
      a_bias <= queued_d[2] ? q_bias : prm_bias;
    end
  end

  always @(posedge clk) begin
    if (a_done_d[0]) begin
      b_p1 <= a_p1;
      b_p2 <= a_p2;
      b_k  <= a_k;
    end
    if (a_done_d[1]) begin
      b_c <= a_c;
      b_r <= a_r;
    end
    if (a_done_d[2]) begin
      b_bias <= a_bias;
    end
  end

  always @(posedge clk) begin
    if (b_done_d[0]) begin
      c_p1 <= b_p1;
      c_p2 <= b_p2;
      c_k  <= b_k;
    end
    if (b_done_d[1]) begin
      c_c <= b_c;
      c_r <= b_r;
    end
    if (b_done_d[2]) begin
      c_bias <= b_bias;
    end
  end

endmodule
