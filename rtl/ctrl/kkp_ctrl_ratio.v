// ============================================================================
// kkp_ctrl_ratio.v : serial ratio of a zone entry's step
// ============================================================================

module kkp_ctrl_ratio (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [23:0] step,
    output reg         done,
    output reg  [23:0] ratio
);

  /* verilator lint_off UNUSEDPARAM */  // shared constant file, only some of it is used here
  `include "kkp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 5;
  localparam [COUNT_W-1:0] BITS = KKP_RATIO_W[COUNT_W-1:0];

  // 2^46 / step with the dividend's top 24 bits already below the step
  localparam [KKP_STEP_W-1:0] REM_START = 24'h40_0000;

  reg  [KKP_STEP_W-1:0] step_q;
  reg  [KKP_STEP_W-1:0] remain_q;
  reg  [   COUNT_W-1:0] count_q;
  reg                   busy_q;

  wire [  KKP_STEP_W:0] doubled = {remain_q, 1'b0};
  wire                  fits = doubled >= {1'b0, step_q};
  wire [KKP_STEP_W-1:0] less = doubled[KKP_STEP_W-1:0] - step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= {KKP_STEP_W{1'b0}};
      remain_q <= {KKP_STEP_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
      busy_q   <= 1'b0;
      done     <= 1'b0;
      ratio    <= {KKP_RATIO_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (start) begin
        step_q   <= step;
        remain_q <= REM_START;
        count_q  <= BITS;
        busy_q   <= 1'b1;
      end else if (busy_q) begin
        // The remainder stays below the step for every legal step
        remain_q <= fits ? less : doubled[KKP_STEP_W-1:0];
        ratio    <= {ratio[KKP_RATIO_W-2:0], fits};
        count_q  <= count_q - 1'b1;
        if (count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

endmodule
