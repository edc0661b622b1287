// ============================================================================
// kkp_fe_ta.v : thermal-asperity detector with guard extension
// ============================================================================

module kkp_fe_ta #(
    parameter integer LANES  = 8,
    parameter integer SIDE_W = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [LANES*8-1:0] r_smp,
    input  wire [ SIDE_W-1:0] r_side,
    input  wire [       10:0] ta_thr,
    input  wire [        8:0] ta_span,
    output reg  [LANES*8-1:0] a_smp,
    output reg  [ SIDE_W-1:0] a_side,
    output reg  [  LANES-1:0] a_ext
);

  localparam integer HIST = 7;
  localparam integer SUM_W = 11;
  localparam integer REM_W = 10;
  localparam [REM_W-1:0] BLOCK = LANES[REM_W-1:0];

  integer                      l;
  integer                      k;
  integer                      j;

  // --------------------------------------------------------------------------
  // History of the last seven samples
  // --------------------------------------------------------------------------
  reg     [        HIST*8-1:0] hist;
  wire    [(HIST+LANES)*8-1:0] cat = {r_smp, hist};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist <= {HIST * 8{1'b0}};
    end else begin
      hist <= cat[(HIST+LANES)*8-1-:HIST*8];
    end
  end

  // --------------------------------------------------------------------------
  // T1: magnitude of the moving sum of eight samples
  // --------------------------------------------------------------------------
  reg        [LANES*SUM_W-1:0] lp;
  reg        [LANES*SUM_W-1:0] lp_t1;
  reg        [    LANES*8-1:0] smp_t1;
  reg signed [      SUM_W-1:0] sum;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      sum = {SUM_W{1'b0}};
      for (k = 0; k < 8; k = k + 1) begin
        sum = sum + $signed({{(SUM_W - 8) {cat[(HIST+l-k)*8+7]}}, cat[(HIST+l-k)*8+:8]});
      end
      lp[l*SUM_W+:SUM_W] = sum[SUM_W-1] ? $unsigned(-sum) : $unsigned(sum);
    end
  end

  always @(posedge clk) begin
    lp_t1  <= lp;
    smp_t1 <= r_smp;
  end

  // --------------------------------------------------------------------------
  // T2: threshold
  // --------------------------------------------------------------------------
  reg [  LANES-1:0] hit;
  reg [  LANES-1:0] hit_t2;
  reg [LANES*8-1:0] smp_t2;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      hit[l] = (ta_thr != 11'd0) && (lp_t1[l*SUM_W+:SUM_W] > ta_thr);
    end
  end

  always @(posedge clk) begin
    hit_t2 <= hit;
    smp_t2 <= smp_t1;
  end

  // --------------------------------------------------------------------------
  // A: every hit flags the span samples after it
  // --------------------------------------------------------------------------
  reg  [REM_W-1:0] remain;
  reg  [LANES-1:0] ext;
  reg  [REM_W-1:0] remain_next;
  reg  [REM_W-1:0] rest;
  reg  [REM_W-1:0] top;
  reg              any;
  reg  [  REM_W:0] reach;
  wire [REM_W-1:0] span = {1'b0, ta_span};
  // span + 1 - BLOCK, signed
  wire [  REM_W:0] span_b = {2'b00, ta_span} + {{REM_W{1'b0}}, 1'b1} - {1'b0, BLOCK};

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      ext[l] = (remain > l[REM_W-1:0]);
      for (j = 0; j <= l; j = j + 1) begin
        if (hit_t2[j] && ((l[REM_W-1:0] - j[REM_W-1:0]) <= span)) ext[l] = 1'b1;
      end
    end
    // The highest hit reaches furthest
    any = 1'b0;
    top = {REM_W{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      if (hit_t2[j]) begin
        any = 1'b1;
        top = j[REM_W-1:0];
      end
    end
    reach = span_b + {1'b0, top};
    rest = (remain > BLOCK) ? remain - BLOCK : {REM_W{1'b0}};
    remain_next = rest;
    if (any && !reach[REM_W] && reach[REM_W-1:0] > rest) remain_next = reach[REM_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain <= {REM_W{1'b0}};
    end else begin
      remain <= remain_next;
    end
  end

  always @(posedge clk) begin
    a_ext <= ext;
    a_smp <= smp_t2;
  end

  // --------------------------------------------------------------------------
  // Markers beside the samples
  // --------------------------------------------------------------------------
  reg [SIDE_W-1:0] side_t1;
  reg [SIDE_W-1:0] side_t2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_t1 <= {SIDE_W{1'b0}};
      side_t2 <= {SIDE_W{1'b0}};
      a_side  <= {SIDE_W{1'b0}};
    end else begin
      side_t1 <= r_side;
      side_t2 <= side_t1;
      a_side  <= side_t2;
    end
  end

endmodule
