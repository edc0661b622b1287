// ============================================================================
// kkp_servo_mark.v : servo address mark search in a window
// ============================================================================

module kkp_servo_mark #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [LANES*18-1:0] c2_corr,
    input wire [        15:0] c2_base,
    input wire [        11:0] win_start,
    input wire [        11:0] win_end,
    input wire [        15:0] threshold,
    input wire                start,
    input wire                searching,

    output reg        found,
    output reg        missing,
    output reg [15:0] position
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer CW = 18;
  localparam integer IW = 16;
  localparam integer LAST_LANE_I = LANES - 1;
  localparam [IW-1:0] LAST_LANE = LAST_LANE_I[IW-1:0];

  integer                lane;

  // ---------------------------------------------------------------------------
  // Stage C3: threshold and window
  // ---------------------------------------------------------------------------
  reg     [LANES*CW-1:0] c3_corr;
  reg     [   LANES-1:0] c3_ge;
  reg     [   LANES-1:0] c3_win;
  reg     [      IW-1:0] c3_base;
  reg                    c3_reach;
  reg     [   LANES-1:0] ge_next;
  reg     [   LANES-1:0] win_next;
  reg     [      IW-1:0] index;
  wire    [      IW-1:0] win_start_x;
  wire    [      IW-1:0] win_end_x;

  assign win_start_x = {{(IW - 12) {1'b0}}, win_start};
  assign win_end_x   = {{(IW - 12) {1'b0}}, win_end};

  // Sample indices before the wedge start are negative and never in the window
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      index = c2_base + lane[IW-1:0];
      ge_next[lane] = ($signed(c2_corr[lane*CW+:CW]) >= $signed({2'b00, threshold}));
      win_next[lane] = !index[IW-1] && (index >= win_start_x) && (index <= win_end_x);
    end
  end

  // Rows still in flight from the previous wedge are dropped at the start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_corr  <= {LANES * CW{1'b0}};
      c3_ge    <= {LANES{1'b0}};
      c3_win   <= {LANES{1'b0}};
      c3_base  <= {IW{1'b0}};
      c3_reach <= 1'b0;
    end else begin
      c3_corr  <= c2_corr;
      c3_ge    <= ge_next;
      c3_win   <= start ? {LANES{1'b0}} : win_next;
      c3_base  <= c2_base;
      c3_reach <= !start && !c2_base[IW-1] && (c2_base + LAST_LANE >= win_end_x);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage M: local maximum
  // ---------------------------------------------------------------------------
  // The last lane compares with lane 0 of the next row, which is in stage C2.
  reg [LANES-1:0] m_cand;
  reg [   IW-1:0] m_base;
  reg             m_reach;
  reg [LANES-1:0] cand_next;
  reg [   CW-1:0] successor;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane == LANES - 1) begin
        successor = c2_corr[0+:CW];
      end else begin
        successor = c3_corr[(lane+1)*CW+:CW];
      end
      cand_next[lane] = c3_win[lane] && c3_ge[lane] &&
          ($signed(c3_corr[lane*CW+:CW]) >= $signed(successor));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_cand  <= {LANES{1'b0}};
      m_base  <= {IW{1'b0}};
      m_reach <= 1'b0;
    end else begin
      m_cand  <= start ? {LANES{1'b0}} : cand_next;
      m_base  <= c3_base;
      m_reach <= !start && c3_reach;
    end
  end

  // ---------------------------------------------------------------------------
  // First candidate
  // ---------------------------------------------------------------------------
  reg [IW-1:0] first_lane;

  always @(*) begin
    first_lane = {IW{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (m_cand[lane]) begin
        first_lane = lane[IW-1:0];
      end
    end
    found    = searching && (m_cand != {LANES{1'b0}});
    missing  = searching && (m_cand == {LANES{1'b0}}) && m_reach;
    position = m_base + first_lane;
  end

endmodule
