// ============================================================================
// kkp_itr_est_set.v : window sets and moments of the fits
// ============================================================================

module kkp_itr_est_set #(
    parameter integer READERS = 2
) (
    input  wire                     clk,
    input  wire [        16*11-1:0] win_start,
    input  wire [READERS*16*23-1:0] view_mag,
    input  wire [READERS*16*16-1:0] view_ang,
    input  wire [   11*READERS-1:0] view_bad,
    output reg  [ 3*READERS*12-1:0] fs0_a7,
    output reg  [ 3*READERS*21-1:0] fs1_a7,
    output reg  [ 3*READERS*29-1:0] fs2_a7,
    output reg  [ 3*READERS*28-1:0] ft0_a7,
    output reg  [ 3*READERS*36-1:0] ft1_a7,
    output reg  [    3*READERS-1:0] fused_a7,
    output wire [              3:0] lead_anchor_a3,
    output wire [              3:0] lead_count_a3,
    output wire [             10:0] lead_set_a3,
    output reg  [        11*10-1:0] lead_x_a3,
    output reg  [        11*16-1:0] lead_psi_a3,
    output reg  [              3:0] top_a3,
    output reg  [              3:0] next_a3,
    output reg  [              3:0] ref_win_a3,
    output reg                      ref_ok_a3
);

  localparam integer IDX_W = 11;
  localparam integer WINS = 11;
  localparam integer MAX_SPLIT = 6;
  localparam integer SLOTS = 16;
  localparam integer FITS = 3;
  localparam signed [15:0] PHASE_TOL = 16'sd4096;

  integer               r;
  integer               k;
  integer               b;
  integer               e;
  integer               f;

  // --------------------------------------------------------------------------
  // Window starts and the lead-first vectors
  // --------------------------------------------------------------------------
  reg     [  IDX_W-1:0] wstart[        0:SLOTS-1];
  reg     [       22:0] magv  [0:READERS*SLOTS-1];
  reg     [       15:0] angv  [0:READERS*SLOTS-1];
  reg     [READERS-1:0] badv  [         0:WINS-1];

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      wstart[k] = win_start[k*IDX_W+:IDX_W];
    end
    for (k = 0; k < READERS * SLOTS; k = k + 1) begin
      magv[k] = view_mag[k*23+:23];
      angv[k] = view_ang[k*16+:16];
    end
    for (k = 0; k < WINS; k = k + 1) begin
      badv[k] = view_bad[k*READERS+:READERS];
    end
  end

  // --------------------------------------------------------------------------
  // A1: guaranteed windows, reference magnitude and window
  // --------------------------------------------------------------------------
  reg [ 2:0] in_b;
  reg [ 3:0] lo;
  reg [ 3:0] hi;
  reg [ 1:0] nb;
  reg [22:0] mref;
  reg [22:0] mmin;
  reg [22:0] mmax_lo;
  reg [22:0] mmax_hi;
  reg [ 3:0] kmax_lo;
  reg [ 3:0] kmax_hi;
  reg [ 3:0] kref;
  reg [15:0] dspan;
  reg [15:0] dstep;

  always @(*) begin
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
    kmax_lo = 4'd0;
    for (k = 0; k < MAX_SPLIT; k = k + 1) begin
      if (!badv[k][0] && magv[k] > mmax_lo) begin
        mmax_lo = magv[k];
        kmax_lo = k[3:0];
      end
    end
    mmax_hi = 23'd0;
    kmax_hi = 4'd0;
    for (k = MAX_SPLIT; k < WINS; k = k + 1) begin
      if (!badv[k][0] && magv[k] > mmax_hi) begin
        mmax_hi = magv[k];
        kmax_hi = k[3:0];
      end
    end
    mref  = (nb != 2'd0) ? mmin : (mmax_hi > mmax_lo) ? mmax_hi : mmax_lo;
    kref  = (mmax_hi > mmax_lo) ? kmax_hi : kmax_lo;
    dspan = angv[{28'd0, hi}] - angv[{28'd0, lo}];
    dstep = (hi - lo == 4'd2) ? {dspan[15], dspan[15:1]} : dspan;
  end

  reg [ 3:0] lo_a1;
  reg [ 1:0] nb_a1;
  reg [22:0] mref_a1;
  reg [15:0] dstep_a1;
  reg [ 3:0] ref_win_a1;

  always @(posedge clk) begin
    lo_a1      <= lo;
    nb_a1      <= nb;
    mref_a1    <= mref;
    dstep_a1   <= dstep;
    ref_win_a1 <= kref;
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
      pred  = angv[{28'd0, lo_a1}] + dstep_a1 * $unsigned({{11{dk[4]}}, dk});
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

  reg [WINS-1:0] set_a2     [0:READERS-1];
  reg [     4:0] shift_a2;
  reg [     3:0] ref_win_a2;
  reg            no_base_a2;

  always @(posedge clk) begin
    set_a2[0] <= set0;
    if (READERS > 1) set_a2[READERS-1] <= set1;
    shift_a2   <= shift;
    ref_win_a2 <= ref_win_a1;
    no_base_a2 <= (nb_a1 == 2'd0);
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
        psi_n[r*WINS+k] = $signed(angv[r*SLOTS+k] - angv[r*SLOTS+{28'd0, anchor[r]}]);
        wfull           = magv[r*SLOTS+k] >> shift_a2;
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
    top_a3     <= top;
    next_a3    <= next;
    ref_win_a3 <= ref_win_a2;
    ref_ok_a3  <= no_base_a2 && (count[0] >= 4'd2);
  end

  // Lead reader's terms for the outlier test
  assign lead_anchor_a3 = anchor_a3[0];
  assign lead_count_a3  = count_a3[0];
  assign lead_set_a3    = set_a3[0];

  always @(*) begin
    for (k = 0; k < WINS; k = k + 1) begin
      lead_x_a3[k*10+:10]   = x_a3[k];
      lead_psi_a3[k*16+:16] = psi_a3[k];
    end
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
  reg [READERS-1:0] held[0:1];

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

endmodule
