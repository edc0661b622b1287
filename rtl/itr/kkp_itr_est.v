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
    input  wire                       ratio_ok,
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

  localparam integer IDX_W = 11;
  localparam integer WINS = 11;
  localparam integer MAX_SPLIT = 6;
  localparam integer LAST = 10;
  localparam integer SLOTS = 16;
  localparam integer POST = 25;
  localparam [26:0] POS_BASE = 27'h0C0_0000;
  localparam [25:0] STEP_MIN = 26'h040_4000;
  localparam signed [15:0] PHASE_TOL = 16'sd4096;

  integer            l;
  integer            r;
  integer            k;
  integer            b;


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
  wire [ SLOTS*IDX_W-1:0] win_start;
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
      .ratio_ok (ratio_ok),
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

  reg [IDX_W-1:0] wstart[0:SLOTS-1];
  reg [READERS-1:0] bad[0:WINS-1];

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      wstart[k] = win_start[k*IDX_W+:IDX_W];
    end
    for (k = 0; k < WINS; k = k + 1) begin
      bad[k] = win_bad[k*READERS+:READERS];
    end
  end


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

  // Vectors by {reader, window}
  reg [22:0] mag[0:31];
  reg [15:0] ang[0:31];
  reg [12:0] sx4[0:READERS-1];
  reg [12:0] sx5[0:READERS-1];
  reg [12:0] sx6[0:READERS-1];

  // Slots 11 to 15 of each reader hold zero, so every 4-bit window number
  // reads a defined vector
  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < 16; k = k + 1) begin
        if (k >= WINS) begin
          mag[{r[0], k[3:0]}] <= 23'd0;
          ang[{r[0], k[3:0]}] <= 16'd0;
        end else if (cd_vld[r] && cd_tag[r*4+:4] == k[3:0]) begin
          mag[{r[0], k[3:0]}] <= cd_mag[r*23+:23];
          ang[{r[0], k[3:0]}] <= cd_ang[r*16+:16];
        end
      end
      if (vld_e4 && tag_e4 == 4'd4) sx4[r] <= x_e4[r*13+:13];
      if (vld_e4 && tag_e4 == 4'd5) sx5[r] <= x_e4[r*13+:13];
      if (vld_e4 && tag_e4 == 4'd6) sx6[r] <= x_e4[r*13+:13];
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
  // Lead reader
  // --------------------------------------------------------------------------
  // Reader 1 leads with more clean guaranteed windows, or, on a tie of one or
  // none, with the larger set that it would form by magnitude. The stages
  // below see the lead reader as reader 0, and the per-reader position loads
  // are taken as they are.
  localparam [22:0] MAG_MIN = 23'd64;

  reg     [        1:0] gcnt_n  [  0:READERS-1];
  reg     [        1:0] nbase_n [  0:READERS-1];
  reg     [       22:0] mbase_n [  0:READERS-1];
  reg     [       22:0] mgrp_n  [0:3*READERS-1];
  reg     [       22:0] mk;
  reg     [        1:0] gcnt_l1 [  0:READERS-1];
  reg     [READERS-1:0] one_l1;
  reg     [       22:0] mbase_l1[  0:READERS-1];
  reg     [       22:0] mgrp_l1 [0:3*READERS-1];
  reg     [       22:0] mmax_n  [  0:READERS-1];
  reg     [       22:0] mref_n  [  0:READERS-1];
  reg     [       22:0] thr_n   [  0:READERS-1];
  reg     [       22:0] thr_l2  [  0:READERS-1];
  reg     [        1:0] gcnt_l2 [  0:READERS-1];
  reg     [        3:0] size_n  [  0:READERS-1];
  reg                   lead_q;
  integer               grp;

  // L1: clean guaranteed windows, the single base, maxima of three groups
  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gcnt_n[r]  = 2'd0;
      nbase_n[r] = 2'd0;
      mbase_n[r] = 23'd0;
      for (k = 4; k <= 6; k = k + 1) begin
        if (!bad[k][r]) begin
          gcnt_n[r] = gcnt_n[r] + 2'd1;
          if (mag[{r[0], k[3:0]}] >= MAG_MIN) begin
            nbase_n[r] = nbase_n[r] + 2'd1;
            mbase_n[r] = mag[{r[0], k[3:0]}];
          end
        end
      end
      for (grp = 0; grp < 3; grp = grp + 1) begin
        mgrp_n[r*3+grp] = 23'd0;
        for (k = 4 * grp; k < 4 * grp + 4 && k < WINS; k = k + 1) begin
          mk = bad[k][r] ? 23'd0 : mag[{r[0], k[3:0]}];
          if (mk > mgrp_n[r*3+grp]) mgrp_n[r*3+grp] = mk;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gcnt_l1[r]  <= gcnt_n[r];
      one_l1[r]   <= (nbase_n[r] == 2'd1);
      mbase_l1[r] <= mbase_n[r];
    end
    for (k = 0; k < 3 * READERS; k = k + 1) begin
      mgrp_l1[k] <= mgrp_n[k];
    end
  end

  // L2: reference magnitude and the magnitude rule's threshold
  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mmax_n[r] = mgrp_l1[r*3];
      if (mgrp_l1[r*3+1] > mmax_n[r]) mmax_n[r] = mgrp_l1[r*3+1];
      if (mgrp_l1[r*3+2] > mmax_n[r]) mmax_n[r] = mgrp_l1[r*3+2];
      mref_n[r] = one_l1[r] ? mbase_l1[r] : mmax_n[r];
      thr_n[r]  = mref_n[r] - {4'd0, mref_n[r][22:4]};
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      thr_l2[r]  <= thr_n[r];
      gcnt_l2[r] <= gcnt_l1[r];
    end
  end

  // L3: set sizes and the lead
  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      size_n[r] = 4'd0;
      for (k = 0; k < WINS; k = k + 1) begin
        if (!bad[k][r] && mag[{r[0], k[3:0]}] >= MAG_MIN && mag[{r[0], k[3:0]}] >= thr_l2[r]) begin
          size_n[r] = size_n[r] + 4'd1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= 1'b0;
    end else if (READERS > 1) begin
      lead_q <= (gcnt_l2[READERS-1] > gcnt_l2[0]) ||
          ((gcnt_l2[READERS-1] == gcnt_l2[0]) && (gcnt_l2[0] <= 2'd1) &&
           (size_n[READERS-1] > size_n[0]));
    end else begin
      lead_q <= 1'b0;
    end
  end

  wire lead_reader = lead_q;

  reg [22:0] magv[0:31];
  reg [15:0] angv[0:31];
  reg [READERS-1:0] badv[0:WINS-1];

  // READERS - 1 - r is the other reader, a constant index in each iteration
  always @(*) begin
    for (k = 0; k < 32; k = k + 1) begin
      if (k < READERS * 16) begin
        magv[k] = mag[{k[4]^lead_reader, k[3:0]}];
        angv[k] = ang[{k[4]^lead_reader, k[3:0]}];
      end else begin
        magv[k] = 23'd0;
        angv[k] = 16'd0;
      end
    end
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < WINS; k = k + 1) begin
        badv[k][r] = lead_reader ? bad[k][READERS-1-r] : bad[k][r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // A1: gain and DC inputs, guaranteed windows, reference magnitude
  // --------------------------------------------------------------------------
  // Windows 4, 5 and 6 lie in the preamble for every gate lead. Each reader's
  // own clean ones give its gain and DC, in the readers' own order.
  reg [READERS-1:0] g4;
  reg [READERS-1:0] g5;
  reg [READERS-1:0] g6;
  reg [       22:0] mr      [0:READERS-1];
  reg [       13:0] xs2     [0:READERS-1];
  reg [        4:0] lead    [0:READERS-1];
  /* verilator lint_off UNUSEDSIGNAL */  // the mean of two magnitudes drops its last bit
  reg [       23:0] msum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [        2:0] in_b;
  reg [        3:0] lo;
  reg [        3:0] hi;
  reg [        1:0] nb;
  reg [       22:0] mref;
  reg [       22:0] mmin;
  reg [       22:0] mmax_lo;
  reg [       22:0] mmax_hi;
  reg [       15:0] dspan;
  reg [       15:0] dstep;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      g4[r] = ~bad[4][r];
      g5[r] = ~bad[5][r];
      g6[r] = ~bad[6][r];
      msum  = {1'b0, mag[{r[0], 4'd4}]} + {1'b0, mag[{r[0], 4'd6}]};
      if (g4[r] && g6[r]) begin
        mr[r]  = msum[23:1];
        xs2[r] = $unsigned($signed({sx4[r][12], sx4[r]}) + $signed({sx6[r][12], sx6[r]}));
      end else if (g6[r]) begin
        mr[r]  = mag[{r[0], 4'd6}];
        xs2[r] = {sx6[r], 1'b0};
      end else if (g4[r]) begin
        mr[r]  = mag[{r[0], 4'd4}];
        xs2[r] = {sx4[r], 1'b0};
      end else begin
        mr[r]  = mag[{r[0], 4'd5}];
        xs2[r] = {sx5[r], 1'b0};
      end
      lead[r] = 5'd0;
      for (b = 0; b < 23; b = b + 1) begin
        if (mr[r][b]) lead[r] = b[4:0];
      end
    end

    lo = 4'd0;
    hi = 4'd0;
    nb = 2'd0;
    for (k = 4; k <= 6; k = k + 1) begin
      in_b[k-4] = ~badv[k][0] && (magv[k] >= 23'd64);
    end
    for (k = 6; k >= 4; k = k - 1) begin
      if (in_b[k-4]) lo = k[3:0];
    end
    for (k = 4; k <= 6; k = k + 1) begin
      if (in_b[k-4]) begin
        hi = k[3:0];
        nb = nb + 2'd1;
      end
    end

    // Least guaranteed magnitude and the fallback greatest magnitude are
    // formed side by side, the greatest in two halves, to keep this stage
    // within the clock.
    mmin = {23{1'b1}};
    for (k = 4; k <= 6; k = k + 1) begin
      if (in_b[k-4] && magv[k] < mmin) mmin = magv[k];
    end
    mmax_lo = 23'd0;
    for (k = 0; k < MAX_SPLIT; k = k + 1) begin
      if (!badv[k][0] && magv[k] > mmax_lo) mmax_lo = magv[k];
    end
    mmax_hi = 23'd0;
    for (k = MAX_SPLIT; k < WINS; k = k + 1) begin
      if (!badv[k][0] && magv[k] > mmax_hi) mmax_hi = magv[k];
    end
    mref  = (nb != 2'd0) ? mmin : (mmax_hi > mmax_lo) ? mmax_hi : mmax_lo;
    dspan = angv[{1'b0, hi}] - angv[{1'b0, lo}];
    dstep = (hi - lo == 4'd2) ? {dspan[15], dspan[15:1]} : dspan;
  end

  reg [READERS-1:0] good_a1;
  reg [       22:0] mr_a1    [0:READERS-1];
  reg [       13:0] dc_a1    [0:READERS-1];
  reg [        4:0] lead_a1  [0:READERS-1];
  reg [        3:0] lo_a1;
  reg [        1:0] nb_a1;
  reg [       22:0] mref_a1;
  reg [       15:0] dstep_a1;

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mr_a1[r]   <= mr[r];
      dc_a1[r]   <= xs2[r];
      lead_a1[r] <= lead[r];
    end
    good_a1  <= g4 | g5 | g6;
    lo_a1    <= lo;
    nb_a1    <= nb;
    mref_a1  <= mref;
    dstep_a1 <= dstep;
  end

  // --------------------------------------------------------------------------
  // A2: window sets and weight shift
  // --------------------------------------------------------------------------
  reg        [WINS-1:0] set0;
  reg        [WINS-1:0] set1;
  reg        [    22:0] mthr;
  reg        [    22:0] mstr;
  reg        [    15:0] pred;
  reg        [    15:0] pdev;
  reg        [     4:0] mlead;
  reg        [     4:0] shift;
  reg                   clean;
  reg signed [     4:0] dk;

  always @(*) begin
    mthr = mref_a1 - {2'd0, mref_a1[22:2]};
    mstr = mref_a1 - {4'd0, mref_a1[22:4]};
    for (k = 0; k < WINS; k = k + 1) begin
      dk    = $signed({1'b0, k[3:0]}) - $signed({1'b0, lo_a1});
      pred  = angv[{1'b0, lo_a1}] + dstep_a1 * $unsigned({{11{dk[4]}}, dk});
      pdev  = angv[k] - pred;
      clean = ~badv[k][0] && (magv[k] >= 23'd64);
      if (k >= 4 && k <= 6) set0[k] = clean;
      else if (nb_a1 >= 2'd2)
        set0[k] = clean && (magv[k] >= mthr) && ($signed(
            pdev
        ) <= PHASE_TOL) && ($signed(
            pdev
        ) >= -PHASE_TOL);
      else set0[k] = clean && (magv[k] >= mstr);
      set1[k] = set0[k] && ~badv[k][READERS-1];
    end
    mlead = 5'd0;
    for (b = 0; b < 23; b = b + 1) begin
      if (mref_a1[b]) mlead = b[4:0];
    end
    shift = (mlead > 5'd7) ? mlead - 5'd7 : 5'd0;
  end

  reg [WINS-1:0] set_a2   [0:READERS-1];
  reg [     4:0] shift_a2;

  always @(posedge clk) begin
    set_a2[0] <= set0;
    if (READERS > 1) set_a2[READERS-1] <= set1;
    shift_a2 <= shift;
  end

  // --------------------------------------------------------------------------
  // A3: anchors, positions, angles and weights per window
  // --------------------------------------------------------------------------
  reg        [      3:0] anchor[     0:READERS-1];
  reg        [      3:0] count [     0:READERS-1];
  reg        [      3:0] top;
  reg        [      3:0] next;
  /* verilator lint_off UNUSEDSIGNAL */  // positions within the set differ by less than 512
  reg        [IDX_W-1:0] xdiff;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [     22:0] wfull;

  reg signed [      9:0] x_n   [0:READERS*WINS-1];
  reg signed [     15:0] psi_n [0:READERS*WINS-1];
  reg        [      7:0] w_n   [0:READERS*WINS-1];

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      anchor[r] = 4'd0;
      count[r]  = 4'd0;
      for (k = WINS - 1; k >= 0; k = k - 1) begin
        if (set_a2[r][k]) anchor[r] = k[3:0];
      end
      for (k = 0; k < WINS; k = k + 1) begin
        count[r] = count[r] + {3'd0, set_a2[r][k]};
      end
      for (k = 0; k < WINS; k = k + 1) begin
        xdiff           = wstart[k] - wstart[anchor[r]];
        x_n[r*WINS+k]   = $signed(xdiff[9:0]);
        psi_n[r*WINS+k] = $signed(angv[{r[0], k[3:0]}] - angv[{r[0], anchor[r]}]);
        wfull           = magv[{r[0], k[3:0]}] >> shift_a2;
        w_n[r*WINS+k]   = (wfull > 23'd255) ? 8'd255 : wfull[7:0];
      end
    end
    top  = 4'd0;
    next = 4'd0;
    for (k = 0; k < WINS; k = k + 1) begin
      if (set_a2[0][k]) begin
        next = top;
        top  = k[3:0];
      end
    end
  end

  reg signed [     9:0] x_a3     [0:READERS*WINS-1];
  reg signed [    15:0] psi_a3   [0:READERS*WINS-1];
  reg        [     7:0] w_a3     [0:READERS*WINS-1];
  reg        [     3:0] anchor_a3[     0:READERS-1];
  reg        [     3:0] count_a3 [     0:READERS-1];
  reg        [WINS-1:0] set_a3   [     0:READERS-1];
  reg        [     3:0] top_a3;
  reg        [     3:0] next_a3;

  always @(posedge clk) begin
    for (k = 0; k < READERS * WINS; k = k + 1) begin
      x_a3[k]   <= x_n[k];
      psi_a3[k] <= psi_n[k];
      w_a3[k]   <= w_n[k];
    end
    for (r = 0; r < READERS; r = r + 1) begin
      anchor_a3[r] <= anchor[r];
      count_a3[r]  <= count[r];
      set_a3[r]    <= set_a2[r];
    end
    top_a3  <= top;
    next_a3 <= next;
  end

  // --------------------------------------------------------------------------
  // A4, A5: moment terms per window
  // --------------------------------------------------------------------------
  reg signed [17:0] wx_a4  [0:READERS*WINS-1];
  reg signed [23:0] wp_a4  [0:READERS*WINS-1];
  reg        [16:0] xx_a4  [0:READERS*WINS-1];
  reg signed [25:0] xp_a4  [0:READERS*WINS-1];
  /* verilator lint_off UNUSEDSIGNAL */  // a square of at most 322 needs 17 bits
  reg        [19:0] xx_full[0:READERS*WINS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (k = 0; k < READERS * WINS; k = k + 1) begin
      xx_full[k] = $unsigned({{10{x_a3[k][9]}}, x_a3[k]} * {{10{x_a3[k][9]}}, x_a3[k]});
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < READERS * WINS; k = k + 1) begin
      wx_a4[k] <= $signed({1'b0, w_a3[k]}) * x_a3[k];
      wp_a4[k] <= $signed({1'b0, w_a3[k]}) * psi_a3[k];
      xx_a4[k] <= xx_full[k][16:0];
      xp_a4[k] <= x_a3[k] * psi_a3[k];
    end
  end

  reg [24:0] wxx_a5[0:READERS*WINS-1];
  reg signed [33:0] wxp_a5[0:READERS*WINS-1];

  always @(posedge clk) begin
    for (k = 0; k < READERS * WINS; k = k + 1) begin
      wxx_a5[k] <= w_a3[k] * xx_a4[k];
      wxp_a5[k] <= $signed({1'b0, w_a3[k]}) * xp_a4[k];
    end
  end

  // --------------------------------------------------------------------------
  // A6: moments of each reader, and the terms of reader 0's end windows
  // --------------------------------------------------------------------------
  reg [11:0] s0_n[0:READERS-1];
  reg signed [20:0] s1_n[0:READERS-1];
  reg [28:0] s2_n[0:READERS-1];
  reg signed [27:0] t0_n[0:READERS-1];
  reg signed [35:0] t1_n[0:READERS-1];
  reg [11:0] e0_n[0:2*READERS-1];
  reg signed [20:0] e1_n[0:2*READERS-1];
  reg [28:0] e2_n[0:2*READERS-1];
  reg signed [27:0] f0_n[0:2*READERS-1];
  reg signed [35:0] f1_n[0:2*READERS-1];
  integer end_win;
  integer e;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      s0_n[r] = 12'd0;
      s1_n[r] = 21'sd0;
      s2_n[r] = 29'd0;
      t0_n[r] = 28'sd0;
      t1_n[r] = 36'sd0;
      for (k = 0; k < WINS; k = k + 1) begin
        if (set_a3[r][k]) begin
          s0_n[r] = s0_n[r] + {4'd0, w_a3[r*WINS+k]};
          s1_n[r] = s1_n[r] + {{3{wx_a4[r*WINS+k][17]}}, wx_a4[r*WINS+k]};
          s2_n[r] = s2_n[r] + {4'd0, wxx_a5[r*WINS+k]};
          t0_n[r] = t0_n[r] + {{4{wp_a4[r*WINS+k][23]}}, wp_a4[r*WINS+k]};
          t1_n[r] = t1_n[r] + {{2{wxp_a5[r*WINS+k][33]}}, wxp_a5[r*WINS+k]};
        end
      end
      for (e = 0; e < 2; e = e + 1) begin
        end_win           = (e == 0) ? {28'd0, anchor_a3[0]} : {28'd0, top_a3};
        e0_n[e*READERS+r] = 12'd0;
        e1_n[e*READERS+r] = 21'sd0;
        e2_n[e*READERS+r] = 29'd0;
        f0_n[e*READERS+r] = 28'sd0;
        f1_n[e*READERS+r] = 36'sd0;
        // Select by comparing against every window rather than indexing,
        // so that the read stays inside the arrays for any 4-bit index.
        for (k = 0; k < WINS; k = k + 1) begin
          if (set_a3[r][k] && (end_win == k)) begin
            e0_n[e*READERS+r] = {4'd0, w_a3[r*WINS+k]};
            e1_n[e*READERS+r] = {{3{wx_a4[r*WINS+k][17]}}, wx_a4[r*WINS+k]};
            e2_n[e*READERS+r] = {4'd0, wxx_a5[r*WINS+k]};
            f0_n[e*READERS+r] = {{4{wp_a4[r*WINS+k][23]}}, wp_a4[r*WINS+k]};
            f1_n[e*READERS+r] = {{2{wxp_a5[r*WINS+k][33]}}, wxp_a5[r*WINS+k]};
          end
        end
      end
    end
  end

  reg [11:0] s0_a6[0:READERS-1];
  reg signed [20:0] s1_a6[0:READERS-1];
  reg [28:0] s2_a6[0:READERS-1];
  reg signed [27:0] t0_a6[0:READERS-1];
  reg signed [35:0] t1_a6[0:READERS-1];
  reg [11:0] e0_a6[0:2*READERS-1];
  reg signed [20:0] e1_a6[0:2*READERS-1];
  reg [28:0] e2_a6[0:2*READERS-1];
  reg signed [27:0] f0_a6[0:2*READERS-1];
  reg signed [35:0] f1_a6[0:2*READERS-1];

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      s0_a6[r] <= s0_n[r];
      s1_a6[r] <= s1_n[r];
      s2_a6[r] <= s2_n[r];
      t0_a6[r] <= t0_n[r];
      t1_a6[r] <= t1_n[r];
    end
    for (k = 0; k < 2 * READERS; k = k + 1) begin
      e0_a6[k] <= e0_n[k];
      e1_a6[k] <= e1_n[k];
      e2_a6[k] <= e2_n[k];
      f0_a6[k] <= f0_n[k];
      f1_a6[k] <= f1_n[k];
    end
  end

  // --------------------------------------------------------------------------
  // A7: moments of the three fits: all windows, less the lowest, less the
  // highest of reader 0's set
  // --------------------------------------------------------------------------
  localparam integer FITS = 3;

  reg     [FITS*READERS*12-1:0] fs0_a7;
  reg     [FITS*READERS*21-1:0] fs1_a7;
  reg     [FITS*READERS*29-1:0] fs2_a7;
  reg     [FITS*READERS*28-1:0] ft0_a7;
  reg     [FITS*READERS*36-1:0] ft1_a7;
  reg     [   FITS*READERS-1:0] fused_a7;
  reg     [        READERS-1:0] held     [0:1];
  integer                       f;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      held[0][r] = 1'b0;
      held[1][r] = 1'b0;
      for (k = 0; k < WINS; k = k + 1) begin
        if (anchor_a3[0] == k[3:0]) held[0][r] = set_a3[r][k];
        if (top_a3 == k[3:0]) held[1][r] = set_a3[r][k];
      end
    end
  end

  always @(posedge clk) begin
    for (f = 0; f < FITS; f = f + 1) begin
      for (r = 0; r < READERS; r = r + 1) begin
        if (f == 0) begin
          fs0_a7[(f*READERS+r)*12+:12] <= s0_a6[r];
          fs1_a7[(f*READERS+r)*21+:21] <= s1_a6[r];
          fs2_a7[(f*READERS+r)*29+:29] <= s2_a6[r];
          ft0_a7[(f*READERS+r)*28+:28] <= t0_a6[r];
          ft1_a7[(f*READERS+r)*36+:36] <= t1_a6[r];
          fused_a7[f*READERS+r] <= (count_a3[r] >= 4'd2);
        end else begin
          fs0_a7[(f*READERS+r)*12+:12] <= s0_a6[r] - e0_a6[(f-1)*READERS+r];
          fs1_a7[(f*READERS+r)*21+:21] <= s1_a6[r] - e1_a6[(f-1)*READERS+r];
          fs2_a7[(f*READERS+r)*29+:29] <= s2_a6[r] - e2_a6[(f-1)*READERS+r];
          ft0_a7[(f*READERS+r)*28+:28] <= t0_a6[r] - f0_a6[(f-1)*READERS+r];
          ft1_a7[(f*READERS+r)*36+:36] <= t1_a6[r] - f1_a6[(f-1)*READERS+r];
          fused_a7[f*READERS+r] <= (count_a3[r] - {3'd0, held[f-1][r]} >= 4'd2);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // A8 to A12: the three fits side by side
  // --------------------------------------------------------------------------
  wire [FITS*32-1:0] slope;
  /* verilator lint_off UNUSEDSIGNAL */  // a fit without an end window has a slope whenever the full fit has
  wire [   FITS-1:0] slope_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gf;
  generate
    for (gf = 0; gf < FITS; gf = gf + 1) begin : g_fit
      kkp_itr_fit #(
          .READERS(READERS)
      ) u_fit (
          .clk     (clk),
          .s0      (fs0_a7[gf*READERS*12+:READERS*12]),
          .s1      (fs1_a7[gf*READERS*21+:READERS*21]),
          .s2      (fs2_a7[gf*READERS*29+:READERS*29]),
          .t0      (ft0_a7[gf*READERS*28+:READERS*28]),
          .t1      (ft1_a7[gf*READERS*36+:READERS*36]),
          .used    (fused_a7[gf*READERS+:READERS]),
          .slope   (slope[gf*32+:32]),
          .slope_ok(slope_ok[gf])
      );
    end
  endgenerate

  // Departure terms of the end windows from reader 0's moments without them,
  // ready long before the slopes
  reg signed [22:0] dep_a_a8[0:1];
  reg signed [28:0] dep_c_a8[0:1];
  reg [11:0] dep_s0_a8[0:1];
  reg signed [22:0] dep_a_n[0:1];
  reg signed [28:0] dep_c_n[0:1];
  reg signed [12:0] s0_e;
  reg signed [20:0] s1_e;
  reg signed [27:0] t0_e;
  /* verilator lint_off UNUSEDSIGNAL */  // an index of reader 0's windows
  integer end_e;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [9:0] x_e;
  reg signed [15:0] psi_e;

  always @(*) begin
    for (e = 0; e < 2; e = e + 1) begin
      end_e = (e == 0) ? {28'd0, anchor_a3[0]} : {28'd0, top_a3};
      x_e   = 10'sd0;
      psi_e = 16'sd0;
      for (k = 0; k < WINS; k = k + 1) begin
        if (end_e == k) begin
          x_e   = x_a3[k];
          psi_e = psi_a3[k];
        end
      end
      s0_e       = $signed({1'b0, fs0_a7[(e+1)*READERS*12+:12]});
      s1_e       = $signed(fs1_a7[(e+1)*READERS*21+:21]);
      t0_e       = $signed(ft0_a7[(e+1)*READERS*28+:28]);
      dep_a_n[e] = s0_e * x_e - $signed({{2{s1_e[20]}}, s1_e});
      dep_c_n[e] = s0_e * psi_e - $signed({t0_e[27], t0_e});
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_s0_a8[e] <= fs0_a7[(e+1)*READERS*12+:12];
      dep_a_a8[e]  <= dep_a_n[e];
      dep_c_a8[e]  <= dep_c_n[e];
    end
  end

  // --------------------------------------------------------------------------
  // A13 to A15: outlier test of the end windows
  // --------------------------------------------------------------------------
  reg signed [54:0] dep_p_a13[0:1];

  always @(posedge clk) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_p_a13[e] <= $signed(slope[(e+1)*32+:32]) * dep_a_a8[e];
    end
  end

  reg signed [40:0] dep_full[0:1];
  reg [40:0] dep_abs[0:1];
  /* verilator lint_off UNUSEDSIGNAL */  // the shifted product stays within 41 bits
  reg signed [54:0] dep_sh[0:1];
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // a departure stays below 2^40
  reg [40:0] dep_abs_a14[0:1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] out_a14;

  always @(*) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_sh[e]   = dep_p_a13[e] >>> 15;
      dep_full[e] = $signed({{12{dep_c_a8[e][28]}}, dep_c_a8[e]}) - $signed(dep_sh[e][40:0]);
      dep_abs[e]  = dep_full[e][40] ? $unsigned(-dep_full[e]) : $unsigned(dep_full[e]);
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < 2; e = e + 1) begin
      dep_abs_a14[e] <= dep_abs[e];
      out_a14[e]     <= dep_abs[e] > {19'd0, dep_s0_a8[e], 10'd0};
    end
  end

  reg [1:0] pick_a15;
  reg [51:0] cross_lo;
  reg [51:0] cross_hi;
  reg dropping;

  always @(*) begin
    cross_lo = dep_abs_a14[0][39:0] * dep_s0_a8[1];
    cross_hi = dep_abs_a14[1][39:0] * dep_s0_a8[0];
    dropping = slope_ok[0] && (count_a3[0] >= 4'd3);
  end

  always @(posedge clk) begin
    if (!dropping) pick_a15 <= 2'd0;
    else if (out_a14[0] && out_a14[1]) pick_a15 <= (cross_lo >= cross_hi) ? 2'd1 : 2'd2;
    else if (out_a14[0]) pick_a15 <= 2'd1;
    else if (out_a14[1]) pick_a15 <= 2'd2;
    else pick_a15 <= 2'd0;
  end

  // --------------------------------------------------------------------------
  // A16: the chosen fit and reader 0's moments of it
  // --------------------------------------------------------------------------
  reg signed [    31:0] bq_a16;
  reg        [    11:0] s0_a16;
  reg signed [    20:0] s1_a16;
  reg signed [    27:0] t0_a16;
  reg        [     3:0] phase_a16;
  reg                   phase_ok_a16;
  reg                   valid_a16;

  // Phase window: the highest guaranteed window left in the set, else the
  // highest window left
  /* verilator lint_off UNUSEDSIGNAL */  // only the guaranteed windows are looked at
  reg        [WINS-1:0] set_left;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [     3:0] phase_n;

  always @(*) begin
    set_left = set_a3[0];
    for (k = 0; k < WINS; k = k + 1) begin
      if ((pick_a15 == 2'd1 && anchor_a3[0] == k[3:0]) || (pick_a15 == 2'd2 && top_a3 == k[3:0])) begin
        set_left[k] = 1'b0;
      end
    end
    if (set_left[6]) phase_n = 4'd6;
    else if (set_left[5]) phase_n = 4'd5;
    else if (set_left[4]) phase_n = 4'd4;
    else if (pick_a15 == 2'd2) phase_n = next_a3;
    else phase_n = top_a3;
  end

  always @(posedge clk) begin
    // pick_a15 never reaches 3, and the case keeps every read in range
    case (pick_a15)
      2'd1: begin
        bq_a16 <= $signed(slope[32+:32]);
        s0_a16 <= fs0_a7[READERS*12+:12];
        s1_a16 <= $signed(fs1_a7[READERS*21+:21]);
        t0_a16 <= $signed(ft0_a7[READERS*28+:28]);
      end
      2'd2: begin
        bq_a16 <= $signed(slope[64+:32]);
        s0_a16 <= fs0_a7[2*READERS*12+:12];
        s1_a16 <= $signed(fs1_a7[2*READERS*21+:21]);
        t0_a16 <= $signed(ft0_a7[2*READERS*28+:28]);
      end
      default: begin
        bq_a16 <= $signed(slope[31:0]);
        s0_a16 <= fs0_a7[11:0];
        s1_a16 <= $signed(fs1_a7[20:0]);
        t0_a16 <= $signed(ft0_a7[27:0]);
      end
    endcase
    phase_a16    <= phase_n;
    phase_ok_a16 <= (count_a3[0] != 4'd0);
    valid_a16    <= slope_ok[0];
  end

  // --------------------------------------------------------------------------
  // A17 to A20: frequency load, fitted angle at the phase window
  // --------------------------------------------------------------------------
  wire [15:0] recip_s0;
  wire [ 3:0] s0_lead;

  kkp_itr_lead_recip #(
      .WIDTH (12),
      .LEAD_W(4)
  ) u_recip_s0 (
      .value(s0_a16),
      .lead (s0_lead),
      .recip(recip_s0)
  );

  reg signed [22:0] ap_a17;
  reg [15:0] rs_a17;
  reg [3:0] es_a17;
  reg [11:0] s0_a17;
  reg [10:0] sc_a17;
  /* verilator lint_off UNUSEDSIGNAL */  // the square of the step is kept to 2^-22
  reg [47:0] sq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [24:0] sq_a17;
  /* verilator lint_off UNUSEDSIGNAL */  // positions within the set differ by less than 512
  reg [IDX_W-1:0] xp_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    xp_diff = wstart[phase_a16] - wstart[anchor_a3[0]];
    sq_full = step_e * step_e;
  end

  always @(posedge clk) begin
    ap_a17 <= $signed({1'b0, s0_a16}) * $signed(xp_diff[9:0]) - $signed({{2{s1_a16[20]}}, s1_a16});
    rs_a17 <= recip_s0;
    es_a17 <= s0_lead;
    s0_a17 <= s0_a16;
    sc_a17 <= wstart[phase_a16] + 11'd16 + (lead_reader ? {{6{win_shift[4]}}, win_shift} : 11'd0);
    sq_a17 <= sq_full[46:22];
  end

  reg signed [54:0] gp_a18;
  reg signed [57:0] fp_a18;
  // One Newton step on the table's reciprocal of S0, whose 0.78% error would
  // otherwise scale the angle the fitted line adds to the anchor's
  /* verilator lint_off UNUSEDSIGNAL */  // the product over 2^e stays within 17 bits
  reg [27:0] sr_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [16:0] sr_a18;

  always @(*) begin
    sr_full = ({16'd0, s0_a17} * {12'd0, rs_a17}) >> es_a17;
  end

  always @(posedge clk) begin
    gp_a18 <= bq_a16 * ap_a17;
    fp_a18 <= bq_a16 * $signed({1'b0, sq_a17});
    sr_a18 <= sr_full[16:0];
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the refined reciprocal keeps bits 30:15
  reg [32:0] rn_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] rn_a19;

  always @(*) begin
    rn_full = {17'd0, rs_a17} * ({16'd0, 17'h1_0000} - {16'd0, sr_a18});
  end

  always @(posedge clk) begin
    rn_a19 <= rn_full[30:15];
  end

  reg signed  [40:0] g_a19;
  reg signed  [27:0] integ_a19;
  reg signed  [38:0] f_neg;
  wire signed [27:0] limit = $signed({1'b0, step_e, 3'd0});
  /* verilator lint_off UNUSEDSIGNAL */  // both shifted products stay within the bits kept
  reg signed  [57:0] fp_sh;
  reg signed  [54:0] gp_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    fp_sh = fp_a18 >>> 19;
    gp_sh = gp_a18 >>> 15;
    f_neg = -$signed(fp_sh[38:0]);
  end

  always @(posedge clk) begin
    g_a19 <= $signed({{13{t0_a16[27]}}, t0_a16}) + $signed(gp_sh[40:0]);
    if (!valid_a16) integ_a19 <= 28'sd0;
    else if (f_neg > $signed({{11{limit[27]}}, limit})) integ_a19 <= limit;
    else if (f_neg < -$signed({{11{limit[27]}}, limit})) integ_a19 <= -limit;
    else integ_a19 <= f_neg[27:0];
  end

  reg signed [56:0] gr_a20;
  reg [24:0] step_a20;
  reg [25:0] step_sum;

  always @(*) begin
    step_sum = {2'b00, step_e} + $unsigned({{8{integ_a19[27]}}, integ_a19[27:10]});
  end

  always @(posedge clk) begin
    gr_a20   <= g_a19 * $signed({1'b0, rn_a19});
    step_a20 <= (step_sum < STEP_MIN) ? STEP_MIN[24:0] : step_sum[24:0];
  end

  // --------------------------------------------------------------------------
  // A21 to A25: preamble phase at the window centre, start position, step
  // multiples
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // the phase of the centre wraps modulo one turn
  reg [34:0] phc;
  reg [56:0] gr_sh;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // four times the phase wraps
  reg [15:0] psi_a21;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [34:0] kc_a21;

  always @(*) begin
    phc   = {24'd0, sc_a17} * {11'd0, inc};
    gr_sh = $unsigned(gr_a20 >>> ({1'b0, es_a17} + 5'd15));
  end

  always @(posedge clk) begin
    psi_a21 <= angv[{1'b0, anchor_a3[0]}] + gr_sh[15:0] + phc[23:8];
    kc_a21  <= {24'd0, sc_a17} * {11'd0, ratio_e};
  end

  reg [15:0] u_n;
  /* verilator lint_off UNUSEDSIGNAL */  // the baud count keeps bits 31:24
  reg [34:0] k_w;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [24:0] uk_a22;

  always @(*) begin
    u_n = 16'h8000 - {psi_a21[13:0], 2'b00};
    k_w = kc_a21 + {11'd0, u_n, 8'd0};
  end

  always @(posedge clk) begin
    uk_a22 <= $signed({9'd0, u_n}) - $signed({1'b0, k_w[31:24], 16'd0});
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the product is kept to 2^-22 and the start lies below 2^27
  reg signed [50:0] ps_full;
  reg signed [33:0] p_plus;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [33:0] pos_a23;
  reg [26:0] pos_n;
  reg [27:0] mul_w;
  reg [LANES*28-1:0] mul_n;

  always @(*) begin
    ps_full = $signed({{26{uk_a22[24]}}, uk_a22}) * $signed({26'd0, step_a20});
  end

  always @(posedge clk) begin
    pos_a23 <= $signed({1'b0, sc_a17, 22'd0}) + $signed(ps_full[49:16]);
  end

  always @(*) begin
    p_plus = pos_a23[33] ? pos_a23 + $signed({9'd0, step_a20}) : pos_a23;
    pos_n  = phase_ok_a16 ? p_plus[26:0] + POS_BASE : POS_BASE;
    for (l = 0; l < LANES; l = l + 1) begin
      mul_w = {3'd0, step_a20} * (l[27:0] + 28'd1);
      mul_n[l*28+:28] = mul_w;
    end
  end

  reg [26:0] pos_a24;
  reg [LANES*28-1:0] mul_a24;

  always @(posedge clk) begin
    pos_a24 <= pos_n;
    mul_a24 <= mul_n;
  end

  // --------------------------------------------------------------------------
  // A1 to A4: gain
  // --------------------------------------------------------------------------
  wire [READERS*16-1:0] recip;

  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_recip
      /* verilator lint_off UNUSEDSIGNAL */  // six bits below the leading one index the table
      wire [22:0] mr_sh = mr_a1[gr] >> (lead_a1[gr] - 5'd6);
      /* verilator lint_on UNUSEDSIGNAL */
      kkp_itr_recip u_recip (
          .index(mr_sh[5:0]),
          .recip(recip[gr*16+:16])
      );
    end
  endgenerate

  reg [24:0] gp_a2[0:READERS-1];
  reg [15:0] gain_a3[0:READERS-1];
  reg [READERS-1:0] gain_ok_a3;
  reg [38:0] gfull;
  reg [38:0] gshift[0:READERS-1];

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gfull     = {14'd0, gp_a2[r]} * 39'd13385;
      gshift[r] = gfull >> (lead_a1[r] + 5'd7);
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gp_a2[r] <= {16'd0, pref} * {9'd0, recip[r*16+:16]};
      gain_a3[r] <= (gshift[r] > 39'd65535) ? 16'hFFFF : gshift[r][15:0];
      gain_ok_a3[r] <= good_a1[r] && (pref != 9'd0) && (mr_a1[r] >= 23'd64);
    end
  end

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
        for (r = 0; r < READERS; r = r + 1) begin
          acq_dc_ok[r]       <= good_a1[r];
          acq_dc[r*14+:14]   <= dc_a1[r];
          acq_gain_ok[r]     <= gain_ok_a3[r];
          acq_gain[r*16+:16] <= gain_a3[r];
        end
      end
    end
  end

endmodule
