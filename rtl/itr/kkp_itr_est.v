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
    output reg  [               24:0] acq_step,
    output reg  [       LANES*28-1:0] acq_mul
);

  localparam integer IDX_W = 11;
  localparam integer WINS = 7;
  // Window 6 starts half a slot after window 3; window 5 still closes last
  localparam integer HALF = 6;
  localparam integer LAST = 5;
  localparam integer SLOTS = 8;
  localparam integer POST = 9;
  localparam [26:0] POS_BASE = 27'h0C0_0000;
  localparam [25:0] STEP_MIN = 26'h040_4000;
  localparam signed [47:0] INTEG_MAX = 48'sd134217727;
  localparam signed [47:0] INTEG_MIN = -48'sd134217728;
  localparam signed [15:0] PHASE_TOL = 16'sd4096;

  integer                    l;
  integer                    r;
  integer                    k;
  integer                    b;


  // --------------------------------------------------------------------------
  // Window sums
  // --------------------------------------------------------------------------
  wire    [ SLOTS*IDX_W-1:0] win_start;
  wire    [            23:0] inc;
  wire                       est_ok;
  wire                       sof_e2;
  wire    [WINS*READERS-1:0] win_bad;
  wire                       fdone;
  wire                       vld_e4;
  wire    [             2:0] tag_e4;
  wire    [  READERS*21-1:0] ci_e4;
  wire    [  READERS*21-1:0] cq_e4;
  wire    [  READERS*13-1:0] x_e4;

  kkp_itr_est_win #(
      .READERS(READERS),
      .LANES  (LANES)
  ) u_win (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .ratio    (ratio),
      .ratio_ok (ratio_ok),
      .ta_gb    (ta_gb),
      .raw_smp  (raw_smp),
      .raw_ext  (raw_ext),
      .raw_sof  (raw_sof),
      .win_start(win_start),
      .win_inc  (inc),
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
  wire [ READERS*3-1:0] cd_tag;
  wire [READERS*23-1:0] cd_mag;
  wire [READERS*16-1:0] cd_ang;

  genvar gr;
  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_cordic
      kkp_itr_cordic #(
          .TAG_W(3)
      ) u_cordic (
          .clk    (clk),
          .rst_n  (rst_n),
          .in_vld (vld_e4),
          .in_tag (tag_e4),
          .in_i   (ci_e4[gr*21+:21]),
          .in_q   (cq_e4[gr*21+:21]),
          .out_vld(cd_vld[gr]),
          .out_tag(cd_tag[gr*3+:3]),
          .out_mag(cd_mag[gr*23+:23]),
          .out_ang(cd_ang[gr*16+:16])
      );
    end
  endgenerate

  // Vectors by {reader, window}
  reg [22:0] mag[0:15];
  reg [15:0] ang[0:15];
  reg [12:0] sx2[0:READERS-1];
  reg [12:0] sx3[0:READERS-1];

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < WINS; k = k + 1) begin
        if (cd_vld[r] && cd_tag[r*3+:3] == k[2:0]) begin
          mag[{r[0], k[2:0]}] <= cd_mag[r*23+:23];
          ang[{r[0], k[2:0]}] <= cd_ang[r*16+:16];
        end
      end
      if (vld_e4 && tag_e4 == 3'd2) sx2[r] <= x_e4[r*13+:13];
      if (vld_e4 && tag_e4 == 3'd3) sx3[r] <= x_e4[r*13+:13];
    end
  end

  // Every window's vector and every flag must be in
  reg  have_last;
  reg  started;
  wire start = have_last & fdone & ~started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last <= 1'b0;
      started   <= 1'b0;
    end else begin
      if (sof_e2) have_last <= 1'b0;
      else if (cd_vld[0] && cd_tag[2:0] == 3'd5) have_last <= 1'b1;
      if (sof_e2) started <= 1'b0;
      else if (start) started <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // P1: guaranteed windows, preamble run, gain and DC inputs
  // --------------------------------------------------------------------------
  // Windows 2 and 3 always lie in the preamble. Windows 1 and 0 before them,
  // and 4 and 5 after them, join the run when they are clean, strong and in
  // phase with the preamble.
  reg [READERS-1:0] g2;
  reg [READERS-1:0] g3;
  reg [       22:0] mr      [0:READERS-1];
  reg [       13:0] xs2     [0:READERS-1];
  reg [        4:0] lead    [0:READERS-1];
  /* verilator lint_off UNUSEDSIGNAL */  // the mean of two magnitudes drops its last bit
  reg [       23:0] msum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [       22:0] mref;
  reg [       22:0] mthr;
  // A window tested on its magnitude alone must be nearly whole preamble
  reg [       22:0] mstrict;
  reg [       15:0] dslot;
  reg [       15:0] pred;
  reg [       15:0] pdev;
  /* verilator lint_off UNUSEDSIGNAL */  // the guaranteed windows are never tested for the run
  reg [   WINS-1:0] accept;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [        2:0] first;
  reg [        2:0] last;
  reg               core;
  reg               half;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      g2[r] = ~bad[2][r] & ~bad[2][0];
      g3[r] = ~bad[3][r] & ~bad[3][0];
      msum  = {1'b0, mag[{r[0], 3'd2}]} + {1'b0, mag[{r[0], 3'd3}]};
      if (g2[r] && g3[r]) begin
        mr[r]  = msum[23:1];
        xs2[r] = $unsigned($signed({sx2[r][12], sx2[r]}) + $signed({sx3[r][12], sx3[r]}));
      end else if (g3[r]) begin
        mr[r]  = mag[{r[0], 3'd3}];
        xs2[r] = {sx3[r], 1'b0};
      end else begin
        mr[r]  = mag[{r[0], 3'd2}];
        xs2[r] = {sx2[r], 1'b0};
      end
      lead[r] = 5'd0;
      for (b = 0; b < 23; b = b + 1) begin
        if (mr[r][b]) lead[r] = b[4:0];
      end
    end

    // Both guaranteed windows clean: the run grows on both sides. One of them
    // flagged (an asperity over half the preamble): the run grows away from it.
    core = g2[0] & g3[0];
    half = 1'b0;
    if (core) mref = (mag[2] < mag[3]) ? mag[2] : mag[3];
    else if (g3[0]) mref = mag[3];
    else mref = mag[2];
    mthr = mref - {2'd0, mref[22:2]};
    mstrict = mref - {4'd0, mref[22:4]};
    if (core) dslot = ang[3] - ang[2];
    else if (g3[0]) dslot = ang[4] - ang[3];
    else dslot = ang[2] - ang[1];
    for (k = 0; k < WINS; k = k + 1) begin
      pred = (core || !g3[0]) ? ang[2] + dslot * (k[15:0] - 16'd2)
                              : ang[3] + dslot * (k[15:0] - 16'd3);
      pdev = ang[k] - pred;
      accept[k] = !bad[k][0] && (mag[k] >= mthr) && ($signed(pdev) <= PHASE_TOL) &&
          ($signed(pdev) >= -PHASE_TOL);
    end
    if (core) begin
      first = 3'd2;
      if (accept[1]) first = 3'd1;
      if (accept[1] && accept[0]) first = 3'd0;
      last = 3'd3;
      if (accept[4]) last = 3'd4;
      if (accept[4] && accept[5]) last = 3'd5;
    end else if (g3[0]) begin
      // window 4 sets the slot advance, so only its magnitude is checked
      first = 3'd3;
      last  = 3'd3;
      if (!bad[4][0] && mag[4] >= mstrict) last = 3'd4;
      if (last == 3'd4 && accept[5]) last = 3'd5;
      // Window 4 runs past the preamble or holds flags: window 6, half a slot
      // after window 3, gives the advance
      half = (last == 3'd3) && !bad[HALF][0] && (mag[HALF] >= mstrict);
    end else begin
      first = 3'd2;
      last  = 3'd2;
      if (!bad[1][0] && mag[1] >= mstrict) first = 3'd1;
      if (first == 3'd1 && accept[0]) first = 3'd0;
    end
  end

  reg [READERS-1:0] good2_p1;
  reg [READERS-1:0] good3_p1;
  reg [       22:0] mr_p1      [0:READERS-1];
  reg [       13:0] dc_p1      [0:READERS-1];
  reg [        4:0] lead_p1    [0:READERS-1];
  reg [        2:0] first_p1;
  reg [        2:0] last_p1;
  reg               core_p1;
  reg               half_p1;
  reg               ph_ok_p1;
  reg [        2:0] anchor_p1;
  reg [READERS-1:0] span_ok_p1;

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mr_p1[r] <= mr[r];
      dc_p1[r] <= xs2[r];
      lead_p1[r] <= lead[r];
      span_ok_p1[r] <= 1'b1;
      for (k = 0; k < WINS; k = k + 1) begin
        if (k[2:0] >= first && k[2:0] <= last && bad[k][r]) span_ok_p1[r] <= 1'b0;
      end
      if (half && bad[HALF][r]) span_ok_p1[r] <= 1'b0;
    end
    good2_p1  <= g2;
    good3_p1  <= g3;
    first_p1  <= first;
    last_p1   <= half ? HALF[2:0] : last;
    core_p1   <= (g2[0] | g3[0]) && (last != first);
    half_p1   <= half;
    ph_ok_p1  <= g2[0] | g3[0];
    anchor_p1 <= half ? HALF[2:0] : last;
  end

  // --------------------------------------------------------------------------
  // P2: phase advance over the run, spacing, anchor phase
  // --------------------------------------------------------------------------
  reg [16:0] dsum;
  reg [15:0] ddif;
  reg [ 1:0] dcnt;
  reg [15:0] th;
  reg [ 8:0] sc;
  reg [ 2:0] m;
  reg [17:0] inv_m;
  reg [ 7:0] span_bits;
  reg [10:0] spacing;

  always @(*) begin
    dsum = 17'd0;
    dcnt = 2'd0;
    ddif = 16'd0;
    for (r = 0; r < READERS; r = r + 1) begin
      if (span_ok_p1[r] && (core_p1 || half_p1)) begin
        ddif = ang[{r[0], last_p1}] - ang[{r[0], first_p1}];
        dsum = dsum + {ddif[15], ddif};
        dcnt = dcnt + 2'd1;
      end
    end
    th   = ang[{1'b0, anchor_p1}];
    sc   = wstart[anchor_p1][8:0] + 9'd16;
    m    = last_p1 - first_p1;
    spacing = wstart[last_p1] - wstart[first_p1];
    span_bits = {m, 5'd0};
    case (m)
      3'd1:    inv_m = 18'd65536;
      3'd2:    inv_m = 18'd32768;
      3'd3:    inv_m = 18'd21845;
      3'd4:    inv_m = 18'd16384;
      default: inv_m = 18'd13107;
    endcase
    if (half_p1) begin
      span_bits = 8'd16;
      inv_m     = 18'd131072;
    end
  end

  reg [15:0] d0_p2;
  reg [ 2:0] m_p2;
  reg        avg_ok_p2;
  reg [15:0] dth_p2;
  reg        fr_ok_p2;
  reg [15:0] th_p2;
  reg [ 8:0] sc_p2;
  reg [ 7:0] span_p2;
  reg [17:0] inv_m_p2;
  reg [10:0] spacing_p2;

  always @(posedge clk) begin
    d0_p2      <= ang[{1'b0, last_p1}] - ang[{1'b0, first_p1}];
    m_p2       <= m;
    avg_ok_p2  <= ~half_p1;
    dth_p2     <= (dcnt == 2'd2) ? dsum[16:1] : dsum[15:0];
    fr_ok_p2   <= (core_p1 || half_p1) && span_ok_p1[0];
    th_p2      <= th;
    sc_p2      <= sc;
    span_p2    <= span_bits;
    inv_m_p2   <= inv_m;
    spacing_p2 <= spacing;
  end

  // --------------------------------------------------------------------------
  // P3: reciprocal, frequency products, preamble phase at the anchor
  // --------------------------------------------------------------------------
  wire [READERS*16-1:0] recip;

  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_recip
      /* verilator lint_off UNUSEDSIGNAL */  // six bits below the leading one index the table
      wire [22:0] mr_sh = mr_p1[gr] >> (lead_p1[gr] - 5'd6);
      /* verilator lint_on UNUSEDSIGNAL */
      kkp_itr_recip u_recip (
          .index(mr_sh[5:0]),
          .recip(recip[gr*16+:16])
      );
    end
  endgenerate

  reg [24:0] gp_p3[0:READERS-1];
  // dth / m in P3, times the step in P4, negated in P5
  reg signed [33:0] fq_p3;
  reg [23:0] step_p3;
  reg signed [33:0] err_p3;
  reg [15:0] psi_p3;
  reg [32:0] k_p3;
  /* verilator lint_off UNUSEDSIGNAL */  // the phase of the anchor wraps modulo one turn
  reg [32:0] phc;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [33:0] span_x;
  reg signed [33:0] span_d;

  always @(*) begin
    phc    = {24'd0, sc_p2} * {9'd0, inc};
    span_x = $signed({10'd0, step}) * $signed({26'd0, span_p2});
    span_d = $signed({1'b0, spacing_p2, 22'd0});
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the advance per slot keeps bits 31:16 of the product
  reg signed [33:0] ds_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [15:0] ds_p3;

  always @(*) begin
    ds_full = $signed({{18{d0_p2[15]}}, d0_p2}) * $signed({16'd0, inv_m_p2});
  end

  always @(posedge clk) begin
    ds_p3 <= ds_full[31:16];
    for (r = 0; r < READERS; r = r + 1) begin
      gp_p3[r] <= {16'd0, pref} * {9'd0, recip[r*16+:16]};
    end
    fq_p3 <= $signed({{18{dth_p2[15]}}, dth_p2}) * $signed({16'd0, inv_m_p2});
    step_p3 <= step;
    err_p3 <= span_x - span_d;
    psi_p3 <= th_p2 + phc[23:8];
    k_p3 <= {24'd0, sc_p2} * {9'd0, ratio};
  end

  // --------------------------------------------------------------------------
  // P4: gain, first frequency estimate, spacing correction, baud fraction
  // --------------------------------------------------------------------------
  reg [15:0] gain_n[0:READERS-1];
  reg [READERS-1:0] gain_ok_n;
  reg [38:0] gfull;
  reg [38:0] gshift;
  /* verilator lint_off UNUSEDSIGNAL */  // products keep the bits the formulas name
  reg signed [57:0] ct_full;
  reg [33:0] k_w;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] u_n;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gfull = {14'd0, gp_p3[r]} * 39'd13385;
      gshift = gfull >> (lead_p1[r] + 5'd7);
      gain_n[r] = (gshift > 39'd65535) ? 16'hFFFF : gshift[15:0];
      gain_ok_n[r] = (good2_p1[r] | good3_p1[r]) && (pref != 9'd0) && (mr_p1[r] >= 23'd64);
    end
    ct_full = $signed({{24{err_p3[33]}}, err_p3}) * $signed({34'd0, ratio});
  end

  reg [15:0] gain_p4[0:READERS-1];
  reg [READERS-1:0] gain_ok_p4;
  reg signed [57:0] fq_p4;
  reg signed [22:0] ct_p4;

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gain_p4[r] <= gain_n[r];
    end
    gain_ok_p4 <= gain_ok_n;
    fq_p4      <= $signed({{24{fq_p3[33]}}, fq_p3}) * $signed({34'd0, step_p3});
    ct_p4      <= $signed(ct_full[57:35]);
  end

  // --------------------------------------------------------------------------
  // P4 to P6: run-averaged anchor phase, baud fraction
  // --------------------------------------------------------------------------
  // Each run window's angle is moved to the anchor along reader 0's advance
  // per slot, and the residues are averaged.
  reg        [ 2:0] back;
  reg        [15:0] e_k;
  reg signed [18:0] esum;
  reg        [15:0] invn;

  always @(*) begin
    esum = 19'sd0;
    for (k = 0; k < LAST + 1; k = k + 1) begin
      back = last_p1 - k[2:0];
      e_k  = ang[{1'b0, k[2:0]}] + $unsigned(ds_p3) * {13'd0, back} - ang[{1'b0, last_p1}];
      if (avg_ok_p2 && k[2:0] >= first_p1 && k[2:0] <= last_p1) begin
        esum = esum + $signed({{3{e_k[15]}}, e_k});
      end
    end
    case (m_p2)
      3'd1:    invn = 16'd32768;
      3'd2:    invn = 16'd21845;
      3'd3:    invn = 16'd16384;
      3'd4:    invn = 16'd13107;
      3'd5:    invn = 16'd10923;
      default: invn = 16'd0;
    endcase
  end

  reg signed [18:0] esum_p4;
  reg        [15:0] invn_p4;
  reg        [15:0] psi_p4;

  always @(posedge clk) begin
    esum_p4 <= esum;
    invn_p4 <= invn;
    psi_p4  <= psi_p3;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the mean keeps bits 31:16, and four times the phase wraps
  reg signed [35:0] avg_full;
  reg        [15:0] psi_p5;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    avg_full = $signed({{17{esum_p4[18]}}, esum_p4}) * $signed({20'd0, invn_p4});
  end

  always @(posedge clk) begin
    psi_p5 <= psi_p4 + avg_full[31:16];
  end

  reg [15:0] u_p6;
  reg [ 7:0] kk_p6;

  always @(*) begin
    u_n = 16'h8000 - {psi_p5[13:0], 2'b00};
    k_w = {1'b0, k_p3} + {10'd0, u_n, 8'd0};
  end

  always @(posedge clk) begin
    u_p6  <= u_n;
    kk_p6 <= k_w[31:24];
  end

  // --------------------------------------------------------------------------
  // P5: correction factor; P6: integrator load
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // products keep the bits the formulas name
  reg signed [41:0] cm_full;
  reg signed [50:0] it_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [17:0] cq_p5;
  reg signed [32:0] dstep_p5;
  /* verilator lint_off UNUSEDSIGNAL */  // the first estimate is kept to 2^-32
  reg signed [57:0] fq_neg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [47:0] it_w;
  reg signed [27:0] integ_n;

  always @(*) begin
    cm_full = $signed({{19{ct_p4[22]}}, ct_p4}) * $signed({24'd0, inv_m_p2});
    fq_neg  = -fq_p4;
  end

  always @(posedge clk) begin
    cq_p5    <= 18'sd65536 + $signed(cm_full[33:16]);
    dstep_p5 <= $signed(fq_neg[57:25]);
  end

  always @(*) begin
    it_full = $signed({{18{dstep_p5[32]}}, dstep_p5}) * $signed({{33{cq_p5[17]}}, cq_p5});
    it_w    = $signed({{13{it_full[50]}}, it_full[50:16]});
    if (!fr_ok_p2) integ_n = 28'sd0;
    else if (it_w > INTEG_MAX) integ_n = $signed(INTEG_MAX[27:0]);
    else if (it_w < INTEG_MIN) integ_n = $signed(INTEG_MIN[27:0]);
    else integ_n = $signed(it_w[27:0]);
  end

  reg signed [27:0] integ_p6;

  always @(posedge clk) begin
    integ_p6 <= integ_n;
  end

  // --------------------------------------------------------------------------
  // P7 to P9: loaded step, start position, step multiples
  // --------------------------------------------------------------------------
  reg        [        25:0] step_sum;
  reg        [        24:0] step_n;
  /* verilator lint_off UNUSEDSIGNAL */  // the product is kept to 2^-22 and the start lies below 2^27
  reg signed [        50:0] ps_full;
  reg signed [        33:0] p_plus;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [        26:0] pos_n;
  reg        [        27:0] mul_w;

  reg        [        24:0] step_p7;
  reg signed [        24:0] uk_p7;
  reg signed [        33:0] pos_p8;
  reg        [        26:0] pos_p9;
  reg        [LANES*28-1:0] mul_p9;
  reg        [LANES*28-1:0] mul_n;

  always @(*) begin
    step_sum = {2'b00, step} + $unsigned({{8{integ_p6[27]}}, integ_p6[27:10]});
    step_n   = (step_sum < STEP_MIN) ? STEP_MIN[24:0] : step_sum[24:0];
    ps_full  = $signed({{26{uk_p7[24]}}, uk_p7}) * $signed({26'd0, step_p7});
    p_plus   = pos_p8[33] ? pos_p8 + $signed({9'd0, step_p7}) : pos_p8;
    pos_n    = ph_ok_p1 ? p_plus[26:0] + POS_BASE : POS_BASE;
    for (l = 0; l < LANES; l = l + 1) begin
      mul_w = {3'd0, step_p7} * (l[27:0] + 28'd1);
      mul_n[l*28+:28] = mul_w;
    end
  end

  always @(posedge clk) begin
    step_p7 <= step_n;
    uk_p7   <= $signed({9'd0, u_p6}) - $signed({1'b0, kk_p6, 16'd0});
    pos_p8  <= $signed({3'd0, sc_p2, 22'd0}) + $signed(ps_full[49:16]);
    pos_p9  <= pos_n;
    mul_p9  <= mul_n;
  end

  // --------------------------------------------------------------------------
  // Results held until the next fragment's
  // --------------------------------------------------------------------------
  reg [    POST-1:0] post;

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
      post        <= {POST{1'b0}};
      acq_rdy     <= 1'b0;
      acq_dc_ok   <= {READERS{1'b0}};
      acq_gain_ok <= {READERS{1'b0}};
      acq_dc      <= {READERS * 14{1'b0}};
      acq_gain    <= {READERS * 16{1'b0}};
      acq_pos     <= POS_BASE;
      acq_integ   <= 28'd0;
      acq_step    <= 25'h040_0000;
      acq_mul     <= {LANES * 28{1'b0}};
    end else begin
      post <= {post[POST-2:0], start};
      if (raw_sof) begin
        acq_rdy     <= 1'b0;
        acq_dc_ok   <= {READERS{1'b0}};
        acq_gain_ok <= {READERS{1'b0}};
        acq_pos     <= POS_BASE;
        acq_integ   <= 28'd0;
        acq_step    <= {1'b0, step};
        acq_mul     <= mul_nominal;
      end else if (post[POST-1] && est_ok) begin
        acq_rdy   <= 1'b1;
        acq_pos   <= pos_p9;
        acq_integ <= $unsigned(integ_p6);
        acq_step  <= step_p7;
        acq_mul   <= mul_p9;
        for (r = 0; r < READERS; r = r + 1) begin
          acq_dc_ok[r]       <= good2_p1[r] | good3_p1[r];
          acq_dc[r*14+:14]   <= dc_p1[r];
          acq_gain_ok[r]     <= gain_ok_p4[r];
          acq_gain[r*16+:16] <= gain_p4[r];
        end
      end
    end
  end

endmodule
