// ============================================================================
// kkp_servo_div.v : pipelined restoring divider for the PES
// ============================================================================

module kkp_servo_div #(
    parameter integer TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             in_vld,
    input wire [     39:0] in_dividend,
    input wire [     28:0] in_divisor,
    input wire [TAG_W-1:0] in_tag,

    output wire             out_vld,
    output wire [     12:0] out_quotient,
    output wire [TAG_W-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer QW = 13;
  localparam integer DVW = 29;
  localparam integer RW = DVW + 1;
  localparam integer NW = 40;

  integer             stage;

  // ---------------------------------------------------------------------------
  // One quotient bit per stage, most significant first
  // ---------------------------------------------------------------------------
  // The dividend's upper part is below the divisor, so the quotient fits in
  // QW bits and no stage can overflow.
  reg     [  DVW-1:0] rem_q    [  0:QW];
  reg     [   QW-1:0] low_q    [  0:QW];
  reg     [  DVW-1:0] divisor_q[  0:QW];
  reg     [   QW-1:0] quot_q   [  0:QW];
  reg     [TAG_W-1:0] tag_q    [  0:QW];
  reg                 vld_q    [  0:QW];
  reg     [   RW-1:0] trial    [0:QW-1];

  always @(*) begin
    for (stage = 0; stage < QW; stage = stage + 1) begin
      trial[stage] = {rem_q[stage], low_q[stage][QW-1]};
    end
  end

  // Stage 0 takes the operands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q[0]     <= {DVW{1'b0}};
      low_q[0]     <= {QW{1'b0}};
      divisor_q[0] <= {DVW{1'b0}};
      quot_q[0]    <= {QW{1'b0}};
      tag_q[0]     <= {TAG_W{1'b0}};
      vld_q[0]     <= 1'b0;
    end else begin
      rem_q[0]     <= {{(DVW - NW + QW) {1'b0}}, in_dividend[NW-1:QW]};
      low_q[0]     <= in_dividend[QW-1:0];
      divisor_q[0] <= in_divisor;
      quot_q[0]    <= {QW{1'b0}};
      tag_q[0]     <= in_tag;
      vld_q[0]     <= in_vld;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= QW; stage = stage + 1) begin
        rem_q[stage]     <= {DVW{1'b0}};
        low_q[stage]     <= {QW{1'b0}};
        divisor_q[stage] <= {DVW{1'b0}};
        quot_q[stage]    <= {QW{1'b0}};
        tag_q[stage]     <= {TAG_W{1'b0}};
        vld_q[stage]     <= 1'b0;
      end
    end else begin
      for (stage = 0; stage < QW; stage = stage + 1) begin
        if (trial[stage] >= {1'b0, divisor_q[stage]}) begin
          rem_q[stage+1]  <= trial[stage][DVW-1:0] - divisor_q[stage];
          quot_q[stage+1] <= {quot_q[stage][QW-2:0], 1'b1};
        end else begin
          rem_q[stage+1]  <= trial[stage][DVW-1:0];
          quot_q[stage+1] <= {quot_q[stage][QW-2:0], 1'b0};
        end
        low_q[stage+1]     <= {low_q[stage][QW-2:0], 1'b0};
        divisor_q[stage+1] <= divisor_q[stage];
        tag_q[stage+1]     <= tag_q[stage];
        vld_q[stage+1]     <= vld_q[stage];
      end
    end
  end

  assign out_vld      = vld_q[QW];
  assign out_quotient = quot_q[QW];
  assign out_tag      = tag_q[QW];

endmodule
