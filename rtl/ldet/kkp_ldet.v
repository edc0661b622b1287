// ============================================================================
// kkp_ldet.v : loop detector, block-parallel windowed Viterbi
// ============================================================================

module kkp_ldet #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    // equalized stream
    input wire [        3:0] eq_cnt,
    input wire [LANES*8-1:0] eq_smp,
    input wire [  LANES-1:0] eq_era,
    input wire               eq_sof,
    input wire               eq_sof_cmd,
    input wire               eq_eof,
    input wire [       23:0] eq_tgt,

    // decision stream
    output reg [         3:0] ld_cnt,
    output reg [ LANES*8-1:0] ld_smp,
    output reg [   LANES-1:0] ld_dec,
    output reg [ LANES*8-1:0] ld_ideal,
    output reg [LANES*48-1:0] ld_yg,
    output reg [   LANES-1:0] ld_era,
    output reg                ld_sof,
    output reg                ld_sof_cmd,
    output reg                ld_eof
);

  `include "kkp_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer YW = KKP_EQ_W;
  localparam integer GW = KKP_TGT_W;
  localparam integer IW = 10;
  localparam integer BMW = 10;
  localparam integer MW = 13;
  localparam integer PW = 16;
  localparam integer WARM = 6;
  localparam integer AHEAD = 5;
  localparam integer SPAN = WARM + 1 + AHEAD;
  localparam integer HIST = SPAN - 1;
  localparam integer WIN = HIST + LANES;
  localparam integer BB = 8 * BMW;

  // ---------------------------------------------------------------------------
  // Sample window: history then this cycle's lanes
  // ---------------------------------------------------------------------------
  reg  [YW-1:0] hist_y[0:HIST-1];
  reg           hist_e[0:HIST-1];
  wire [YW-1:0] win_y [ 0:WIN-1];
  wire          win_e [ 0:WIN-1];

  genvar j, i;
  generate
    for (j = 0; j < WIN; j = j + 1) begin : g_win
      if (j < HIST) begin : g_old
        assign win_y[j] = hist_y[j];
        assign win_e[j] = hist_e[j];
      end else begin : g_new
        assign win_y[j] = eq_smp[(j-HIST)*YW+:YW];
        assign win_e[j] = eq_era[j-HIST];
      end
    end
  endgenerate

  integer hc, hj;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hj = 0; hj < HIST; hj = hj + 1) begin
        hist_y[hj] <= {YW{1'b0}};
        hist_e[hj] <= 1'b0;
      end
    end else begin
      for (hc = 1; hc <= LANES; hc = hc + 1) begin
        if (eq_cnt == hc[3:0]) begin
          for (hj = 0; hj < HIST; hj = hj + 1) begin
            hist_y[hj] <= win_y[hj+hc];
            hist_e[hj] <= win_e[hj+hc];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ideal values and branch metrics
  // ---------------------------------------------------------------------------
  wire signed [GW-1:0] g0 = $signed(eq_tgt[7:0]);
  wire signed [GW-1:0] g1 = $signed(eq_tgt[15:8]);
  wire signed [GW-1:0] g2 = $signed(eq_tgt[23:16]);

  wire signed [IW-1:0] g0_ext = $signed({{(IW - GW) {g0[GW-1]}}, g0});
  wire signed [IW-1:0] g1_ext = $signed({{(IW - GW) {g1[GW-1]}}, g1});
  wire signed [IW-1:0] g2_ext = $signed({{(IW - GW) {g2[GW-1]}}, g2});

  reg signed  [IW-1:0] ideal                                          [0:7];
  reg         [YW-1:0] ideal_sat                                      [0:7];
  integer              b;

  always @(*) begin
    for (b = 0; b < 8; b = b + 1) begin
      ideal[b] = (b[2] ? g0_ext : -g0_ext) + (b[1] ? g1_ext : -g1_ext) + (b[0] ? g2_ext : -g2_ext);
      if (ideal[b] > 127) begin
        ideal_sat[b] = 8'h7F;
      end else if (ideal[b] < -128) begin
        ideal_sat[b] = 8'h80;
      end else begin
        ideal_sat[b] = ideal[b][YW-1:0];
      end
    end
  end

  reg signed [  IW:0] diff;
  reg        [BB-1:0] win_bm[0:WIN-1];
  integer p, q;

  always @(*) begin
    for (p = 0; p < WIN; p = p + 1) begin
      for (q = 0; q < 8; q = q + 1) begin
        diff = $signed({{(IW + 1 - YW) {win_y[p][YW-1]}}, win_y[p]}) -
            $signed({ideal[q][IW-1], ideal[q]});
        if (win_e[p]) begin
          win_bm[p][q*BMW+:BMW] = {BMW{1'b0}};
        end else if (diff[IW]) begin
          win_bm[p][q*BMW+:BMW] = -diff[BMW-1:0];
        end else begin
          win_bm[p][q*BMW+:BMW] = diff[BMW-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-lane windowed decisions
  // ---------------------------------------------------------------------------
  wire [LANES-1:0] lane_dec;

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      wire [SPAN*BB-1:0] lane_bm;
      for (j = 0; j < SPAN; j = j + 1) begin : g_pick
        assign lane_bm[j*BB+:BB] = win_bm[i+j];
      end
      kkp_ldet_lane #(
          .BMW(BMW),
          .MW (MW)
      ) u_lane (
          .clk     (clk),
          .lane_bm (lane_bm),
          .lane_dec(lane_dec[i])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Side values through the pipeline
  // ---------------------------------------------------------------------------
  reg [LANES*YW-1:0] y_s1;
  reg [LANES*YW-1:0] y_s2;
  reg [   LANES-1:0] era_s1;
  reg [   LANES-1:0] era_s2;
  reg [LANES*48-1:0] yg_s1;
  reg [LANES*48-1:0] yg_s2;
  reg [    8*YW-1:0] ideal_s1;
  reg [    8*YW-1:0] ideal_s2;
  reg [         3:0] cnt_s1;
  reg [         3:0] cnt_s2;
  reg [         2:0] mark_s1;
  reg [         2:0] mark_s2;
  integer sl, sj, sb;

  always @(posedge clk) begin
    for (sl = 0; sl < LANES; sl = sl + 1) begin
      y_s1[sl*YW+:YW] <= win_y[sl+WARM];
      era_s1[sl]      <= win_e[sl+WARM];
      for (sj = 0; sj < 3; sj = sj + 1) begin
        yg_s1[(3*sl+sj)*PW+:PW] <= $unsigned(
            $signed(
                {{(PW - YW) {win_y[sl+WARM][YW-1]}}, win_y[sl+WARM]}
            ) * $signed(
                {{(PW - GW) {eq_tgt[sj*GW+GW-1]}}, eq_tgt[sj*GW+:GW]}
            )
        );
      end
    end
    for (sb = 0; sb < 8; sb = sb + 1) ideal_s1[sb*YW+:YW] <= ideal_sat[sb];
    y_s2     <= y_s1;
    era_s2   <= era_s1;
    yg_s2    <= yg_s1;
    ideal_s2 <= ideal_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_s1  <= 4'd0;
      cnt_s2  <= 4'd0;
      mark_s1 <= 3'b000;
      mark_s2 <= 3'b000;
    end else begin
      cnt_s1  <= eq_cnt;
      cnt_s2  <= cnt_s1;
      mark_s1 <= {eq_eof, eq_sof_cmd, eq_sof};
      mark_s2 <= mark_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: target-filtered decisions and outputs
  // ---------------------------------------------------------------------------
  reg     [         1:0] dec_hist;
  reg                    dseq       [0:LANES+1];
  reg     [         2:0] pick;
  reg     [LANES*YW-1:0] ideal_next;
  integer                dl;

  always @(*) begin
    dseq[0] = dec_hist[1];
    dseq[1] = dec_hist[0];
    for (dl = 0; dl < LANES; dl = dl + 1) dseq[dl+2] = lane_dec[dl];
    for (dl = 0; dl < LANES; dl = dl + 1) begin
      pick = {dseq[dl+2], dseq[dl+1], dseq[dl]};
      ideal_next[dl*YW+:YW] = ideal_s2[{26'd0, pick, 3'b000}+:YW];
    end
  end

  always @(posedge clk) begin
    ld_smp   <= y_s2;
    ld_yg    <= yg_s2;
    ld_era   <= era_s2;
    ld_ideal <= ideal_next;
  end

  integer hl;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_hist   <= 2'b00;
      ld_cnt     <= 4'd0;
      ld_dec     <= {LANES{1'b0}};
      ld_sof     <= 1'b0;
      ld_sof_cmd <= 1'b0;
      ld_eof     <= 1'b0;
    end else begin
      for (hl = 0; hl <= LANES; hl = hl + 1) begin
        if (cnt_s2 == hl[3:0]) dec_hist <= {dseq[hl], dseq[hl+1]};
      end
      ld_cnt     <= cnt_s2;
      ld_dec     <= lane_dec;
      ld_sof     <= mark_s2[0];
      ld_sof_cmd <= mark_s2[1];
      ld_eof     <= mark_s2[2];
    end
  end

endmodule
