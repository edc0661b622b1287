// ============================================================================
// kkp_servo_dft.v : servo burst single-bin DFTs
// ============================================================================

module kkp_servo_dft #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [LANES*10-1:0] g_z,
    input wire [        15:0] d_base,
    input wire                start,
    input wire                load,
    input wire [        15:0] position,
    input wire [        11:0] burst_offset,
    input wire [         7:0] burst_length,
    input wire [         8:0] burst_spacing,
    input wire [         1:0] period,

    output reg               acc_done,
    output reg        [ 1:0] acc_burst,
    output reg signed [24:0] acc_i,
    output reg signed [24:0] acc_q
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer ZW = 10;
  localparam integer IW = 16;
  localparam integer MW = 5;
  localparam integer CFW = 8;
  localparam integer PRW = 17;
  localparam integer SUMW = 20;
  localparam integer ACCW = 25;
  localparam [1:0] LAST_BURST = 2'd3;

  integer lane;

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------
  function signed [CFW-1:0] cosine;
    input [MW-1:0] m;
    reg [4:0] quarter;
    reg signed [CFW-1:0] magnitude;
    begin
      quarter = m[3] ? (5'd16 - {1'b0, m[3:0]}) : {1'b0, m[3:0]};
      case (quarter)
        5'd0: magnitude = 8'sd127;
        5'd1: magnitude = 8'sd125;
        5'd2: magnitude = 8'sd117;
        5'd3: magnitude = 8'sd106;
        5'd4: magnitude = 8'sd90;
        5'd5: magnitude = 8'sd71;
        5'd6: magnitude = 8'sd49;
        5'd7: magnitude = 8'sd25;
        default: magnitude = 8'sd0;
      endcase
      // cs[16 - m] = -cs[m] and cs[32 - m] = cs[m]
      cosine = (m[4] ^ m[3]) ? -magnitude : magnitude;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Burst windows, aligned with stage G
  // ---------------------------------------------------------------------------
  reg                 enable_q;
  reg  [      IW-1:0] burst_start_q;
  reg  [         1:0] burst_q;
  reg  [      IW-1:0] offset;
  reg  [   LANES-1:0] in_next;
  reg  [LANES*MW-1:0] phase_next;
  reg                 first_next;
  reg                 last_next;
  wire [      IW-1:0] length_x;
  wire [      IW-1:0] last_offset;

  assign length_x    = {{(IW - 8) {1'b0}}, burst_length};
  assign last_offset = length_x - 1'b1;

  always @(*) begin
    first_next = 1'b0;
    last_next  = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      offset = d_base + lane[IW-1:0] - burst_start_q;
      in_next[lane] = enable_q && !offset[IW-1] && (offset < length_x);
      case (period)
        2'd0: phase_next[lane*MW+:MW] = {offset[2:0], 2'b00};
        2'd1: phase_next[lane*MW+:MW] = {offset[3:0], 1'b0};
        default: phase_next[lane*MW+:MW] = offset[4:0];
      endcase
      if (enable_q && (offset == {IW{1'b0}})) begin
        first_next = 1'b1;
      end
      if (enable_q && (offset == last_offset)) begin
        last_next = 1'b1;
      end
    end
  end

  // A burst ends in a row of its own because the gap is at least eight samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      burst_start_q <= {IW{1'b0}};
      burst_q       <= 2'd0;
    end else if (start) begin
      enable_q <= 1'b0;
      burst_q  <= 2'd0;
    end else if (load) begin
      enable_q      <= 1'b1;
      burst_start_q <= position + {4'd0, burst_offset};
      burst_q       <= 2'd0;
    end else if (last_next) begin
      enable_q      <= (burst_q != LAST_BURST);
      burst_start_q <= burst_start_q + {7'd0, burst_spacing};
      burst_q       <= burst_q + 2'd1;
    end
  end

  reg [   LANES-1:0] g_in;
  reg [LANES*MW-1:0] g_phase;
  reg                g_first;
  reg                g_last;
  reg [         1:0] g_burst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_in    <= {LANES{1'b0}};
      g_phase <= {LANES * MW{1'b0}};
      g_first <= 1'b0;
      g_last  <= 1'b0;
      g_burst <= 2'd0;
    end else begin
      g_in    <= in_next;
      g_phase <= phase_next;
      g_first <= first_next;
      g_last  <= last_next;
      g_burst <= burst_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage P: products
  // ---------------------------------------------------------------------------
  reg signed [      PRW-1:0] prod_c     [0:LANES-1];
  reg signed [      PRW-1:0] prod_s     [0:LANES-1];
  reg        [LANES*PRW-1:0] p_cos;
  reg        [LANES*PRW-1:0] p_sin;
  reg                        p_first;
  reg                        p_last;
  reg        [          1:0] p_burst;
  reg        [       MW-1:0] sine_phase;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sine_phase   = g_phase[lane*MW+:MW] + 5'd24;
      prod_c[lane] = $signed(g_z[lane*ZW+:ZW]) * cosine(g_phase[lane*MW+:MW]);
      prod_s[lane] = $signed(g_z[lane*ZW+:ZW]) * cosine(sine_phase);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_cos   <= {LANES * PRW{1'b0}};
      p_sin   <= {LANES * PRW{1'b0}};
      p_first <= 1'b0;
      p_last  <= 1'b0;
      p_burst <= 2'd0;
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        p_cos[lane*PRW+:PRW] <= g_in[lane] ? prod_c[lane] : {PRW{1'b0}};
        p_sin[lane*PRW+:PRW] <= g_in[lane] ? prod_s[lane] : {PRW{1'b0}};
      end
      p_first <= g_first;
      p_last  <= g_last;
      p_burst <= g_burst;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A1: lane sums
  // ---------------------------------------------------------------------------
  reg signed [SUMW-1:0] sum_c;
  reg signed [SUMW-1:0] sum_s;
  reg signed [SUMW-1:0] a1_cos;
  reg signed [SUMW-1:0] a1_sin;
  reg                   a1_first;
  reg                   a1_last;
  reg        [     1:0] a1_burst;

  always @(*) begin
    sum_c = {SUMW{1'b0}};
    sum_s = {SUMW{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sum_c = sum_c + {{(SUMW - PRW) {p_cos[lane*PRW+PRW-1]}}, p_cos[lane*PRW+:PRW]};
      sum_s = sum_s + {{(SUMW - PRW) {p_sin[lane*PRW+PRW-1]}}, p_sin[lane*PRW+:PRW]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_cos   <= {SUMW{1'b0}};
      a1_sin   <= {SUMW{1'b0}};
      a1_first <= 1'b0;
      a1_last  <= 1'b0;
      a1_burst <= 2'd0;
    end else begin
      a1_cos   <= sum_c;
      a1_sin   <= sum_s;
      a1_first <= p_first;
      a1_last  <= p_last;
      a1_burst <= p_burst;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A2: accumulation
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i     <= {ACCW{1'b0}};
      acc_q     <= {ACCW{1'b0}};
      acc_done  <= 1'b0;
      acc_burst <= 2'd0;
    end else begin
      acc_i     <= (a1_first ? {ACCW{1'b0}} : acc_i) + {{(ACCW - SUMW) {a1_cos[SUMW-1]}}, a1_cos};
      acc_q     <= (a1_first ? {ACCW{1'b0}} : acc_q) + {{(ACCW - SUMW) {a1_sin[SUMW-1]}}, a1_sin};
      acc_done  <= a1_last;
      acc_burst <= a1_burst;
    end
  end

endmodule
