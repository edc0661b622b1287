// ============================================================================
// kkp_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

module kkp_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  /* verilator lint_off SYNCASYNCNET */  // the last stage is the downstream asynchronous reset by design
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = sync_q[STAGES-1];

endmodule
