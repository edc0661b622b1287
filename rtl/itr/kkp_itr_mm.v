// ============================================================================
// kkp_itr_mm.v : Mueller-Muller, gain and baseline errors
// ============================================================================

module kkp_itr_mm #(
    parameter integer LANES = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                disarm,
    input  wire                hold,
    input  wire [         3:0] acq_len,
    input  wire [         3:0] ld_cnt,
    input  wire [ LANES*8-1:0] ld_smp,
    input  wire [   LANES-1:0] ld_dec,
    input  wire [ LANES*8-1:0] ld_ideal,
    input  wire [LANES*48-1:0] ld_yg,
    input  wire [   LANES-1:0] ld_era,
    input  wire                ld_sof,
    output reg  [        23:0] e_mm,
    output reg  [        11:0] gerr,
    output reg  [        11:0] berr,
    output wire                acq_over
);

  localparam integer IDX_W = 10;
  localparam [IDX_W-1:0] HOLD = 10'd136;
  localparam [IDX_W-1:0] IDX_MAX = {IDX_W{1'b1}};

  integer             l;
  integer             j;

  // --------------------------------------------------------------------------
  // Arming and baud index
  // --------------------------------------------------------------------------
  reg                 armed;
  reg     [IDX_W-1:0] bidx;

  wire                live = ld_sof | armed;
  wire    [IDX_W-1:0] idx0 = ld_sof ? {IDX_W{1'b0}} : bidx;
  wire    [  IDX_W:0] idx_end = {1'b0, idx0} + {{(IDX_W - 3) {1'b0}}, ld_cnt};
  wire    [  IDX_W:0] acq_end = {1'b0, HOLD} + {2'd0, acq_len, 5'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      bidx  <= {IDX_W{1'b0}};
    end else begin
      if (disarm) armed <= 1'b0;
      else if (ld_sof) armed <= 1'b1;
      bidx <= idx_end[IDX_W] ? IDX_MAX : idx_end[IDX_W-1:0];
    end
  end

  // End of the acquisition gains, counted on the bauds after the cycle
  assign acq_over = live && (idx_end >= acq_end);

  // --------------------------------------------------------------------------
  // Baud history of earlier cycles
  // --------------------------------------------------------------------------
  // Index 3 of the decisions, and index 1 of products and flags, is lane 0.
  reg  [             2:0] h_dec;
  reg  [            47:0] h_yg;
  reg                     h_era;
  wire [       LANES+2:0] dec_x = {ld_dec, h_dec};
  wire [(LANES+1)*48-1:0] yg_x = {ld_yg, h_yg};
  wire [         LANES:0] era_x = {ld_era, h_era};
  reg  [             2:0] dec_last;
  reg  [            47:0] yg_last;
  reg                     era_last;

  always @(*) begin
    dec_last = h_dec;
    yg_last  = h_yg;
    era_last = h_era;
    for (l = 1; l <= LANES; l = l + 1) begin
      if (ld_cnt == l[3:0]) begin
        dec_last = dec_x[l+:3];
        yg_last  = yg_x[l*48+:48];
        era_last = era_x[l];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_dec <= 3'd0;
      h_yg  <= 48'd0;
      h_era <= 1'b1;
    end else begin
      h_dec <= dec_last;
      h_yg  <= yg_last;
      h_era <= era_last;
    end
  end

  // --------------------------------------------------------------------------
  // Terms of the taken bauds
  // --------------------------------------------------------------------------
  localparam integer TERMS = LANES * 6;

  reg signed [     23:0] e_sum;
  reg signed [     13:0] g_sum;
  reg signed [     13:0] b_sum;
  reg signed [     13:0] diff;
  reg signed [      7:0] ideal;
  reg        [  IDX_W:0] idx_l;
  reg                    use_z;
  reg        [LANES-1:0] take;
  reg                    neg;
  reg        [     23:0] yg_t;
  reg        [     23:0] term  [0:TERMS];
  reg        [      6:0] n_neg;
  integer                k;
  integer                w;

  // MM sum: one adder tree over the terms, each negated as its complement
  // plus one, with the ones counted in one more term
  always @(*) begin
    n_neg = 7'd0;
    for (l = 0; l < LANES; l = l + 1) begin
      use_z = take[l] && !era_x[l];
      for (j = 0; j < 3; j = j + 1) begin
        // a(m-1-j) sits at dec_x[l+2-j] and a(m-j) at dec_x[l+3-j]
        yg_t = {{8{yg_x[(l+1)*48+j*16+15]}}, yg_x[(l+1)*48+j*16+:16]};
        neg = use_z && !dec_x[l+2-j];
        term[l*6+j*2] = (yg_t ^ {24{neg}}) & {24{use_z}};
        n_neg = n_neg + {6'd0, neg};
        yg_t = {{8{yg_x[l*48+j*16+15]}}, yg_x[l*48+j*16+:16]};
        neg = use_z && dec_x[l+3-j];
        term[l*6+j*2+1] = (yg_t ^ {24{neg}}) & {24{use_z}};
        n_neg = n_neg + {6'd0, neg};
      end
    end
    term[TERMS] = {17'd0, n_neg};
    for (w = TERMS + 1; w > 1; w = (w + 1) / 2) begin
      for (k = 0; k < w / 2; k = k + 1) begin
        term[k] = term[2*k] + term[2*k+1];
      end
      if (w % 2 == 1) term[w/2] = term[w-1];
    end
    e_sum = $signed(term[0]);
  end

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      idx_l   = {1'b0, idx0} + l[IDX_W:0];
      take[l] = live && (l[3:0] < ld_cnt) && (idx_l >= {1'b0, HOLD}) && !ld_era[l];
    end
  end

  always @(*) begin
    g_sum = 14'sd0;
    b_sum = 14'sd0;
    for (k = 0; k < LANES; k = k + 1) begin
      ideal = $signed(ld_ideal[k*8+:8]);
      diff  = $signed({{6{ld_smp[k*8+7]}}, ld_smp[k*8+:8]}) - $signed({{6{ideal[7]}}, ideal});
      if (take[k]) begin
        b_sum = b_sum + diff;
        if (ideal > 8'sd0) g_sum = g_sum + diff;
        else if (ideal < 8'sd0) g_sum = g_sum - diff;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_mm <= 24'd0;
      gerr <= 12'd0;
      berr <= 12'd0;
    end else begin
      e_mm <= $unsigned(e_sum);
      // The last fragment's tail does not move the next fragment's gain
      if (hold) gerr <= 12'd0;
      else if (g_sum > 14'sd2047) gerr <= 12'h7FF;
      else if (g_sum < -14'sd2048) gerr <= 12'h800;
      else gerr <= $unsigned(g_sum[11:0]);
      if (hold) berr <= 12'd0;
      else if (b_sum > 14'sd2047) berr <= 12'h7FF;
      else if (b_sum < -14'sd2048) berr <= 12'h800;
      else berr <= $unsigned(b_sum[11:0]);
    end
  end

endmodule
