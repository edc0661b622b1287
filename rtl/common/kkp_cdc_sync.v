// ============================================================================
// kkp_cdc_sync.v : multi-flop level synchronizer
// ============================================================================

module kkp_cdc_sync #(
    parameter integer             WIDTH     = 1,
    parameter integer             STAGES    = 2,
    parameter         [WIDTH-1:0] RESET_VAL = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // Each bit is synchronized on its own. A bus is safe only when its bits
  // change one at a time (Gray code) or are qualified by a synchronized flag.
  reg [WIDTH-1:0] stage_q[0:STAGES-1];

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < STAGES; i = i + 1) begin
        stage_q[i] <= RESET_VAL;
      end
    end else begin
      stage_q[0] <= d;
      for (i = 1; i < STAGES; i = i + 1) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q = stage_q[STAGES-1];

endmodule
