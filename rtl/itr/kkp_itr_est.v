// ============================================================================
// kkp_itr_est.v : preamble acquisition estimator
// ============================================================================

module kkp_itr_est #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8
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
    output reg  [     READERS*14-1:0] acq_dc,
    output reg  [        READERS-1:0] acq_dc_ok,
    output reg  [     READERS*16-1:0] acq_gain,
    output reg  [        READERS-1:0] acq_gain_ok,
    output reg                        acq_rdy,
    output reg  [               26:0] acq_pos,
    output reg  [               27:0] acq_integ,
    output reg                        acq_integ_ok,
    output reg  [               24:0] acq_step,
    output reg  [       LANES*28-1:0] acq_mul,
    output reg  [               10:0] acq_centre,
    output reg                        acq_lead
);

  localparam integer WINS = 11;
  localparam integer LAST = 10;
  localparam integer SLOTS = 16;
  localparam integer POST = 25;
  localparam [26:0] POS_BASE = 27'h0C0_0000;
  localparam [25:0] STEP_MIN = 26'h040_4000;

  integer            l;
  integer            r;
  integer            k;

  // --------------------------------------------------------------------------
  // Step and ratio held from the raw tap's sof until the loads are made
  // --------------------------------------------------------------------------
  // The control unit may change the step once the gate has fallen, while a
  // short fragment's estimate is still in computation.
  reg                hold;
  reg     [    23:0] step_held;
  reg     [    23:0] ratio_held;
  reg     [POST-1:0] post;
  wire    [    23:0] step_e = hold ? step_held : step;
  wire    [    23:0] ratio_e = hold ? ratio_held : ratio;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold       <= 1'b0;
      step_held  <= 24'd0;
      ratio_held <= 24'd0;
    end else begin
      if (raw_sof) begin
        hold       <= 1'b1;
        step_held  <= step;
        ratio_held <= ratio;
      end else if (post[POST-1]) begin
        hold <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window sums
  // --------------------------------------------------------------------------
  wire [    SLOTS*11-1:0] win_start;
  wire [            23:0] inc;
  wire [             4:0] win_shift;
  wire                    est_ok;
  wire                    sof_e2;
  wire [WINS*READERS-1:0] win_bad;
  wire                    fdone;
  wire                    vld_e4;
  wire [             3:0] tag_e4;
  wire [  READERS*21-1:0] ci_e4;
  wire [  READERS*21-1:0] cq_e4;
  wire [  READERS*13-1:0] x_e4;

  kkp_itr_est_win #(
      .READERS(READERS),
      .LANES  (LANES)
  ) u_win (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step_e),
      .ratio    (ratio_e),
      .skew     (skew),
      .ta_gb    (ta_gb),
      .raw_smp  (raw_smp),
      .raw_ext  (raw_ext),
      .raw_sof  (raw_sof),
      .win_start(win_start),
      .win_inc  (inc),
      .win_shift(win_shift),
      .est_ok   (est_ok),
      .sof_e2   (sof_e2),
      .win_bad  (win_bad),
      .fdone    (fdone),
      .vld_e4   (vld_e4),
      .tag_e4   (tag_e4),
      .ci_e4    (ci_e4),
      .cq_e4    (cq_e4),
      .x_e4     (x_e4)
  );

  // --------------------------------------------------------------------------
  // CORDIC per reader, one window at a time
  // --------------------------------------------------------------------------
  wire [   READERS-1:0] cd_vld;
  wire [ READERS*4-1:0] cd_tag;
  wire [READERS*23-1:0] cd_mag;
  wire [READERS*16-1:0] cd_ang;

  genvar gr;
  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_cordic
      kkp_itr_cordic #(
          .TAG_W(4)
      ) u_cordic (
          .clk    (clk),
          .rst_n  (rst_n),
          .in_vld (vld_e4),
          .in_tag (tag_e4),
          .in_i   (ci_e4[gr*21+:21]),
          .in_q   (cq_e4[gr*21+:21]),
          .out_vld(cd_vld[gr]),
          .out_tag(cd_tag[gr*4+:4]),
          .out_mag(cd_mag[gr*23+:23]),
          .out_ang(cd_ang[gr*16+:16])
      );
    end
  endgenerate

  // Vectors by reader and window
  reg [                22:0] mag     [0:READERS*SLOTS-1];
  reg [                15:0] ang     [0:READERS*SLOTS-1];
  reg [READERS*SLOTS*23-1:0] win_mag;
  reg [READERS*SLOTS*16-1:0] win_ang;

  // Slots 11 to 15 of each reader hold zero, so every 4-bit window number
  // reads a defined vector
  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (k >= WINS) begin
          mag[r*SLOTS+k] <= 23'd0;
          ang[r*SLOTS+k] <= 16'd0;
        end else if (cd_vld[r] && cd_tag[r*4+:4] == k[3:0]) begin
          mag[r*SLOTS+k] <= cd_mag[r*23+:23];
          ang[r*SLOTS+k] <= cd_ang[r*16+:16];
        end
      end
    end
  end

  always @(*) begin
    for (k = 0; k < READERS * SLOTS; k = k + 1) begin
      win_mag[k*23+:23] = mag[k];
      win_ang[k*16+:16] = ang[k];
    end
  end

  // Every window's vector and every flag must be in, and the lead registered
  reg        have_last;
  reg        started;
  reg  [2:0] lead_rdy;
  wire       start = lead_rdy[2] & ~started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last <= 1'b0;
      started   <= 1'b0;
    end else begin
      if (sof_e2) have_last <= 1'b0;
      else if (cd_vld[0] && cd_tag[3:0] == LAST[3:0]) have_last <= 1'b1;
      if (sof_e2) started <= 1'b0;
      else if (start) started <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_rdy <= 3'd0;
    end else begin
      lead_rdy <= sof_e2 ? 3'd0 : {lead_rdy[1:0], have_last & fdone};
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
      .win_bad    (win_bad),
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
      .win_bad   (win_bad),
      .vld_e4    (vld_e4),
      .tag_e4    (tag_e4),
      .x_e4      (x_e4),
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
      .win_start     (win_start),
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
  wire        [        10:0] sc_a17;
  wire signed [        27:0] integ_a19;
  wire        [        24:0] step_a20;
  wire        [        26:0] pos_a24;
  wire        [LANES*28-1:0] mul_a24;

  kkp_itr_est_load #(
      .LANES(LANES)
  ) u_load (
      .clk           (clk),
      .step_e        (step_e),
      .ratio_e       (ratio_e),
      .win_start     (win_start),
      .inc           (inc),
      .win_shift     (win_shift),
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
      .pos_a24       (pos_a24),
      .mul_a24       (mul_a24)
  );

  // --------------------------------------------------------------------------
  // Results held until the next fragment's
  // --------------------------------------------------------------------------
  reg [LANES*28-1:0] mul_nominal;
  reg [        27:0] mul_nom;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      mul_nom = {4'd0, step} * (l[27:0] + 28'd1);
      mul_nominal[l*28+:28] = mul_nom;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post         <= {POST{1'b0}};
      acq_rdy      <= 1'b0;
      acq_dc_ok    <= {READERS{1'b0}};
      acq_gain_ok  <= {READERS{1'b0}};
      acq_dc       <= {READERS * 14{1'b0}};
      acq_gain     <= {READERS * 16{1'b0}};
      acq_pos      <= POS_BASE;
      acq_integ    <= 28'd0;
      acq_integ_ok <= 1'b0;
      acq_step     <= STEP_MIN[24:0];
      acq_mul      <= {LANES * 28{1'b0}};
      acq_centre   <= 11'd0;
      acq_lead     <= 1'b0;
    end else begin
      post <= {post[POST-2:0], start};
      if (raw_sof) begin
        acq_rdy      <= 1'b0;
        acq_dc_ok    <= {READERS{1'b0}};
        acq_gain_ok  <= {READERS{1'b0}};
        acq_pos      <= POS_BASE;
        acq_integ    <= 28'd0;
        acq_integ_ok <= 1'b0;
        acq_step     <= {1'b0, step};
        acq_mul      <= mul_nominal;
        acq_centre   <= 11'd0;
        acq_lead     <= 1'b0;
      end else if (post[POST-1] && est_ok) begin
        acq_rdy      <= 1'b1;
        acq_pos      <= pos_a24;
        acq_integ    <= $unsigned(integ_a19);
        acq_integ_ok <= valid_a16;
        acq_step     <= step_a20;
        acq_mul      <= mul_a24;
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
