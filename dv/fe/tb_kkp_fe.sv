// ============================================================================
// tb_kkp_fe.sv : front-end testbench against a sample-serial model
// ============================================================================

module tb_kkp_fe #(
    parameter int LANES = 8
);

  localparam int DLY = 2 * 192 / LANES + 48;
  localparam int NCYC = 6000;
  localparam int NS = NCYC * LANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus and device
  // --------------------------------------------------------------------------
  logic [LANES*8-1:0] adc_smp = '0;
  logic adc_vld = 1'b0;
  logic gate = 1'b0;
  logic cmd_first = 1'b0;
  logic [31:0] cfg_ta_thr = '0, cfg_ta_guard = '0, cfg_fe_cfg = '0, cfg_loop_gain = '0;
  logic [13:0] acq_dc = '0;
  logic acq_dc_ok = 1'b0;
  logic [15:0] acq_gain = '0;
  logic acq_gain_ok = 1'b0;
  logic [11:0] gerr = '0, berr = '0;
  logic trk = 1'b0;

  logic fe_vld, fe_sof, fe_sof_cmd, fe_eof, fe_sof_next, fe_raw_sof, fe_raw_gate;
  logic [LANES*10-1:0] fe_smp;
  logic [LANES-1:0] fe_era, fe_raw_ext;
  logic [LANES*8-1:0] fe_raw_smp;

  kkp_fe #(
      .LANES(LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_vld         (adc_vld),
      .adc_smp         (adc_smp),
      .ctl_rd_gate     (gate),
      .ctl_rd_cmd_first(cmd_first),
      .cfg_ta_thr      (cfg_ta_thr),
      .cfg_ta_guard    (cfg_ta_guard),
      .cfg_fe_cfg      (cfg_fe_cfg),
      .cfg_loop_gain   (cfg_loop_gain),
      .itr_acq_dc      (acq_dc),
      .itr_acq_dc_ok   (acq_dc_ok),
      .itr_acq_gain    (acq_gain),
      .itr_acq_gain_ok (acq_gain_ok),
      .itr_gerr        (gerr),
      .itr_berr        (berr),
      .itr_trk         (trk),
      .fe_vld          (fe_vld),
      .fe_smp          (fe_smp),
      .fe_era          (fe_era),
      .fe_sof          (fe_sof),
      .fe_sof_cmd      (fe_sof_cmd),
      .fe_eof          (fe_eof),
      .fe_sof_next     (fe_sof_next),
      .fe_raw_smp      (fe_raw_smp),
      .fe_raw_ext      (fe_raw_ext),
      .fe_raw_sof      (fe_raw_sof),
      .fe_raw_gate     (fe_raw_gate)
  );

  // --------------------------------------------------------------------------
  // Model state, indexed by the cycle in which a value is visible
  // --------------------------------------------------------------------------
  int  x[NS];               // ADC sample n (cycle n / LANES)
  bit  g_in[NCYC], c_in[NCYC], v_in[NCYC];
  int  hit[NS], ext[NS];
  longint dc_q[NCYC + 1], gain_q[NCYC + 1], bl_q[NCYC + 1];
  int  f1[NCYC][LANES];
  bit  m1[NCYC][LANES];
  longint p5[NCYC][LANES];
  int  x4[NCYC][LANES];
  int  thr, ga, gb, kdc, kbl, kg_acq, kg_trk, asym;
  int  errors, checked, flagged, loads;

  function automatic longint sat(longint v, int w);
    longint hi = (longint'(1) << (w - 1)) - 1;
    longint lo = -(longint'(1) << (w - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic longint asr(longint v, int s);
    return v >>> s;
  endfunction

  // The ADC samples of cycle a reach stage D in cycle a + 4 + DLY.
  function automatic int adc_cycle_at_d(int d);
    return d - 4 - DLY;
  endfunction

  function automatic bit gate_at(int a);
    return (a >= 0 && a < NCYC) ? g_in[a] : 1'b0;
  endfunction

  function automatic bit era_of(int n);
    int m = n + gb;
    if (m < 0 || m >= NS) return 1'b0;
    return ext[m] != 0;
  endfunction

  task automatic detect(int c);
    for (int l = 0; l < LANES; l++) begin
      int n = c * LANES + l;
      int s = 0;
      for (int k = 0; k < 8; k++) if (n - k >= 0) s += x[n-k];
      if (s < 0) s = -s;
      hit[n] = (thr != 0 && s > thr);
      ext[n] = 0;
      for (int m = n - ga - gb; m <= n; m++) if (m >= 0 && hit[m]) ext[n] = 1;
    end
  endtask

  // One model step for cycle c: every register of the correction path takes
  // its value for cycle c + 1.
  task automatic model_step(int c);
    int a, kg;
    bit sof, load_dc, load_gain;
    longint dsum, step;

    // F1 of the block at D in cycle c
    a = adc_cycle_at_d(c);
    sof = gate_at(a) && !gate_at(a - 1);
    load_dc = sof && acq_dc_ok;
    for (int l = 0; l < LANES; l++) begin
      int xv = (a >= 0) ? x[a*LANES+l] : 0;
      longint dcq = load_dc ? longint'($signed(acq_dc)) : asr(dc_q[c], 8);
      f1[c][l] = 64 * xv - dcq;
      m1[c][l] = gate_at(a) && !((a >= 0) ? era_of(a * LANES + l) : 1'b0);
    end

    // DC loop from the F1 values formed two cycles earlier
    dsum = 0;
    if (c >= 2) for (int l = 0; l < LANES; l++) if (m1[c-2][l]) dsum += f1[c-2][l];
    dsum = sat(dsum, 20);
    if (load_dc) dc_q[c+1] = longint'($signed(acq_dc)) * 256;
    else if (kdc != 0) dc_q[c+1] = sat(dc_q[c] + asr(dsum * 256, kdc), 22);
    else dc_q[c+1] = dc_q[c];

    // F5 of the block that was at D in cycle c - 4
    load_gain = 1'b0;
    if (c >= 4) begin
      int d = c - 4;
      int ad = adc_cycle_at_d(d);
      bit sof4 = gate_at(ad) && !gate_at(ad - 1);
      longint gq;
      load_gain = sof4 && acq_gain_ok;
      gq = load_gain ? longint'(acq_gain) : (gain_q[c] >> 4);
      for (int l = 0; l < LANES; l++) begin
        longint x1 = f1[d][l];
        longint xi = asr(x1, 6);
        longint corr = asr(xi * xi * asym, 8);
        longint x2 = sat(x1 - corr, 16);
        p5[d][l] = x2 * gq;
      end
    end

    // Gain and baseline loops
    kg = trk ? kg_trk : kg_acq;
    step = asr(longint'($signed(gerr)) * 256, kg);
    if (load_gain) gain_q[c+1] = longint'(acq_gain) * 16;
    else if (kg != 0) begin
      longint gnew = gain_q[c] - step;
      if (gnew < 0) gnew = 0;
      if (gnew > 1048575) gnew = 1048575;
      gain_q[c+1] = gnew;
    end else gain_q[c+1] = gain_q[c];
    if (kbl != 0) bl_q[c+1] = sat(bl_q[c] + asr(longint'($signed(berr)) * 256, kbl), 16);
    else bl_q[c+1] = bl_q[c];

    // F6 of the block that was at D in cycle c - 5
    if (c >= 5) for (int l = 0; l < LANES; l++) x4[c-5][l] = sat(asr(p5[c-5][l], 14) - asr(bl_q[c], 6), 14);
  endtask

  // Output of the block that was at D in cycle d, visible in cycle d + 7
  task automatic check_out(int d);
    int a = adc_cycle_at_d(d);
    bit sof = gate_at(a) && !gate_at(a - 1);
    bit eof = gate_at(a) && !gate_at(a + 1);
    bit cmd = sof && (a >= 0 && c_in[a]);
    bit vld = (a >= 0) ? v_in[a] : 1'b0;
    if (fe_sof !== sof || fe_eof !== eof || fe_sof_cmd !== cmd || (a >= 0 && fe_vld !== vld)) begin
      errors++;
      if (errors < 10) $error("cycle %0d markers sof %b/%b eof %b/%b cmd %b/%b vld %b/%b", d + 7, fe_sof, sof, fe_eof, eof, fe_sof_cmd, cmd, fe_vld, vld);
    end
    if (a < 0) return;
    for (int l = 0; l < LANES; l++) begin
      int want = int'(sat(asr(longint'(x4[d][l]) + 2, 2), 10));
      bit want_era = era_of(a * LANES + l);
      int got = $signed(fe_smp[l*10+:10]);
      checked++;
      if (want_era) flagged++;
      if (got != want || fe_era[l] !== want_era) begin
        errors++;
        if (errors < 10) $error("cycle %0d lane %0d sample %0d expected %0d era %b expected %b", d + 7, l, got, want, fe_era[l], want_era);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  string mode;
  int seed;
  int cyc;
  int frag_left, gap_left, burst_left;
  real ph;
  int dc_true;
  real amp;

  task automatic drive(int c);
    logic [LANES*8-1:0] smp;
    // gate: fragments of random length with gaps
    if (frag_left > 0) begin
      frag_left--;
      if (frag_left == 0) gap_left = $urandom_range(3, 60);
    end else if (gap_left > 0) begin
      gap_left--;
    end else begin
      frag_left = $urandom_range(DLY + 20, 700);
      amp = $urandom_range(20, 70);
      dc_true = $urandom_range(0, 40) - 20;
    end
    gate <= (frag_left > 0);
    cmd_first <= $urandom_range(0, 1);
    adc_vld <= ($urandom_range(0, 50) != 0);
    if (burst_left == 0 && $urandom_range(0, 900) == 0 && mode == "ta") burst_left = $urandom_range(5, 120);
    for (int l = 0; l < LANES; l++) begin
      real v = amp * $sin(ph) + dc_true + ($urandom_range(0, 8) - 4.0);
      int q;
      ph += 0.73;
      if (burst_left > 0) v += 90.0;
      q = int'(v);
      if (q > 127) q = 127;
      if (q < -128) q = -128;
      smp[l*8+:8] = 8'(q);
      x[(c+1)*LANES+l] = q;
    end
    if (burst_left > 0) burst_left--;
    adc_smp <= smp;
    g_in[c+1] = (frag_left > 0);

    // loop inputs and loads change every cycle
    gerr <= 12'($urandom_range(0, 400) - 200);
    berr <= 12'($urandom_range(0, 200) - 100);
    if ($urandom_range(0, 200) == 0) trk <= ~trk;
    acq_dc <= 14'($urandom_range(0, 4000) - 2000);
    acq_gain <= 16'($urandom_range(1000, 9000));
    acq_dc_ok <= ($urandom_range(0, 3) != 0);
    acq_gain_ok <= ($urandom_range(0, 3) != 0);
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    flagged = 0;
    ph = 0.0;
    amp = 40.0;
    dc_true = 0;
    frag_left = 0;
    gap_left = 20;
    burst_left = 0;
    for (int n = 0; n < NS; n++) begin
      x[n] = 0;
      hit[n] = 0;
      ext[n] = 0;
    end

    // register fields
    thr  = (mode == "ta") ? 300 : (mode == "basic" ? 700 : 0);
    ga   = (mode == "ta") ? 37 : 5;
    gb   = (mode == "ta") ? 19 : 3;
    asym = $urandom_range(0, 255) - 128;
    kdc  = $urandom_range(4, 12);
    kbl  = $urandom_range(2, 12);
    kg_acq = $urandom_range(3, 12);
    kg_trk = $urandom_range(3, 12);
    cfg_ta_thr = thr;
    cfg_ta_guard = {19'd0, 5'(gb), 8'(ga)};
    cfg_fe_cfg = {7'd0, 9'd100, 4'(kbl), 4'(kdc), 8'(asym)};
    cfg_loop_gain = {4'd0, 4'(kg_trk), 4'(kg_acq), 20'd0};

    dc_q[0] = 0;
    gain_q[0] = 65536;
    bl_q[0] = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (cyc = 0; cyc < NCYC - 1; cyc++) begin
      // visible inputs of cycle cyc, taken at its closing edge
      @(posedge clk);
      v_in[cyc] = adc_vld;
      c_in[cyc] = cmd_first;
      g_in[cyc] = gate;
      detect(cyc);
      if (cyc >= 7) check_out(cyc - 7);
      model_step(cyc);
      drive(cyc);
    end

    $display("MEASURED fe_%0s_samples_checked %0d -", mode, checked);
    $display("MEASURED fe_%0s_samples_flagged %0d -", mode, flagged);
    if (checked < (NCYC - 200 - DLY) * LANES) begin
      $error("only %0d samples checked", checked);
      errors++;
    end
    if (mode == "ta" && flagged < 200) begin
      $error("only %0d samples flagged", flagged);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d)", errors);
    $finish;
  end

  initial begin
    #(3.0 * (NCYC + 100) * 2);
    $fatal(1, "watchdog");
  end

endmodule
