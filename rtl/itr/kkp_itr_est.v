// ============================================================================
// kkp_itr_est.v : preamble acquisition estimator
// ============================================================================

module kkp_itr_est #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer FRAG_W  = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [               23:0] step,
    input  wire [               23:0] ratio,
    input  wire [                8:0] skew,
    input  wire [                4:0] ta_gb,
    input  wire [                8:0] pref,
    input  wire [READERS*LANES*8-1:0] raw_smp,
    input  wire [  READERS*LANES-1:0] raw_ext,
    input  wire                       raw_sof,
    input  wire                       raw_gate,
    input  wire [         FRAG_W-1:0] raw_tag,
    output wire                       fin_go,
    output wire [         FRAG_W-1:0] fin_tag,
    output reg                        acq_rdy,
    output reg  [         FRAG_W-1:0] acq_tag,
    output reg  [     READERS*14-1:0] acq_dc,
    output reg  [        READERS-1:0] acq_dc_ok,
    output reg  [     READERS*16-1:0] acq_gain,
    output reg  [        READERS-1:0] acq_gain_ok,
    output reg  [               26:0] acq_pos,
    output reg  [               27:0] acq_integ,
    output reg                        acq_integ_ok,
    output reg  [               24:0] acq_step,
    output reg  [               10:0] acq_centre,
    output reg                        acq_lead
);

  localparam integer WINS = 11;
  localparam integer LAST = 10;
  localparam integer SLOTS = 16;
  localparam integer POST = 25;
  localparam integer LEAD = 4;
  localparam integer IDX_W = 11;
  localparam integer SUM_W = 13;
  localparam integer TAG_W = 4 + FRAG_W + SUM_W;
  localparam [26:0] POS_BASE = 27'h0C0_0000;
  localparam [25:0] STEP_MIN = 26'h040_4000;

  integer              r;
  integer              k;

  // --------------------------------------------------------------------------
  // Fragment on the raw tap
  // --------------------------------------------------------------------------
  reg     [      23:0] step_cap;
  reg     [      23:0] ratio_cap;
  reg     [FRAG_W-1:0] tag_cap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_cap  <= 24'h80_0000;
      ratio_cap <= 24'h80_0000;
      tag_cap   <= {FRAG_W{1'b0}};
    end else if (raw_sof) begin
      step_cap  <= step;
      ratio_cap <= ratio;
      tag_cap   <= raw_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Window sums
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // slots 11 to 15 of the grid are zero
  wire [    SLOTS*11-1:0] win_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            23:0] inc;
  wire [             4:0] win_shift;
  wire                    fin_e3;
  wire [WINS*READERS-1:0] win_bad;
  wire                    vld_e4;
  wire [      FRAG_W-1:0] frag_e4;
  wire [             3:0] tag_e4;
  wire [  READERS*21-1:0] ci_e4;
  wire [  READERS*21-1:0] cq_e4;
  wire [  READERS*13-1:0] x_e4;

  kkp_itr_est_win #(
      .READERS(READERS),
      .LANES  (LANES),
      .FRAG_W (FRAG_W)
  ) u_win (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .ratio    (ratio),
      .skew     (skew),
      .ta_gb    (ta_gb),
      .raw_smp  (raw_smp),
      .raw_ext  (raw_ext),
      .raw_sof  (raw_sof),
      .raw_gate (raw_gate),
      .raw_tag  (raw_tag),
      .win_start(win_start),
      .win_inc  (inc),
      .win_shift(win_shift),
      .fin_go   (fin_go),
      .fin_e3   (fin_e3),
      .win_bad  (win_bad),
      .vld_e4   (vld_e4),
      .frag_e4  (frag_e4),
      .tag_e4   (tag_e4),
      .ci_e4    (ci_e4),
      .cq_e4    (cq_e4),
      .x_e4     (x_e4)
  );

  // The raw tap's sof never meets a finish, so the tag is the finishing one's
  assign fin_tag = tag_cap;

  // --------------------------------------------------------------------------
  // CORDIC per reader, one window at a time, with the window sum alongside
  // --------------------------------------------------------------------------
  wire [   READERS-1:0] cd_vld;
  wire [READERS*TAG_W-1:0] cd_tag;
  wire [READERS*23-1:0] cd_mag;
  wire [READERS*16-1:0] cd_ang;

  genvar gr;
  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_cordic
      kkp_itr_cordic #(
          .TAG_W(TAG_W)
      ) u_cordic (
          .clk    (clk),
          .rst_n  (rst_n),
          .in_vld (vld_e4),
          .in_tag ({x_e4[gr*SUM_W+:SUM_W], frag_e4, tag_e4}),
          .in_i   (ci_e4[gr*21+:21]),
          .in_q   (cq_e4[gr*21+:21]),
          .out_vld(cd_vld[gr]),
          .out_tag(cd_tag[gr*TAG_W+:TAG_W]),
          .out_mag(cd_mag[gr*23+:23]),
          .out_ang(cd_ang[gr*16+:16])
      );
    end
  endgenerate

  // Vectors and sums by reader and window
  reg [22:0] mag[0:READERS*WINS-1];
  reg [15:0] ang[0:READERS*WINS-1];
  reg [SUM_W-1:0] sx[0:READERS*WINS-1];

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < WINS; k = k + 1) begin
        if (cd_vld[r] && cd_tag[r*TAG_W+:4] == k[3:0]) begin
          mag[r*WINS+k] <= cd_mag[r*23+:23];
          ang[r*WINS+k] <= cd_ang[r*16+:16];
          sx[r*WINS+k]  <= cd_tag[r*TAG_W+4+FRAG_W+:SUM_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Copy of the fragment's windows for the estimate
  // --------------------------------------------------------------------------
  // The finish takes the window grid, step and ratio, which the port may
  // change once the gate has fallen, and three cycles later the final flags.
  // The last vector then copies the vectors and sums, so that the next
  // fragment's windows can be summed while the estimate runs.
  reg [WINS*IDX_W-1:0] s1_start;
  reg [4:0] s1_shift;
  reg [23:0] s1_inc;
  reg [23:0] s1_step;
  reg [23:0] s1_ratio;
  reg [FRAG_W-1:0] s1_tag;
  reg s1_armed;
  reg [WINS*READERS-1:0] s1_bad;
  wire last_vec = s1_armed && cd_vld[0] && cd_tag[3:0] == LAST[3:0] && cd_tag[4+:FRAG_W] == s1_tag;
  reg last_in;

  always @(posedge clk) begin
    if (fin_go) begin
      s1_start <= win_start[WINS*IDX_W-1:0];
      s1_shift <= win_shift;
      s1_inc   <= inc;
      s1_step  <= step_cap;
      s1_ratio <= ratio_cap;
    end
    if (fin_e3) s1_bad <= win_bad;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_tag   <= {FRAG_W{1'b0}};
      s1_armed <= 1'b0;
      last_in  <= 1'b0;
    end else begin
      if (fin_go) s1_tag <= tag_cap;
      if (fin_go) s1_armed <= 1'b1;
      else if (last_vec) s1_armed <= 1'b0;
      last_in <= last_vec;
    end
  end

  reg [  WINS*IDX_W-1:0] s2_start;
  reg [             4:0] s2_shift;
  reg [            23:0] s2_inc;
  reg [            23:0] s2_step;
  reg [            23:0] s2_ratio;
  reg [      FRAG_W-1:0] s2_tag;
  reg [WINS*READERS-1:0] s2_bad;
  reg [            22:0] s2_mag   [0:READERS*WINS-1];
  reg [            15:0] s2_ang   [0:READERS*WINS-1];
  reg [       SUM_W-1:0] s2_sx    [0:READERS*WINS-1];

  always @(posedge clk) begin
    if (last_in) begin
      s2_start <= s1_start;
      s2_shift <= s1_shift;
      s2_inc   <= s1_inc;
      s2_step  <= s1_step;
      s2_ratio <= s1_ratio;
      s2_tag   <= s1_tag;
      s2_bad   <= s1_bad;
      for (k = 0; k < READERS * WINS; k = k + 1) begin
        s2_mag[k] <= mag[k];
        s2_ang[k] <= ang[k];
        s2_sx[k]  <= sx[k];
      end
    end
  end

  // Slots 11 to 15 of each reader read zero, so every 4-bit window number
  // reads a defined vector
  reg [READERS*SLOTS*23-1:0] win_mag;
  reg [READERS*SLOTS*16-1:0] win_ang;
  reg [READERS*WINS*SUM_W-1:0] win_sx;
  wire [SLOTS*IDX_W-1:0] snap_start = {{(SLOTS - WINS) * IDX_W{1'b0}}, s2_start};

  always @(*) begin
    win_mag = {READERS * SLOTS * 23{1'b0}};
    win_ang = {READERS * SLOTS * 16{1'b0}};
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < WINS; k = k + 1) begin
        win_mag[(r*SLOTS+k)*23+:23] = s2_mag[r*WINS+k];
        win_ang[(r*SLOTS+k)*16+:16] = s2_ang[r*WINS+k];
        win_sx[(r*WINS+k)*SUM_W+:SUM_W] = s2_sx[r*WINS+k];
      end
    end
  end

  // The copy, then three lead stages before A1
  reg  [LEAD-1:0] lead_rdy;
  reg  [POST-1:0] post;
  wire            start = lead_rdy[LEAD-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_rdy <= {LEAD{1'b0}};
    end else begin
      lead_rdy <= {lead_rdy[LEAD-2:0], last_in};
    end
  end

  // --------------------------------------------------------------------------
  // L1 to L3: lead reader
  // --------------------------------------------------------------------------
  wire                        lead_reader;
  wire [READERS*SLOTS*23-1:0] view_mag;
  wire [READERS*SLOTS*16-1:0] view_ang;
  wire [    WINS*READERS-1:0] view_bad;

  kkp_itr_est_lead #(
      .READERS(READERS)
  ) u_lead (
      .clk        (clk),
      .rst_n      (rst_n),
      .win_mag    (win_mag),
      .win_ang    (win_ang),
      .win_bad    (s2_bad),
      .lead_reader(lead_reader),
      .view_mag   (view_mag),
      .view_ang   (view_ang),
      .view_bad   (view_bad)
  );

  // --------------------------------------------------------------------------
  // A1 to A6: gain and DC of each reader
  // --------------------------------------------------------------------------
  wire [   READERS-1:0] dc_ok_a4;
  wire [READERS*14-1:0] dc_a4;
  wire [READERS*16-1:0] gain_a6;
  wire [   READERS-1:0] gain_ok_a6;
  wire [           3:0] ref_win_a3;
  wire                  ref_ok_a3;

  kkp_itr_est_gain #(
      .READERS(READERS)
  ) u_gain (
      .clk       (clk),
      .pref      (pref),
      .win_mag   (win_mag),
      .win_bad   (s2_bad),
      .win_sx    (win_sx),
      .ref_win_a3(ref_win_a3),
      .ref_ok_a3 (ref_ok_a3),
      .dc_ok_a4  (dc_ok_a4),
      .dc_a4     (dc_a4),
      .gain_a6   (gain_a6),
      .gain_ok_a6(gain_ok_a6)
  );

  // --------------------------------------------------------------------------
  // A1 to A7: window sets and moments
  // --------------------------------------------------------------------------
  localparam integer FITS = 3;

  wire [FITS*READERS*12-1:0] fs0_a7;
  wire [FITS*READERS*21-1:0] fs1_a7;
  wire [FITS*READERS*29-1:0] fs2_a7;
  wire [FITS*READERS*28-1:0] ft0_a7;
  wire [FITS*READERS*36-1:0] ft1_a7;
  wire [   FITS*READERS-1:0] fused_a7;
  wire [                3:0] lead_anchor_a3;
  wire [                3:0] lead_count_a3;
  wire [           WINS-1:0] lead_set_a3;
  wire [        WINS*10-1:0] lead_x_a3;
  wire [        WINS*16-1:0] lead_psi_a3;
  wire [                3:0] top_a3;
  wire [                3:0] next_a3;

  kkp_itr_est_set #(
      .READERS(READERS)
  ) u_set (
      .clk           (clk),
      .win_start     (snap_start),
      .view_mag      (view_mag),
      .view_ang      (view_ang),
      .view_bad      (view_bad),
      .fs0_a7        (fs0_a7),
      .fs1_a7        (fs1_a7),
      .fs2_a7        (fs2_a7),
      .ft0_a7        (ft0_a7),
      .ft1_a7        (ft1_a7),
      .fused_a7      (fused_a7),
      .lead_anchor_a3(lead_anchor_a3),
      .lead_count_a3 (lead_count_a3),
      .lead_set_a3   (lead_set_a3),
      .lead_x_a3     (lead_x_a3),
      .lead_psi_a3   (lead_psi_a3),
      .top_a3        (top_a3),
      .next_a3       (next_a3),
      .ref_win_a3    (ref_win_a3),
      .ref_ok_a3     (ref_ok_a3)
  );

  // --------------------------------------------------------------------------
  // A8 to A16: three fits, outlier test and the chosen fit
  // --------------------------------------------------------------------------
  wire signed [31:0] bq_a16;
  wire        [11:0] s0_a16;
  wire signed [20:0] s1_a16;
  wire signed [27:0] t0_a16;
  wire        [ 3:0] phase_a16;
  wire               phase_ok_a16;
  wire               valid_a16;

  kkp_itr_est_fits #(
      .READERS(READERS)
  ) u_fits (
      .clk           (clk),
      .fs0_a7        (fs0_a7),
      .fs1_a7        (fs1_a7),
      .fs2_a7        (fs2_a7),
      .ft0_a7        (ft0_a7),
      .ft1_a7        (ft1_a7),
      .fused_a7      (fused_a7),
      .lead_anchor_a3(lead_anchor_a3),
      .lead_count_a3 (lead_count_a3),
      .lead_set_a3   (lead_set_a3),
      .lead_x_a3     (lead_x_a3),
      .lead_psi_a3   (lead_psi_a3),
      .top_a3        (top_a3),
      .next_a3       (next_a3),
      .bq_a16        (bq_a16),
      .s0_a16        (s0_a16),
      .s1_a16        (s1_a16),
      .t0_a16        (t0_a16),
      .phase_a16     (phase_a16),
      .phase_ok_a16  (phase_ok_a16),
      .valid_a16     (valid_a16)
  );

  // --------------------------------------------------------------------------
  // A17 to A25: frequency, phase and position loads
  // --------------------------------------------------------------------------
  wire        [10:0] sc_a17;
  wire signed [27:0] integ_a19;
  wire        [24:0] step_a20;
  wire        [26:0] pos_a24;

  kkp_itr_est_load u_load (
      .clk           (clk),
      .step_e        (s2_step),
      .ratio_e       (s2_ratio),
      .win_start     (snap_start),
      .inc           (s2_inc),
      .win_shift     (s2_shift),
      .lead_reader   (lead_reader),
      .lead_ang      (view_ang[SLOTS*16-1:0]),
      .lead_anchor_a3(lead_anchor_a3),
      .bq_a16        (bq_a16),
      .s0_a16        (s0_a16),
      .s1_a16        (s1_a16),
      .t0_a16        (t0_a16),
      .phase_a16     (phase_a16),
      .phase_ok_a16  (phase_ok_a16),
      .valid_a16     (valid_a16),
      .sc_a17        (sc_a17),
      .integ_a19     (integ_a19),
      .step_a20      (step_a20),
      .pos_a24       (pos_a24)
  );

  // --------------------------------------------------------------------------
  // Results of the latest estimate, with the fragment's tag
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post         <= {POST{1'b0}};
      acq_rdy      <= 1'b0;
      acq_tag      <= {FRAG_W{1'b0}};
      acq_dc_ok    <= {READERS{1'b0}};
      acq_gain_ok  <= {READERS{1'b0}};
      acq_dc       <= {READERS * 14{1'b0}};
      acq_gain     <= {READERS * 16{1'b0}};
      acq_pos      <= POS_BASE;
      acq_integ    <= 28'd0;
      acq_integ_ok <= 1'b0;
      acq_step     <= STEP_MIN[24:0];
      acq_centre   <= 11'd0;
      acq_lead     <= 1'b0;
    end else begin
      post    <= {post[POST-2:0], start};
      acq_rdy <= post[POST-1];
      if (post[POST-1]) begin
        acq_tag      <= s2_tag;
        acq_pos      <= pos_a24;
        acq_integ    <= $unsigned(integ_a19);
        acq_integ_ok <= valid_a16;
        acq_step     <= step_a20;
        acq_centre   <= phase_ok_a16 ? sc_a17 : 11'd0;
        acq_lead     <= lead_reader;
        acq_dc_ok    <= dc_ok_a4;
        acq_dc       <= dc_a4;
        acq_gain_ok  <= gain_ok_a6;
        acq_gain     <= gain_a6;
      end
    end
  end

endmodule
