// ============================================================================
// kkp_itr_cordic.v : vectoring CORDIC for window magnitude and angle
// ============================================================================

module kkp_itr_cordic #(
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_vld,
    input  wire [TAG_W-1:0] in_tag,
    input  wire [     20:0] in_i,
    input  wire [     20:0] in_q,
    output wire             out_vld,
    output wire [TAG_W-1:0] out_tag,
    output wire [     22:0] out_mag,
    output wire [     15:0] out_ang
);

  localparam integer ITERS = 14;
  localparam integer STAGES = ITERS / 2;
  localparam [16*ITERS-1:0] ATAN = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  integer                 s;
  integer                 r;

  reg signed  [     22:0] x_q                                     [0:STAGES];
  reg signed  [     22:0] y_q                                     [0:STAGES];
  reg         [     15:0] a_q                                     [0:STAGES];
  reg         [TAG_W-1:0] tag_q                                   [0:STAGES];
  reg         [ STAGES:0] vld_q;

  // --------------------------------------------------------------------------
  // Pre-rotation into the right half-plane
  // --------------------------------------------------------------------------
  wire signed [     22:0] in_i_w = $signed({{2{in_i[20]}}, in_i});
  wire signed [     22:0] in_q_w = $signed({{2{in_q[20]}}, in_q});

  always @(posedge clk) begin
    x_q[0]   <= in_i_w[22] ? -in_i_w : in_i_w;
    y_q[0]   <= in_i_w[22] ? -in_q_w : in_q_w;
    a_q[0]   <= in_i_w[22] ? 16'h8000 : 16'h0000;
    tag_q[0] <= in_tag;
  end

  // --------------------------------------------------------------------------
  // Two micro-rotations per stage
  // --------------------------------------------------------------------------
  reg signed [22:0] x_w   [0:STAGES-1];
  reg signed [22:0] y_w   [0:STAGES-1];
  reg        [15:0] a_w   [0:STAGES-1];
  reg signed [22:0] x_old;
  reg        [ 4:0] shift;

  always @(*) begin
    for (s = 0; s < STAGES; s = s + 1) begin
      x_w[s] = x_q[s];
      y_w[s] = y_q[s];
      a_w[s] = a_q[s];
      for (r = 0; r < 2; r = r + 1) begin
        shift = {s[3:0], 1'b0} + r[4:0];
        x_old = x_w[s];
        if (!y_w[s][22]) begin
          x_w[s] = x_w[s] + (y_w[s] >>> shift);
          y_w[s] = y_w[s] - (x_old >>> shift);
          a_w[s] = a_w[s] + ATAN[16*shift+:16];
        end else begin
          x_w[s] = x_w[s] - (y_w[s] >>> shift);
          y_w[s] = y_w[s] + (x_old >>> shift);
          a_w[s] = a_w[s] - ATAN[16*shift+:16];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < STAGES; s = s + 1) begin
      x_q[s+1]   <= x_w[s];
      y_q[s+1]   <= y_w[s];
      a_q[s+1]   <= a_w[s];
      tag_q[s+1] <= tag_q[s];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= {(STAGES + 1) {1'b0}};
    end else begin
      vld_q <= {vld_q[STAGES-1:0], in_vld};
    end
  end

  assign out_vld = vld_q[STAGES];
  assign out_tag = tag_q[STAGES];
  assign out_mag = $unsigned(x_q[STAGES]);
  assign out_ang = a_q[STAGES];

endmodule
