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
    input wire [        15:0] win_start,
    input wire [        15:0] win_end,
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
  // Samples in the peak window, from the first crossing on
  localparam integer SPAN = 8;
  localparam integer LEAVES = 2 * LANES;
  localparam integer NODES = 2 * LEAVES;
  localparam integer THIRD_LAST = (2 * LANES - SPAN >= 0 && 2 * LANES - SPAN < LANES) ?
      2 * LANES - SPAN : 0;

  // Crossing lane past which a sample of the second or third row leaves the
  // window; indices out of range are never used.
  function automatic integer second_index(input integer lane_in);
    second_index = (LANES + lane_in - SPAN >= 0) ? LANES + lane_in - SPAN : 0;
  endfunction

  function automatic integer third_index(input integer lane_in);
    third_index = (2 * LANES + lane_in - SPAN >= 0 && 2 * LANES + lane_in - SPAN < LANES) ?
        2 * LANES + lane_in - SPAN : 0;
  endfunction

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

  // Sample indices before the wedge start are negative and never in the window
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      index = c2_base + lane[IW-1:0];
      ge_next[lane] = ($signed(c2_corr[lane*CW+:CW]) >= $signed({2'b00, threshold}));
      win_next[lane] = !index[IW-1] && (index >= win_start) && (index <= win_end);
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
      c3_reach <= !start && !c2_base[IW-1] && (c2_base + LAST_LANE >= win_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage M: largest correlation after the first crossing
  // ---------------------------------------------------------------------------
  // The window holds the first crossing and the SPAN - 1 samples after it, so
  // it reaches into the row in C2 and, with four lanes, into the row after
  // that. A window that needs a third row is finished one cycle later.
  reg     [    LANES-1:0] crossing;
  reg     [    LANES-1:0] therm;
  reg     [    LANES-1:0] therm_q;
  reg                     pend_q;
  reg                     pend_need;
  reg     [   LEAVES-1:0] leaf_vld;
  reg     [LEAVES*CW-1:0] leaf_val;
  reg     [LEAVES*IW-1:0] leaf_pos;
  reg     [    NODES-1:0] node_vld;
  reg     [ NODES*CW-1:0] node_val;
  reg     [ NODES*IW-1:0] node_pos;
  reg                     right_wins;
  reg                     m_found;
  reg                     m_reach;
  reg     [       CW-1:0] m_val;
  reg     [       IW-1:0] m_pos;
  integer                 node;

  always @(*) begin
    crossing = c3_win & c3_ge;
    therm[0] = crossing[0];
    for (lane = 1; lane < LANES; lane = lane + 1) begin
      therm[lane] = therm[lane-1] || crossing[lane];
    end
    pend_need = (2 * LANES - SPAN >= 0) && (2 * LANES - SPAN < LANES)
                && !pend_q && therm[LANES-1] && !therm[THIRD_LAST];
  end

  // Leaves in sample order: the crossing row, then the row in C2. While a
  // window is pending, leaf 0 carries its best sample so far.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      leaf_val[lane*CW+:CW] = c3_corr[lane*CW+:CW];
      leaf_pos[lane*IW+:IW] = c3_base + lane[IW-1:0];
      leaf_vld[lane] = !pend_q && therm[lane];
      leaf_val[(LANES+lane)*CW+:CW] = c2_corr[lane*CW+:CW];
      leaf_pos[(LANES+lane)*IW+:IW] = c2_base + lane[IW-1:0];
      if (pend_q) begin
        leaf_vld[LANES+lane] = (2 * LANES + lane < SPAN) || !therm_q[third_index(lane)];
      end else begin
        leaf_vld[LANES+lane] = therm[LANES-1] &&
            ((LANES + lane < SPAN) || !therm[second_index(lane)]);
      end
    end
    if (pend_q) begin
      leaf_vld[0]     = 1'b1;
      leaf_val[0+:CW] = m_val;
      leaf_pos[0+:IW] = m_pos;
    end
  end

  // Maximum tree, node i over nodes 2i and 2i + 1 with the leaves from LEAVES
  // up, so that the earlier sample wins a tie.
  always @(*) begin
    node_vld = {NODES{1'b0}};
    node_val = {(NODES * CW) {1'b0}};
    node_pos = {(NODES * IW) {1'b0}};
    for (node = 0; node < LEAVES; node = node + 1) begin
      node_vld[LEAVES+node]          = leaf_vld[node];
      node_val[(LEAVES+node)*CW+:CW] = leaf_val[node*CW+:CW];
      node_pos[(LEAVES+node)*IW+:IW] = leaf_pos[node*IW+:IW];
    end
    for (node = LEAVES - 1; node >= 1; node = node - 1) begin
      right_wins = node_vld[2*node+1] &&
          (!node_vld[2*node] ||
           ($signed(node_val[(2*node+1)*CW+:CW]) > $signed(node_val[(2*node)*CW+:CW])));
      node_vld[node] = node_vld[2*node] || node_vld[2*node+1];
      node_val[node*CW+:CW] = right_wins ? node_val[(2*node+1)*CW+:CW] : node_val[(2*node)*CW+:CW];
      node_pos[node*IW+:IW] = right_wins ? node_pos[(2*node+1)*IW+:IW] : node_pos[(2*node)*IW+:IW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_found <= 1'b0;
      m_reach <= 1'b0;
      m_val   <= {CW{1'b0}};
      m_pos   <= {IW{1'b0}};
      pend_q  <= 1'b0;
      therm_q <= {LANES{1'b0}};
    end else if (start) begin
      m_found <= 1'b0;
      m_reach <= 1'b0;
      pend_q  <= 1'b0;
    end else begin
      m_found <= node_vld[1] && !pend_need;
      m_reach <= c3_reach;
      pend_q  <= pend_need;
      therm_q <= therm;
      if (node_vld[1]) begin
        m_val <= node_val[1*CW+:CW];
        m_pos <= node_pos[1*IW+:IW];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always @(*) begin
    found    = searching && m_found;
    missing  = searching && !m_found && !pend_q && m_reach;
    position = m_pos;
  end

endmodule
