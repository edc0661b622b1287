// ============================================================================
// kkp_itr_div.v : sequential reciprocal of the NCO step
// ============================================================================

module kkp_itr_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [23:0] step,
    output reg  [23:0] ratio,
    output reg         ratio_ok
);

  localparam [23:0] REM_START = 24'h40_0000;

  reg  [23:0] step_q;
  reg  [23:0] remain;
  reg  [22:0] quotient;
  reg  [ 4:0] count;
  reg         busy;

  wire [24:0] doubled = {remain, 1'b0};
  wire        fits = doubled >= {1'b0, step_q};
  wire [23:0] less = doubled[23:0] - step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= 24'd0;
      remain   <= 24'd0;
      quotient <= 23'd0;
      count    <= 5'd0;
      busy     <= 1'b0;
      ratio    <= 24'd0;
      ratio_ok <= 1'b0;
    end else if (step != step_q) begin
      step_q   <= step;
      remain   <= REM_START;
      quotient <= 23'd0;
      count    <= 5'd24;
      busy     <= 1'b1;
      ratio_ok <= 1'b0;
    end else if (busy) begin
      // The remainder stays below the step, which is below 2^24
      remain   <= fits ? less : doubled[23:0];
      quotient <= {quotient[21:0], fits};
      count    <= count - 5'd1;
      if (count == 5'd1) begin
        busy     <= 1'b0;
        ratio    <= {quotient, fits};
        ratio_ok <= 1'b1;
      end
    end
  end

endmodule
