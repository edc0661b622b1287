// ============================================================================
// kkp_servo_cordic.v : burst amplitude by CORDIC vectoring
// ============================================================================

module kkp_servo_cordic (
    input wire clk,
    input wire rst_n,

    input wire        in_vld,
    input wire [ 1:0] in_burst,
    input wire [24:0] in_i,
    input wire [24:0] in_q,

    output wire        out_vld,
    output wire [ 1:0] out_burst,
    output wire [25:0] out_amp
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer INW = 25;
  localparam integer VW = 27;
  localparam integer STEPS = 8;

  integer          step;

  // ---------------------------------------------------------------------------
  // Stage 0: first quadrant
  // ---------------------------------------------------------------------------
  reg     [VW-1:0] x_q    [0:STEPS];
  reg     [VW-1:0] y_q    [0:STEPS];
  reg              vld_q  [0:STEPS];
  reg     [   1:0] burst_q[0:STEPS];
  wire    [VW-1:0] i_ext;
  wire    [VW-1:0] q_ext;

  assign i_ext = {{(VW - INW) {in_i[INW-1]}}, in_i};
  assign q_ext = {{(VW - INW) {in_q[INW-1]}}, in_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q[0]     <= {VW{1'b0}};
      y_q[0]     <= {VW{1'b0}};
      vld_q[0]   <= 1'b0;
      burst_q[0] <= 2'd0;
    end else begin
      x_q[0]     <= in_i[INW-1] ? (~i_ext + 1'b1) : i_ext;
      y_q[0]     <= in_q[INW-1] ? (~q_ext + 1'b1) : q_ext;
      vld_q[0]   <= in_vld;
      burst_q[0] <= in_burst;
    end
  end

  // ---------------------------------------------------------------------------
  // Vectoring steps, one per stage
  // ---------------------------------------------------------------------------
  // The shifts are taken on signed copies so that they stay arithmetic
  reg signed [VW-1:0] x_shift[0:STEPS-1];
  reg signed [VW-1:0] y_shift[0:STEPS-1];

  always @(*) begin
    for (step = 0; step < STEPS; step = step + 1) begin
      x_shift[step] = $signed(x_q[step]) >>> step;
      y_shift[step] = $signed(y_q[step]) >>> step;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (step = 1; step <= STEPS; step = step + 1) begin
        x_q[step]     <= {VW{1'b0}};
        y_q[step]     <= {VW{1'b0}};
        vld_q[step]   <= 1'b0;
        burst_q[step] <= 2'd0;
      end
    end else begin
      for (step = 0; step < STEPS; step = step + 1) begin
        if (!y_q[step][VW-1]) begin
          x_q[step+1] <= x_q[step] + y_shift[step];
          y_q[step+1] <= y_q[step] - x_shift[step];
        end else begin
          x_q[step+1] <= x_q[step] - y_shift[step];
          y_q[step+1] <= y_q[step] + x_shift[step];
        end
        vld_q[step+1]   <= vld_q[step];
        burst_q[step+1] <= burst_q[step];
      end
    end
  end

  assign out_vld   = vld_q[STEPS];
  assign out_burst = burst_q[STEPS];
  assign out_amp   = x_q[STEPS][VW-2:0];

endmodule
