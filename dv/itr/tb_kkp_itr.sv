// ============================================================================
// tb_kkp_itr.sv : timing-recovery testbench on a synthetic read-back
// ============================================================================

module tb_kkp_itr #(
    parameter int READERS = 2,
    parameter int LANES   = 8,
    parameter bit REAL_EQ = 1'b0
);

  import "DPI-C" function void src_init(input int seed, input int readers, input int lanes,
                                        input real ratio, input real offset, input real sigma,
                                        input real skew);
  import "DPI-C" function void src_gap(input int nbits);
  import "DPI-C" function int src_frag(input int lead, input int data, input real gain,
                                       input real dc, input int ta_bit, input int ta_len,
                                       input real ta_amp);
  import "DPI-C" function void src_sample_step(input int s, input real amount);
  import "DPI-C" function void src_bit_run(input int n, input int len, input int value);
  import "DPI-C" function int src_bit(input int n);
  import "DPI-C" function void src_ta_readers(input int mask);
  import "DPI-C" function void src_ta_second(input int mask, input int ta_bit, input int ta_len,
                                             input real ta_amp);
  import "DPI-C" function void src_jitter(input real rms);
  import "DPI-C" function void src_medium(input int perpendicular);
  import "DPI-C" function real src_peak();
  import "DPI-C" function void src_eq_target(input real g0, input real g1, input real g2);
  import "DPI-C" function int src_preamble_bit(input int f);
  import "DPI-C" function int src_last_bit(input int f);
  import "DPI-C" function int src_nbits();
  import "DPI-C" function int src_next_sample();
  import "DPI-C" function real src_bit_len();
  import "DPI-C" function real src_bit_len_at(input int n);
  import "DPI-C" function int src_bit_floor(input real t);
  import "DPI-C" function real src_samples();
  import "DPI-C" function void src_preamble_len(input int bits);
  import "DPI-C" function void src_rate(input real ratio);
  import "DPI-C" function void src_gate_off(input int f);
  import "DPI-C" function real src_bit_centre(input int n);
  import "DPI-C" function void src_cycle(output int adc[16], output int twin[16], output int gate);
  import "DPI-C" function void src_eq_design(input real fe_preamble);
  import "DPI-C" function void mdl_init(input int readers, input int lanes, input int regs[5], input int zone[8]);
  import "DPI-C" function void mdl_zone(input int zone[8]);
  import "DPI-C" function void mdl_cycle(input int adc[16], input int gate, input int cmd_first);
  import "DPI-C" function void mdl_fe(output int smp[16], output int era[16], output int mark[5]);
  import "DPI-C" function void mdl_bd(output int smp[16], output int era[16], output int mark[4]);

  localparam int DLY = 2 * 192 / LANES + 48;
  localparam int FE_LAT = 11 + DLY;
  localparam int MAXC = 640000;

  // --------------------------------------------------------------------------
  // Clock, stimulus and the two chains
  // --------------------------------------------------------------------------
  int  failures;
  real one_ratio;
  string mode;
  int  seed;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic [READERS*LANES*8-1:0] adc_a, adc_b;
  logic gate = 1'b0;
  logic cmd_first_v = 1'b1;
  logic sm_track = 1'b0;
  logic [31:0] cfg_ta_thr, cfg_ta_guard, cfg_fe_cfg, cfg_loop_gain, cfg_skew;
  logic [255:0] zone;
  logic [ 23:0] zone_ratio;

  // The control unit keeps floor(2^46 / step) with each zone entry and drives
  // it with the entry
  assign zone_ratio = zone[23:0] == 24'd0 ? 24'd0 : 24'((longint'(1) << 46) / longint'(zone[23:0]));

  itr_chain #(
      .READERS(READERS),
      .LANES  (LANES),
      .REAL_EQ(REAL_EQ)
  ) chain_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_smp      (adc_a),
      .gate         (gate),
      .cmd_first    (cmd_first_v),
      .cfg_ta_thr   (cfg_ta_thr),
      .cfg_ta_guard (cfg_ta_guard),
      .cfg_fe_cfg   (cfg_fe_cfg),
      .cfg_loop_gain(cfg_loop_gain),
      .cfg_skew     (cfg_skew),
      .zone         (zone),
      .ratio        (zone_ratio),
      .sm_track     (sm_track),
      .sm_align     (sm_track)
  );

  itr_chain #(
      .READERS(READERS),
      .LANES  (LANES),
      .REAL_EQ(REAL_EQ)
  ) chain_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_smp      (adc_b),
      .gate         (gate),
      .cmd_first    (cmd_first_v),
      .cfg_ta_thr   (cfg_ta_thr),
      .cfg_ta_guard (cfg_ta_guard),
      .cfg_fe_cfg   (cfg_fe_cfg),
      .cfg_loop_gain(cfg_loop_gain),
      .cfg_skew     (cfg_skew),
      .zone         (zone),
      .ratio        (zone_ratio),
      .sm_track     (sm_track),
      .sm_align     (sm_track)
  );

  // --------------------------------------------------------------------------
  // Source drive: chain_a sees the phase step, chain_b the same samples without
  // --------------------------------------------------------------------------
  int cyc = 0;
  int start_cyc = 0;
  longint adc_start[MAXC];
  int gate_rise_cyc;
  bit running;
  int adc_v[16], twin_v[16], gate_v;
  longint raw_start, sof_sample;
  bit gate_hold = 1'b0;
  // Starts of fragments whose estimates are still to be checked, for cases
  // in which the next gate rises before the last estimate is complete
  bit est_sof_fifo = 1'b0;
  longint est_sofs[$];
  bit gate_prev_v;
  bit zsw_armed = 1'b0;
  logic [23:0] zsw_step;
  int zsw_cyc = -1;

  always @(posedge clk) begin
    if (running) begin
      if (cyc + 1 < MAXC) adc_start[cyc+1] = src_next_sample();
      raw_start = src_next_sample();
      src_cycle(adc_v, twin_v, gate_v);
      record_raw(raw_start);
      if (gate_v[0] && !gate_prev_v) begin
        sof_sample = raw_start;
        if (est_sof_fifo) est_sofs.push_back(raw_start);
      end
      gate_prev_v = gate_v[0];
      for (int k = 0; k < READERS * LANES; k++) begin
        adc_a[k*8+:8] <= 8'(adc_v[k]);
        adc_b[k*8+:8] <= 8'(twin_v[k]);
      end
      // after a reset the control unit holds the gate low until the fragment
      // in progress has ended
      if (!rst_n) gate_hold <= 1'b1;
      else if (!gate_v[0]) gate_hold <= 1'b0;
      gate <= gate_v[0] && !(gate_hold || !rst_n);
      // the next command's zone at the first gate fall, as the control unit
      // dispatches it
      if (zsw_armed && gate && !(gate_v[0] && !(gate_hold || !rst_n))) begin
        zone[23:0] <= zsw_step;
        zsw_armed = 1'b0;
        zsw_cyc = cyc;
      end
    end
    cyc <= cyc + 1;
  end

  // --------------------------------------------------------------------------
  // Independent asperity flags of the driven samples (both readers)
  // --------------------------------------------------------------------------
  localparam int MAXS = MAXC * LANES;
  int  ta_thr, ta_ga, ta_gb;
  byte raw_smp[READERS][MAXS];
  bit  raw_hit[READERS][MAXS];

  function automatic bit flagged(int r, longint n);
    for (longint m = n - ta_ga; m <= n + ta_gb; m++) if (m >= 0 && m < MAXS && raw_hit[r][m]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic record_raw(longint s0);
    for (int r = 0; r < READERS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        longint n = s0 + l;
        int sum;
        if (n >= MAXS) continue;
        raw_smp[r][n] = byte'(adc_v[r*LANES+l]);
        sum = 0;
        for (int k = 0; k < 8; k++) if (n - k >= 0) sum += raw_smp[r][n-k];
        if (sum < 0) sum = -sum;
        raw_hit[r][n] = (ta_thr != 0 && sum > ta_thr);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Timing error of every baud instant of chain_a
  // --------------------------------------------------------------------------
  int    meas_lo, meas_hi;
  int    extra_lo[$], extra_hi[$];

  // Measured range of bit n: 0 for meas_lo to meas_hi, i + 1 for extra range i
  function automatic int range_of(int n);
    if (n >= meas_lo && n < meas_hi) return 0;
    foreach (extra_lo[i]) if (n >= extra_lo[i] && n < extra_hi[i]) return i + 1;
    return -1;
  endfunction
  real   err_sum2;
  real   err1_sum2;
  real   src_skew = 0.25;
  real   err_max;
  int    err_n;
  int    last_bit;
  int    slips;
  int    in_range;
  bit    skip_check;
  bit    debug;

  function automatic int nearest_bit(real t);
    int n, best_n;
    real best;
    n = src_bit_floor(t);
    best = 1e9;
    best_n = n;
    for (int d = -1; d <= 1; d++) begin
      real e = t - src_bit_centre(n + d);
      if (e < 0) e = -e;
      if (e < best) begin
        best = e;
        best_n = n + d;
      end
    end
    return best_n;
  endfunction

  always @(posedge clk) begin
    if (running && rst_n && cyc > start_cyc + FE_LAT + 2 && chain_a.u_itr.in_block) begin
      int cnt;
      longint base;
      cnt = chain_a.u_itr.nco_cnt;
      base = adc_start[cyc-FE_LAT];
      for (int k = 0; k < cnt; k++) begin
        real pos, back, t, e;
        int n;
        pos = real'(chain_a.u_itr.nco_pos[k*27+:27]) / 4194304.0;
        back = real'(chain_a.u_itr.back0) / 4194304.0;
        t = real'(base) + pos - 3.0 - back;
        n = nearest_bit(t);
        e = (t - src_bit_centre(n)) / src_bit_len_at(n);
        if (debug && n >= meas_lo - 300 && n < meas_hi && k == 0) $display("DBG cyc %0d bit %0d e %0.3f armed %0d emm %0d integ %0d ldcnt %0d ld %0d/%0d", cyc, n - meas_lo, e, chain_a.u_itr.u_mm.armed, $signed(chain_a.u_itr.e_mm), chain_a.u_itr.u_nco.integ, chain_a.ld_cnt, $signed(chain_a.ld_smp[7:0]), $signed(chain_a.ld_ideal[7:0]));
        if (READERS > 1 && range_of(n) >= 0) begin
          // reader 1 lags by the source's skew and is sampled back1 earlier
          real t1, e1;
          t1 = real'(base) + pos - 3.0 - real'(chain_a.u_itr.back1) / 4194304.0;
          e1 = (t1 - src_bit_centre(n) - src_skew * src_bit_len_at(n)) / src_bit_len_at(n);
          err1_sum2 += e1 * e1;
        end
        if (range_of(n) >= 0) begin
          err_sum2 += e * e;
          if (e > err_max) err_max = e;
          if (-e > err_max) err_max = -e;
          err_n++;
        end
        if (!skip_check && range_of(n) >= 0 && range_of(last_bit) == range_of(n) && n != last_bit + 1) begin
          slips++;
          if (slips < 10) $display("slip: baud at bit %0d after bit %0d (cycle %0d)", n, last_bit, cyc);
        end
        last_bit = n;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gearbox check against a queue model, bubbles inside fragments
  // --------------------------------------------------------------------------
  logic [9:0] gq[$];
  int gb_bad, gb_bauds, gb_bubbles, gb_groups;
  bit gb_in;

  always @(posedge clk) begin
    if (!rst_n) begin
      gq.delete();
      gb_in = 0;
    end else if (running) begin
      if (chain_a.ld_sof) gq.delete();
      for (int k = 0; k < chain_a.ld_cnt; k++) gq.push_back({chain_a.ld_era[k], chain_a.ld_dec[k], chain_a.ld_smp[k*8+:8]});
      if (chain_a.pk_vld) begin
        gb_groups++;
        if (chain_a.pk_sof) gb_in = 1;
        for (int k = 0; k < LANES; k++) begin
          logic [9:0] got;
          got = {chain_a.pk_era[k], chain_a.pk_dec[k], chain_a.pk_smp[k*8+:8]};
          if (k < chain_a.pk_cnt) begin
            gb_bauds++;
            if (gq.size() == 0 || gq[0] != got) gb_bad++;
            if (gq.size() != 0) void'(gq.pop_front());
          end else if (got != 10'd0) gb_bad++;
        end
        if (chain_a.pk_cnt != LANES && !chain_a.pk_eof) gb_bad++;
        if (chain_a.pk_eof) gb_in = 0;
      end else if (gb_in) gb_bubbles++;
    end
  end

  // --------------------------------------------------------------------------
  // Latency: first differing sample at the interpolator to the NCO moving
  // --------------------------------------------------------------------------
  int lat_smp_cyc, lat_nco_cyc;

  // Frequency load of each fragment, in samples per baud
  real freq_load;

  // Valid bits of the DC and gain loads that reader 0's front end last took,
  // at its own load points
  logic [READERS-1:0] dc_ok_used, gain_ok_used;

  always @(posedge clk) begin
    if (chain_a.g_fe[0].u_fe.u_corr.d_sof) dc_ok_used <= chain_a.acq_dc_ok;
    if (chain_a.g_fe[0].u_fe.u_corr.mark[4][1]) gain_ok_used <= chain_a.acq_gain_ok;
  end

  // Estimator ready before the fragment's first sample reaches the DC load
  int raw_sof_cyc, est_ready_max;
  bit rdy_q;

  always @(posedge clk) begin
    rdy_q <= chain_a.u_itr.u_est.acq_rdy;
    if (running && rst_n && chain_a.u_itr.fe_raw_sof) raw_sof_cyc = cyc;
    if (running && rst_n && chain_a.u_itr.u_est.acq_rdy && !rdy_q && raw_sof_cyc >= 0) begin
      if (cyc - raw_sof_cyc > est_ready_max) est_ready_max = cyc - raw_sof_cyc;
      if (cyc - raw_sof_cyc > DLY) begin
        $error("estimate ready %0d cycles after the fragment start, the delay line holds %0d", cyc - raw_sof_cyc, DLY);
        failures++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Acquisition loads from the timing-recovery chapter, computed from the
  // driven samples and the testbench's own asperity flags
  // --------------------------------------------------------------------------
  typedef struct {
    bit     gain_ok[2];
    bit     dc_ok[2];
    int     gain[2];
    int     dc[2];
    longint integ;
    longint step;
    longint pos;
    bit     integ_ok;
    int     first;
    int     last;
    int     set;
    int     dropped;
    int     centre;
    bit     lead;
    bit     flag[2][11];
    longint skew_smp;
    int     ref_win;
  } est_t;

  localparam int CORDIC_T[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  function automatic longint asr(longint v, int s);
    return v >>> s;
  endfunction

  // Basis table entry k of a table of size entries, cosine or sine
  function automatic longint basis(longint k, int size, bit sine);
    real angle = 2.0 * 3.14159265358979 * real'(k) / real'(size);
    return longint'($floor(127.0 * (sine ? $sin(angle) : $cos(angle)) + 0.5));
  endfunction

  // 16-bit signed view of a value taken modulo 2^16
  function automatic longint s16(longint v);
    longint w = v & 64'hFFFF;
    return (w >= 32768) ? w - 65536 : w;
  endfunction

  // Reciprocal from the gain table: 1 / v is the result times 2^-(e + 15)
  function automatic longint rcp_tab(longint v, output int e);
    longint j;
    e = 0;
    for (int bit_i = 0; bit_i < 63; bit_i++) if (v >> bit_i & 1) e = bit_i;
    j = ((v << 6) >> e) & 63;
    return longint'($floor(32768.0 / (1.0 + (real'(j) + 0.5) / 64.0) + 0.5));
  endfunction

  typedef struct {
    longint s0, s1, s2, t0, t1;
  } mom_t;

  // Common slope of the readers' fits, turns per sample with LSB 2^-31
  function automatic bit fit_slope(mom_t m[2], bit used[2], output longint bq);
    logic signed [127:0] n, d, p;
    longint rd;
    int e;
    n = 0;
    d = 0;
    for (int r = 0; r < READERS; r++) begin
      if (!used[r]) continue;
      n += 128'(m[r].s0) * 128'(m[r].t1) - 128'(m[r].s1) * 128'(m[r].t0);
      d += 128'(m[r].s0) * 128'(m[r].s2) - 128'(m[r].s1) * 128'(m[r].s1);
    end
    if (d <= 0) begin
      bq = 0;
      return 0;
    end
    rd = rcp_tab(longint'(d), e);
    p = (n * 128'(rd)) >>> e;
    if (p > 128'sd2147483647) p = 128'sd2147483647;
    if (p < -128'sd2147483648) p = -128'sd2147483648;
    bq = longint'(p);
    return 1;
  endfunction

  // Rules of the estimator: 1 those of the design, 0 those of the first
  // lead-reader design, which the finding cases use to show that their case
  // is one where the two differ
  bit est_rules;
  bit est_table_only;

  // Gain load from a window magnitude, LSB 2^-12
  function automatic int level_gain(longint mr, int pref);
    longint lead, j, rj, gain;
    lead = 0;
    for (int bit_i = 0; bit_i < 23; bit_i++) if (mr >> bit_i & 1) lead = bit_i;
    j = (lead >= 6) ? (mr >> (lead - 6)) & 63 : 0;
    rj = longint'($floor(32768.0 / (1.0 + (real'(j) + 0.5) / 64.0) + 0.5));
    gain = (longint'(pref) * rj * 13385) >> (lead + 7);
    return int'(gain > 65535 ? 65535 : gain);
  endfunction

  function automatic est_t est_expect(longint sof_n, longint step, int pref);
    est_t   e;
    longint ratio, inc, wst[11], mag[2][11], ang[2][11], sx[2][11];
    bit     bad[2][11];
    bit     g4[2], g5[2], g6[2], in_set[2][11], used[2];
    longint mref, dstep, bq, wgt, wd[2];
    int     lo, hi, nb, sh, anchor[2], count[2], phase, valid, kref;
    int     clean_g[2], set_size[2];
    mom_t   mom[2];
    ratio = (longint'(1) << 46) / step;
    inc   = ratio >> 2;
    for (int k = 0; k < 11; k++) wst[k] = (16 * k * step + 4194303) >> 22;
    // reader 1's windows moved by the skew in whole samples
    wd[0] = 0;
    wd[1] = 0;
    if (est_rules && READERS > 1) wd[1] = asr(longint'($signed(cfg_skew[8:0])) * step + (longint'(1) << 27), 28);
    for (int r = 0; r < READERS; r++) begin
      for (int k = 0; k < 11; k++) begin
        longint si, sq, ssx, scs, sss, ip, qp, x, y, a, xo;
        si = 0; sq = 0; ssx = 0; scs = 0; sss = 0;
        bad[r][k] = (wst[k] + wd[r] < 0);
        for (longint n = wst[k] + wd[r]; n < wst[k] + wd[r] + 32; n++) begin
          longint ph, idx, c, s, v;
          ph  = (n * inc) & 64'hFF_FFFF;
          if (est_rules) begin
            idx = ((ph + (1 << 15)) >> 16) & 255;
            c   = basis(idx, 256, 0);
            s   = basis(idx, 256, 1);
          end else begin
            idx = ((ph + (1 << 17)) >> 18) & 63;
            c   = basis(idx, 64, 0);
            s   = basis(idx, 64, 1);
          end
          v   = (sof_n + n >= 0) ? raw_smp[r][sof_n+n] : 0;
          si += v * c;
          sq -= v * s;
          ssx += v;
          scs += c;
          sss += s;
          bad[r][k] |= flagged(r, sof_n + n);
        end
        ip = si - asr(ssx * scs, 5);
        qp = sq + asr(ssx * sss, 5);
        if (ip >= 0) begin x = ip; y = qp; a = 0; end
        else begin x = -ip; y = -qp; a = 32768; end
        for (int i = 0; i < 14; i++) begin
          xo = x;
          if (y >= 0) begin x = x + asr(y, i); y = y - asr(xo, i); a = a + CORDIC_T[i]; end
          else begin x = x - asr(y, i); y = y + asr(xo, i); a = a - CORDIC_T[i]; end
        end
        mag[r][k] = x;
        ang[r][k] = a & 64'hFFFF;
        sx[r][k]  = ssx;
      end
    end

    e.flag = bad;
    e.skew_smp = wd[1];

    // lead reader, from the clean windows of each; the readers are exchanged
    // below
    // each reader's clean guaranteed windows, and the size of the set it
    // would form by magnitude with one guaranteed window or none
    for (int r = 0; r < 2; r++) begin
      longint mr;
      int base;
      clean_g[r] = 0;
      set_size[r] = 0;
      base = 0;
      mr = 0;
      if (r >= READERS) continue;
      for (int k = 4; k <= 6; k++) begin
        if (!bad[r][k]) begin
          clean_g[r]++;
          if (mag[r][k] >= 64) begin
            base++;
            mr = mag[r][k];
          end
        end
      end
      if (base != 1) begin
        mr = 0;
        for (int k = 0; k < 11; k++) if (!bad[r][k] && mag[r][k] > mr) mr = mag[r][k];
      end
      for (int k = 0; k < 11; k++) if (!bad[r][k] && mag[r][k] >= 64 && mag[r][k] >= mr - (mr >> 4)) set_size[r]++;
    end
    if (est_rules)
      e.lead = READERS > 1 && (clean_g[1] > clean_g[0] ||
                               (clean_g[1] == clean_g[0] && clean_g[0] <= 1 && set_size[1] > set_size[0]));
    else
      e.lead = READERS > 1 && bad[0][4] && bad[0][5] && bad[0][6] &&
               !(bad[1][4] && bad[1][5] && bad[1][6]);
    if (e.lead) begin
      for (int k = 0; k < 11; k++) begin
        longint t;
        bit tb;
        t = mag[0][k]; mag[0][k] = mag[1][k]; mag[1][k] = t;
        t = ang[0][k]; ang[0][k] = ang[1][k]; ang[1][k] = t;
        t = sx[0][k];  sx[0][k]  = sx[1][k];  sx[1][k]  = t;
        tb = bad[0][k]; bad[0][k] = bad[1][k]; bad[1][k] = tb;
      end
      wd = '{wd[1], wd[0]};
    end

    // gain and DC from windows 4 and 6
    for (int r = 0; r < READERS; r++) begin
      longint mr;
      g4[r] = !bad[r][4] && (est_rules || !bad[0][4]);
      g5[r] = est_rules && !bad[r][5];
      g6[r] = !bad[r][6] && (est_rules || !bad[0][6]);
      if (g4[r] && g6[r]) begin
        mr = (mag[r][4] + mag[r][6]) >> 1;
        e.dc[r] = int'(sx[r][4] + sx[r][6]);
      end else if (g6[r]) begin
        mr = mag[r][6];
        e.dc[r] = int'(2 * sx[r][6]);
      end else if (g4[r] || !g5[r]) begin
        mr = mag[r][4];
        e.dc[r] = int'(2 * sx[r][4]);
      end else begin
        mr = mag[r][5];
        e.dc[r] = int'(2 * sx[r][5]);
      end
      e.gain[r] = level_gain(mr, pref);
      e.dc_ok[r] = g4[r] || g5[r] || g6[r];
      e.gain_ok[r] = (g4[r] || g5[r] || g6[r]) && pref != 0 && mr >= 64;
    end

    // reader 0's window set
    lo = -1;
    hi = -1;
    nb = 0;
    mref = 0;
    for (int k = 0; k < 11; k++) begin
      in_set[0][k] = 0;
      in_set[1][k] = 0;
    end
    for (int k = 4; k <= 6; k++) begin
      if (!bad[0][k] && mag[0][k] >= 64) begin
        in_set[0][k] = 1;
        if (lo < 0) lo = k;
        hi = k;
        if (nb == 0 || mag[0][k] < mref) mref = mag[0][k];
        nb++;
      end
    end
    kref = 0;
    for (int k = 0; k < 11; k++) begin
      if (nb == 0 && !bad[0][k] && mag[0][k] > mref) begin
        mref = mag[0][k];
        kref = k;
      end
    end
    for (int k = 0; k < 11; k++) begin
      if (in_set[0][k] || bad[0][k] || mag[0][k] < 64) continue;
      if (nb >= 2) begin
        longint dev;
        dstep = asr(s16(ang[0][hi] - ang[0][lo]), hi - lo - 1);
        dev = s16(ang[0][k] - ang[0][lo] - longint'(k - lo) * dstep);
        in_set[0][k] = mag[0][k] >= mref - (mref >> 2) && dev >= -4096 && dev <= 4096;
      end else begin
        in_set[0][k] = mag[0][k] >= mref - (mref >> 4);
      end
    end
    for (int k = 0; k < 11; k++) in_set[1][k] = (READERS > 1) && in_set[0][k] && !bad[1][k];

    // reference window in place of lost guaranteed windows
    e.ref_win = -1;
    if (est_rules && nb == 0) begin
      int size = 0;
      for (int k = 0; k < 11; k++) size += int'(in_set[0][k]);
      if (size >= 2) e.ref_win = kref;
    end
    for (int r = 0; r < READERS; r++) begin
      if (e.ref_win < 0 || e.dc_ok[r] || bad[r][kref]) continue;
      e.dc[r] = int'(2 * sx[r][kref]);
      e.dc_ok[r] = 1;
      e.gain[r] = level_gain(mag[r][kref], pref);
      e.gain_ok[r] = pref != 0 && mag[r][kref] >= 64;
    end

    // moments
    sh = 0;
    for (int bit_i = 0; bit_i < 23; bit_i++) if (mref >> bit_i & 1) sh = bit_i;
    sh = (sh > 7) ? sh - 7 : 0;
    for (int r = 0; r < 2; r++) begin
      mom[r] = '{0, 0, 0, 0, 0};
      anchor[r] = -1;
      count[r] = 0;
      used[r] = 0;
      if (r >= READERS) continue;
      for (int k = 0; k < 11; k++) begin
        longint x, p;
        if (!in_set[r][k]) continue;
        if (anchor[r] < 0) anchor[r] = k;
        wgt = mag[r][k] >> sh;
        if (wgt > 255) wgt = 255;
        x = wst[k] - wst[anchor[r]];
        p = s16(ang[r][k] - ang[r][anchor[r]]);
        mom[r].s0 += wgt;
        mom[r].s1 += wgt * x;
        mom[r].s2 += wgt * x * x;
        mom[r].t0 += wgt * p;
        mom[r].t1 += wgt * x * p;
        count[r]++;
      end
      used[r] = count[r] >= 2;
    end

    // fit, and the fits without either end window
    valid = fit_slope(mom, used, bq);
    e.dropped = -1;
    if (valid && count[0] >= 3) begin
      int ends[2], pick;
      mom_t me[2][2];
      bit ue[2][2], out[2];
      longint bqe[2], dep[2];
      ends[0] = anchor[0];
      ends[1] = anchor[0];
      for (int k = 0; k < 11; k++) if (in_set[0][k]) ends[1] = k;
      for (int q = 0; q < 2; q++) begin
        bit  ue_q[2];
        mom_t me_q[2];
        longint x, p, bq_q;
        int w_end;
        w_end = ends[q];
        for (int r = 0; r < 2; r++) begin
          me[q][r] = mom[r];
          ue[q][r] = used[r];
          if (r < READERS && in_set[r][w_end]) begin
            longint xr, pr;
            wgt = mag[r][w_end] >> sh;
            if (wgt > 255) wgt = 255;
            xr = wst[w_end] - wst[anchor[r]];
            pr = s16(ang[r][w_end] - ang[r][anchor[r]]);
            me[q][r].s0 -= wgt;
            me[q][r].s1 -= wgt * xr;
            me[q][r].s2 -= wgt * xr * xr;
            me[q][r].t0 -= wgt * pr;
            me[q][r].t1 -= wgt * xr * pr;
            ue[q][r] = count[r] - 1 >= 2;
          end
          me_q[r] = me[q][r];
          ue_q[r] = ue[q][r];
        end
        void'(fit_slope(me_q, ue_q, bq_q));
        bqe[q] = bq_q;
        x = wst[w_end] - wst[anchor[0]];
        p = s16(ang[0][w_end] - ang[0][anchor[0]]);
        dep[q] = me[q][0].s0 * p - me[q][0].t0 - asr(bq_q * (me[q][0].s0 * x - me[q][0].s1), 15);
        if (dep[q] < 0) dep[q] = -dep[q];
        out[q] = dep[q] > (me[q][0].s0 << 10);
      end
      pick = -1;
      if (out[0] && out[1]) pick = (dep[0] * me[1][0].s0 >= dep[1] * me[0][0].s0) ? 0 : 1;
      else if (out[0]) pick = 0;
      else if (out[1]) pick = 1;
      if (pick >= 0) begin
        for (int r = 0; r < 2; r++) begin
          mom[r] = me[pick][r];
          in_set[r][ends[pick]] = 0;
        end
        bq = bqe[pick];
        e.dropped = ends[pick];
      end
    end

    // frequency load
    e.integ = 0;
    e.integ_ok = valid;
    if (valid) begin
      longint q, f, lim;
      q = (step * step) >> 22;
      f = -asr(bq * q, 19);
      lim = step << 3;
      e.integ = (f > lim) ? lim : (f < -lim) ? -lim : f;
    end
    e.step = step + asr(e.integ, 10);
    if (e.step < 4194304 + 16384) e.step = 4194304 + 16384;

    // zero-phase load from the lead's fitted line at its last window, or at
    // its last guaranteed window under the fixed rules
    phase = -1;
    e.set = 0;
    for (int k = 0; k < 11; k++) if (in_set[0][k]) begin
      phase = k;
      e.set |= 1 << k;
    end
    e.first = anchor[0];
    e.last = phase;
    if (est_rules) for (int k = 4; k <= 6; k++) if (in_set[0][k]) phase = k;
    e.pos = 3 * 4194304;
    e.centre = 0;
    if (phase >= 0) begin
      longint sc, psi, u, kk, p, xp, g, rs, th;
      int es;
      sc  = wst[phase] + wd[0] + 16;
      xp  = wst[phase] - wst[anchor[0]];
      g   = mom[0].t0 + asr(bq * (mom[0].s0 * xp - mom[0].s1), 15);
      rs  = rcp_tab(mom[0].s0, es);
      // one Newton step on the table's reciprocal
      if (est_rules && !est_table_only) rs = (rs * (65536 - ((mom[0].s0 * rs) >> es))) >> 15;
      th  = (ang[0][anchor[0]] + asr(g * rs, es + 15)) & 64'hFFFF;
      psi = (th + (((sc * inc) & 64'hFF_FFFF) >> 8)) & 64'hFFFF;
      u   = (32768 - 4 * psi) & 64'hFFFF;
      kk  = (sc * ratio + u * 256) >> 24;
      p   = sc * 4194304 + asr((u - kk * 65536) * e.step, 16);
      if (p < 0) p = p + e.step;
      e.pos = (p + 3 * 4194304) & ((longint'(1) << 27) - 1);
      e.centre = int'(sc);
    end
    if (e.lead) begin
      e.gain    = '{e.gain[1], e.gain[0]};
      e.dc      = '{e.dc[1], e.dc[0]};
      e.gain_ok = '{e.gain_ok[1], e.gain_ok[0]};
      e.dc_ok   = '{e.dc_ok[1], e.dc_ok[0]};
    end
    return e;
  endfunction

  // Every fragment's loads against the chapter
  bit est_check;
  int est_checked, est_bad;
  est_t est_expected;

  always @(posedge clk) begin
    if (est_check && running && rst_n && chain_a.u_itr.u_est.acq_rdy && !rdy_q) begin
      est_t e;
      bit bad;
      e = est_expect((est_sof_fifo && est_sofs.size() != 0) ? est_sofs.pop_front() : sof_sample,
                     longint'(zone[23:0]), pref);
      est_expected = e;
      bad = 0;
      if ($signed(chain_a.u_itr.u_est.acq_integ) != e.integ) bad = 1;
      if (longint'(chain_a.u_itr.u_est.acq_step) != e.step) bad = 1;
      if (longint'(chain_a.u_itr.u_est.acq_pos) != e.pos) bad = 1;
      if (chain_a.u_itr.u_est.acq_integ_ok != e.integ_ok) bad = 1;
      if (int'(chain_a.u_itr.u_est.acq_centre) != e.centre) bad = 1;
      if (chain_a.u_itr.u_est.acq_lead != e.lead) bad = 1;
      for (int r = 0; r < READERS; r++) begin
        if (chain_a.u_itr.u_est.acq_gain_ok[r] != e.gain_ok[r]) bad = 1;
        if (chain_a.u_itr.u_est.acq_dc_ok[r] != e.dc_ok[r]) bad = 1;
        if (e.gain_ok[r] && chain_a.u_itr.u_est.acq_gain[r*16+:16] != 16'(e.gain[r])) bad = 1;
        if (e.dc_ok[r] && chain_a.u_itr.u_est.acq_dc[r*14+:14] != 14'(e.dc[r])) bad = 1;
      end
      est_checked++;
      if (debug) $display("DBGX s0 %0d s1 %0d s2 %0d t0 %0d t1 %0d cnt %0d used %b den %0d num %0d slope %0d ok %b set %b",
        chain_a.u_itr.u_est.u_set.s0_a6[0], $signed(chain_a.u_itr.u_est.u_set.s1_a6[0]), chain_a.u_itr.u_est.u_set.s2_a6[0],
        $signed(chain_a.u_itr.u_est.u_set.t0_a6[0]), $signed(chain_a.u_itr.u_est.u_set.t1_a6[0]), chain_a.u_itr.u_est.u_set.count_a3[0],
        chain_a.u_itr.u_est.fused_a7, $signed(chain_a.u_itr.u_est.u_fits.g_fit[0].u_fit.den_f2), $signed(chain_a.u_itr.u_est.u_fits.g_fit[0].u_fit.num_f2),
        $signed(chain_a.u_itr.u_est.u_fits.g_fit[0].u_fit.slope), chain_a.u_itr.u_est.u_fits.slope_ok, chain_a.u_itr.u_est.u_set.set_a3[0]);
      if (bad) begin
        est_bad++;
        $error("acquisition loads differ from the chapter: integ %0d/%0d step %0d/%0d pos %0d/%0d gain_ok %b/%0d%0d dc_ok %b/%0d%0d gain %0d/%0d dc %0d/%0d run %0d..%0d",
               $signed(chain_a.u_itr.u_est.acq_integ), e.integ, chain_a.u_itr.u_est.acq_step, e.step,
               chain_a.u_itr.u_est.acq_pos, e.pos, chain_a.u_itr.u_est.acq_gain_ok, e.gain_ok[1], e.gain_ok[0],
               chain_a.u_itr.u_est.acq_dc_ok, e.dc_ok[1], e.dc_ok[0],
               chain_a.u_itr.u_est.acq_gain[15:0], e.gain[0], $signed(chain_a.u_itr.u_est.acq_dc[13:0]), e.dc[0],
               e.first, e.last);
        $display("  set %03x dropped %0d centre %0d/%0d integ_ok %0d/%0d", e.set, e.dropped,
                 chain_a.u_itr.u_est.acq_centre, e.centre, chain_a.u_itr.u_est.acq_integ_ok, e.integ_ok);
        failures++;
      end
    end
  end

  always @(posedge clk) begin
    if (running && rst_n && chain_a.u_itr.fe_sof_next) begin
      freq_load = real'($signed(chain_a.u_itr.acq_integ)) / 4294967296.0;
      if (debug) $display("DBGF set %03x dropped %0d", est_expected.set, est_expected.dropped);
    end
  end

  always @(posedge clk) begin
    if (running && rst_n) begin
      // samples outside a fragment never reach the loop
      if (lat_smp_cyc < 0 && chain_a.u_itr.in_block && chain_a.fe_smp !== chain_b.fe_smp) lat_smp_cyc = cyc;
      if (lat_nco_cyc < 0 && chain_a.u_itr.u_nco.nco_p !== chain_b.u_itr.u_nco.nco_p) lat_nco_cyc = cyc;
    end
  end

  // --------------------------------------------------------------------------
  // Alignment of the front-end latency
  // --------------------------------------------------------------------------
  // Gate rises whose fragments have not yet reached fe_sof, in order, since
  // several short fragments can be in the delay line
  int sof_seen_cyc;
  logic gate_q;
  int rise_q[$];

  always @(posedge clk) begin
    gate_q <= gate;
    if (!running || !rst_n) rise_q.delete();
    if (running && gate && !gate_q) begin
      gate_rise_cyc = cyc;
      rise_q.push_back(cyc);
    end
    if (running && rst_n && chain_a.fe_sof[0]) begin
      int rise;
      if (rise_q.size() == 0) $error("fragment start with no gate rise before it");
      else begin
        rise = rise_q.pop_front();
        if (cyc - rise != FE_LAT) $error("front-end latency %0d, expected %0d", cyc - rise, FE_LAT);
      end
    end
  end

  // --------------------------------------------------------------------------
  // sm_track: pulse at the end of the SM1 window of each fragment
  // --------------------------------------------------------------------------
  int since_sof;

  always @(posedge clk) begin
    sm_track <= 1'b0;
    if (chain_a.ld_sof) since_sof = 0;
    else if (since_sof >= 0) since_sof++;
    if (since_sof == 200 / LANES + 20) sm_track <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Comparison with the bit-true model, cycle by cycle
  // --------------------------------------------------------------------------
  bit model_on;
  bit mdl_one_frag;
  bit mdl_zone_on;
  int mdl_fe_bad, mdl_bd_bad, mdl_fe_n, mdl_bd_n;

  always @(posedge clk) begin
    if (model_on && running && rst_n) begin
      int in_adc[16], m_smp[16], m_era[16], m_mark[5], b_smp[16], b_era[16], b_mark[4];
      bit bad;
      for (int k = 0; k < 16; k++) in_adc[k] = (k < READERS * LANES) ? int'($signed(adc_a[k*8+:8])) : 0;
      // the zone port as the unit sees it in this cycle
      if (mdl_zone_on) begin
        int zw[8];
        for (int k = 0; k < 8; k++) zw[k] = zone[k*32+:32];
        mdl_zone(zw);
      end
      mdl_cycle(in_adc, int'(gate), 1);
      mdl_fe(m_smp, m_era, m_mark);
      mdl_bd(b_smp, b_era, b_mark);

      bad = (m_mark[1] != int'(chain_a.fe_sof[0])) || (m_mark[3] != int'(chain_a.fe_eof[0]))
          || (m_mark[4] != int'(chain_a.fe_sof_next[0]));
      if (chain_a.u_itr.in_block) begin
        for (int k = 0; k < READERS * LANES; k++) begin
          if (m_smp[k] != int'($signed(chain_a.fe_smp[k*10+:10])) || m_era[k] != int'(chain_a.fe_era[k])) bad = 1;
        end
        mdl_fe_n++;
      end
      if (bad) begin
        mdl_fe_bad++;
        if (mdl_fe_bad <= 5) $display("model fe mismatch at cycle %0d: sof %0d/%0d eof %0d/%0d lane0 %0d/%0d",
          cyc, chain_a.fe_sof[0], m_mark[1], chain_a.fe_eof[0], m_mark[3], $signed(chain_a.fe_smp[9:0]), m_smp[0]);
      end

      bad = (b_mark[0] != int'(chain_a.bd_cnt)) || (b_mark[1] != int'(chain_a.bd_sof)) || (b_mark[3] != int'(chain_a.bd_eof));
      for (int k = 0; k < LANES; k++) begin
        if (k < b_mark[0]) begin
          for (int r = 0; r < READERS; r++)
            if (b_smp[r*LANES+k] != int'($signed(chain_a.bd_smp[(r*LANES+k)*10+:10]))) bad = 1;
          if (b_era[k] != int'(chain_a.bd_era[k])) bad = 1;
        end
      end
      if (b_mark[0] != 0) mdl_bd_n++;
      if (mdl_one_frag && chain_a.bd_eof) model_on = 0;
      if (bad) begin
        mdl_bd_bad++;
        if (mdl_bd_bad <= 5) $display("model bd mismatch at cycle %0d: cnt %0d/%0d sof %0d/%0d lane0 %0d/%0d",
          cyc, chain_a.bd_cnt, b_mark[0], chain_a.bd_sof, b_mark[1], $signed(chain_a.bd_smp[9:0]), b_smp[0]);
      end
    end
  end

  task automatic configure_open(real ratio);
    configure(ratio, 0, 0, 0, 0);
    cfg_loop_gain[27:20] = 8'd0;
    cfg_fe_cfg[7:0] = 8'd40;
  endtask

  task automatic model_start();
    int regs[5], zw[8];
    regs[0] = cfg_ta_thr;
    regs[1] = cfg_ta_guard;
    regs[2] = cfg_loop_gain;
    regs[3] = cfg_skew;
    regs[4] = cfg_fe_cfg;
    for (int k = 0; k < 8; k++) zw[k] = zone[k*32+:32];
    mdl_init(READERS, LANES, regs, zw);
    mdl_fe_bad = 0;
    mdl_bd_bad = 0;
    mdl_fe_n = 0;
    mdl_bd_n = 0;
    model_on = 1;
  endtask

  // Streams against the model after a case
  function automatic bit model_streams_bad(string name, int fe_least);
    $display("MEASURED %0s_model_fe_mismatches %0d 0", name, mdl_fe_bad);
    $display("MEASURED %0s_model_bd_mismatches %0d 0", name, mdl_bd_bad);
    if (mdl_fe_bad != 0 || mdl_bd_bad != 0 || mdl_fe_n < fe_least || mdl_bd_n < 100) begin
      $error("%0s: streams differ from the model in %0d front-end and %0d baud cycles of %0d and %0d", name,
             mdl_fe_bad, mdl_bd_bad, mdl_fe_n, mdl_bd_n);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Open loops, so the streams depend on the samples alone. With need_ref the
  // asperity must leave the gain and DC to the reference window.
  task automatic model_case(real ratio, real offset, int lead = 40, int ta_bit = 100,
                            int ta_len = 40, bit need_ref = 1'b0);
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_gap(400);
    void'(src_frag(20, 900, 1.5, 14.0, -1, 0, 0.0));
    src_gap(200);
    void'(src_frag(lead, 900, 1.0, -6.0, ta_bit, ta_len, ta_amp(150.0)));
    src_gap(200);
    src_eq_design(pref);
    ta_thr = ta_threshold();
    configure_open(ratio);
    model_start();
    run(cycles_for_source(0));
    model_on = 0;
    ta_thr = 0;
    $display("MEASURED itr_model_fe_cycles %0d -", mdl_fe_n);
    $display("MEASURED itr_model_fe_mismatches %0d 0", mdl_fe_bad);
    $display("MEASURED itr_model_bd_cycles %0d -", mdl_bd_n);
    $display("MEASURED itr_model_bd_mismatches %0d 0", mdl_bd_bad);
    if (mdl_fe_bad != 0 || mdl_bd_bad != 0 || mdl_fe_n < 100 || mdl_bd_n < 100) begin
      $error("front-end or baud stream differs from the model");
      failures++;
    end
    if (need_ref) begin
      $display("MEASURED itr_model_reference_window %0d -", est_expected.ref_win);
      if (est_expected.ref_win < 0 || dc_ok_used[0] !== 1'b1) begin
        $error("no load from the reference window (%0d); the case tests nothing", est_expected.ref_win);
        failures++;
      end
    end
  endtask

  // Zone step changed at the gate fall of a fragment whose last blocks are
  // still in the delay line, and the next fragment's gate raised before they
  // leave it: the tail keeps the fragment's step. Expected bauds from the
  // model with the fragment's zone throughout, and baud instants on
  // consecutive bit centres of the source.
  int eof1_cyc, rise2_cyc;
  bit zsw_seen_eof;

  always @(posedge clk) begin
    if (running && rst_n && zsw_cyc >= 0) begin
      if (!zsw_seen_eof && chain_a.fe_eof[0]) begin
        eof1_cyc = cyc;
        zsw_seen_eof = 1'b1;
      end
      if (rise2_cyc < 0 && chain_a.u_itr.fe_raw_sof) rise2_cyc = cyc;
    end
  end

  task automatic zone_switch_case(real ratio, real ratio2);
    int f;
    int gap;
    src_init(seed, READERS, LANES, ratio, 0.0, 1.0, 0.25);
    src_gap(400);
    f = src_frag(20, 1200, 1.0, 2.0, -1, 0, 0.0);
    // 40 cycles: the divider settles, and the delay line still holds the tail
    gap = $rtoi(40.0 * LANES * ratio);
    src_gap(gap);
    void'(src_frag(20, 600, 1.0, 2.0, -1, 0, 0.0));
    src_gap(200);
    src_eq_design(pref);
    configure_open(ratio);
    zsw_step = 24'($rtoi(4194304.0 / ratio2 + 0.5));
    zsw_armed = 1'b1;
    zsw_cyc = -1;
    eof1_cyc = -1;
    rise2_cyc = -1;
    zsw_seen_eof = 1'b0;
    mdl_one_frag = 1;
    model_start();
    meas_lo = src_preamble_bit(f) + 128;
    meas_hi = src_last_bit(f) - 30;
    skip_check = 0;
    run(cycles_for_source(0));
    model_on = 0;
    mdl_one_frag = 0;
    $display("MEASURED itr_zone_switch_r%0d_tail_cycles %0d -", $rtoi(ratio * 10000), eof1_cyc - zsw_cyc);
    $display("MEASURED itr_zone_switch_r%0d_bd_cycles %0d -", $rtoi(ratio * 10000), mdl_bd_n);
    $display("MEASURED itr_zone_switch_r%0d_bd_mismatches %0d 0", $rtoi(ratio * 10000), mdl_bd_bad);
    $display("MEASURED itr_zone_switch_r%0d_slips %0d 0", $rtoi(ratio * 10000), slips);
    // the case holds: the step changed, and the next fragment started on the
    // raw tap, while the tail was still in the delay line
    if (eof1_cyc < 0 || rise2_cyc < 0 || eof1_cyc - rise2_cyc < 8) begin
      $error("zone changed at cycle %0d, next fragment at %0d, tail ended at %0d", zsw_cyc, rise2_cyc, eof1_cyc);
      failures++;
    end
    if (mdl_fe_bad != 0 || mdl_bd_bad != 0 || mdl_bd_n < 100) begin
      $error("fragment differs from the model at its own step: %0d front-end, %0d baud cycles", mdl_fe_bad, mdl_bd_bad);
      failures++;
    end
    if (err_n < 1000 || slips != 0) begin
      $error("%0d bauds on the source's bits, %0d lost or repeated", err_n, slips);
      failures++;
    end
    zsw_cyc = -1;
  endtask


  // --------------------------------------------------------------------------
  // A read gate cut inside the preamble, then the next fragment at the same or
  // another step: the cut fragment takes nominal loads of its own step, the
  // next one its own estimate, and every fragment is resampled at its own step
  // --------------------------------------------------------------------------
  typedef struct {
    longint pos;
    longint integ;
    bit     integ_ok;
    longint step;
    bit     lead;
    longint sr;
  } take_t;

  take_t takes[$];
  logic [READERS-1:0] dc_ok_q[$], gain_ok_q[$];
  logic [READERS*14-1:0] dc_q[$];
  logic [READERS*16-1:0] gain_q[$];
  int cut_fall_cyc, cut_rise_cyc, cut_finishes, cut_estimates;
  int frag2_step_bad;
  longint frag2_step;
  bit cut_on;
  logic cut_gate_q;

  always @(posedge clk) begin
    cut_gate_q <= gate;
    if (cut_on && running && rst_n) begin
      if (chain_a.u_itr.fe_sof_next) begin
        take_t t;
        t.pos = longint'(chain_a.u_itr.acq_pos);
        t.integ = longint'($signed(chain_a.u_itr.acq_integ));
        t.integ_ok = chain_a.u_itr.acq_integ_ok;
        t.step = longint'(chain_a.u_itr.acq_step);
        t.lead = chain_a.u_itr.acq_lead;
        t.sr = longint'(chain_a.u_itr.step_sof);
        takes.push_back(t);
      end
      if (chain_a.g_fe[0].u_fe.u_corr.d_sof) begin
        dc_ok_q.push_back(chain_a.acq_dc_ok);
        dc_q.push_back(chain_a.acq_dc);
      end
      if (chain_a.g_fe[0].u_fe.u_corr.mark[4][1]) begin
        gain_ok_q.push_back(chain_a.acq_gain_ok);
        gain_q.push_back(chain_a.acq_gain);
      end
      if (cut_fall_cyc < 0 && cut_rise_cyc < 0 && gate === 1'b0 && cut_gate_q === 1'b1) cut_fall_cyc = cyc;
      if (cut_fall_cyc >= 0 && cut_rise_cyc < 0 && gate === 1'b1 && cut_gate_q === 1'b0) cut_rise_cyc = cyc;
      if (chain_a.u_itr.u_est.u_win.fend) cut_finishes++;
      if (chain_a.u_itr.u_est.acq_rdy) cut_estimates++;
      if (takes.size() >= 2 && chain_a.u_itr.in_block && longint'(chain_a.u_itr.step_frag) != frag2_step)
        frag2_step_bad++;
    end
  end

  task automatic cut_loads_clear();
    takes.delete();
    dc_ok_q.delete();
    dc_q.delete();
    gain_ok_q.delete();
    gain_q.delete();
    cut_estimates = 0;
    est_checked = 0;
  endtask

  task automatic cut_clear();
    cut_loads_clear();
    cut_fall_cyc = -1;
    cut_rise_cyc = -1;
    cut_finishes = 0;
    frag2_step_bad = 0;
  endtask

  function automatic int cut_cycles();
    return $rtoi(src_samples() / LANES) + FE_LAT + 40;
  endfunction

  // Whole source with the cut monitors on
  task automatic cut_run_source();
    cut_on = 1;
    run(cut_cycles());
    cut_on = 0;
    model_on = 0;
  endtask

  function automatic real rms_now();
    return $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
  endfunction

  // Lock on the measured fragment
  function automatic bit lock_bad(string name);
    if (err_n < 500 || slips != 0 || !(rms_now() < 0.1)) begin
      $error("%0s: %0d bauds measured, rms %0.4f, %0d slips", name, err_n, rms_now(), slips);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit estimates_bad(string name, int estimates);
    if (cut_estimates != estimates || est_checked != estimates) begin
      $error("%0s: %0d estimates, %0d checked against the chapter, expected %0d", name, cut_estimates, est_checked,
             estimates);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  int cut_cases, cut_abandoned, cut_finished_low;
  bit cut_alone;
  bit cut_model;
  real cut_err2;
  longint cut_errn;

  task automatic cut_total(string name);
    real rms;
    rms = $sqrt(cut_err2 / (cut_errn > 0 ? cut_errn : 1));
    $display("MEASURED %0s_cases %0d -", name, cut_cases);
    $display("MEASURED %0s_rms %0.4f 0.04", name, rms);
    $display("MEASURED %0s_abandoned %0d -", name, cut_abandoned);
    $display("MEASURED %0s_finished_low %0d -", name, cut_finished_low);
    if (!cut_model && !(rms < 0.04)) begin
      $error("rms timing error %0.4f over every case's next fragment", rms);
      failures++;
    end
  endtask

  task automatic cut_case(real ratio, real ratio2, int cut_bit, int gap, real offset);
    int f1, f2, bits;
    real rms;
    longint step1;
    string name;
    take_t t1, t2;
    bit bad;
    name = $sformatf("itr_cut_r%0d_r%0d_b%0d_g%0d_%0s", $rtoi(ratio * 10000), $rtoi(ratio2 * 10000),
                     cut_bit, gap, off_name(offset));
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio2), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    // the gate rises 32 bits before the preamble and falls at bit cut_bit
    src_preamble_len(cut_bit);
    f1 = src_frag(32, 0, 1.0, -6.0, -1, 0, 0.0);
    if (cut_alone) src_gate_off(f1);
    if (ratio2 != ratio) src_rate(ratio2);
    bits = $rtoi(real'(gap * LANES) / src_bit_len_at(src_nbits()) + 0.5);
    src_gap(bits);
    f2 = src_frag(32, 900, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    // against the model the loops stay open, so the streams depend on the
    // samples alone and not on the stand-in equalizer
    if (cut_model) configure_open(ratio);
    else if (gains_given || ratio2 > 0.6) configure(ratio, kp_a, ki_a, kp_t, ki_t);
    else configure(ratio, kp_a - 1, ki_a - 1, kp_t - 1, ki_t - 1);
    step1 = longint'(zone[23:0]);
    frag2_step = longint'($rtoi(4194304.0 / ratio2 + 0.5));
    // the next command's zone is dispatched at the cut fragment's gate fall
    if (ratio2 != ratio) begin
      zsw_step = 24'(frag2_step);
      zsw_armed = 1'b1;
    end
    cut_clear();
    meas_lo = src_preamble_bit(f2) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 0;
    if (cut_model) begin
      mdl_zone_on = 1;
      model_start();
    end
    cut_run_source();
    mdl_zone_on = 0;
    zsw_armed = 1'b0;
    if (cut_model && model_streams_bad(name, 100)) failures++;
    rms = rms_now();
    cut_cases++;
    $display("MEASURED %0s_gap_cycles %0d %0d", name, cut_rise_cyc - cut_fall_cyc, gap);
    $display("MEASURED %0s_rms %0.4f 0.04", name, rms);
    $display("MEASURED %0s_slips %0d 0", name, slips);

    // the case holds: the gate fell in the preamble and the next rose after
    // the requested gap, within the interface's rules
    if (cut_fall_cyc < 0 || cut_rise_cyc < 0 || cut_rise_cyc - cut_fall_cyc < 4 ||
        cut_rise_cyc - cut_fall_cyc > gap + 2 || cut_rise_cyc - cut_fall_cyc < gap - 2 ||
        (ratio2 != ratio && cut_rise_cyc - cut_fall_cyc < 32)) begin
      $error("%0s: gate fell at cycle %0d and rose at %0d", name, cut_fall_cyc, cut_rise_cyc);
      failures++;
    end
    // windows of the cut fragment abandoned by the next sof, or finished with
    // the gate low; an estimate for the next fragment alone
    if (cut_finishes == 1) cut_abandoned++;
    else if (cut_finishes == 2) cut_finished_low++;
    else begin
      $error("%0s: %0d finish cycles", name, cut_finishes);
      failures++;
    end
    if (estimates_bad(name, 1)) failures++;
    if (takes.size() != 2 || dc_ok_q.size() != 2 || gain_ok_q.size() != 2) begin
      $error("%0s: %0d fragments taken, %0d DC and %0d gain loads", name, takes.size(), dc_ok_q.size(),
             gain_ok_q.size());
      failures++;
      return;
    end

    // nominal loads of the cut fragment's own step
    t1 = takes[0];
    bad = t1.pos != 64'h0C0_0000 || t1.integ != 0 || t1.integ_ok || t1.step != step1 || t1.lead ||
        t1.sr != step1 || dc_ok_q[0] != '0 || gain_ok_q[0] != '0;
    if (bad) begin
      $error("%0s: cut fragment took pos %h integ %0d/%0b step %h lead %0b Sr %h dc_ok %b gain_ok %b, nominal step %h",
             name, t1.pos, t1.integ, t1.integ_ok, t1.step, t1.lead, t1.sr, dc_ok_q[0], gain_ok_q[0], step1);
      failures++;
    end

    // the next fragment's own estimate at each use point
    t2 = takes[1];
    bad = t2.pos != est_expected.pos || t2.integ != est_expected.integ ||
        t2.integ_ok != est_expected.integ_ok || t2.step != est_expected.step ||
        t2.lead != est_expected.lead || t2.sr != frag2_step;
    for (int r = 0; r < READERS; r++) begin
      if (dc_ok_q[1][r] != est_expected.dc_ok[r] || gain_ok_q[1][r] != est_expected.gain_ok[r]) bad = 1;
      if (est_expected.dc_ok[r] && dc_q[1][r*14+:14] != 14'(est_expected.dc[r])) bad = 1;
      if (est_expected.gain_ok[r] && gain_q[1][r*16+:16] != 16'(est_expected.gain[r])) bad = 1;
    end
    if (bad || frag2_step_bad != 0) begin
      $error("%0s: next fragment took pos %h/%h integ %0d/%0d step %h/%h Sr %h/%h, %0d blocks at another step",
             name, t2.pos, est_expected.pos, t2.integ, est_expected.integ, t2.step, est_expected.step, t2.sr,
             frag2_step, frag2_step_bad);
      failures++;
    end

    // locked on its own preamble; the acquisition target applies to the
    // errors of all cases together, because a single 24 dB realization of the
    // small build can reach 9% rms with no cut fragment before it
    if (!cut_model && lock_bad(name)) failures++;
    cut_err2 += err_sum2;
    cut_errn += err_n;
  endtask


  // A long fragment that finds its sync mark, a cut fragment and a third one,
  // all of one command: the cut fragment starts warm from the first, and the
  // third only when the cut fragment saw a sync mark after its own first
  // decisions, which the testbench follows from its own sync pulses
  int warm_frag[$];
  int warm_want[$];
  int fe_sofs, ld_sofs, early_ends;
  bit sync_since;
  bit warm_next;

  always @(posedge clk) begin
    if (running && rst_n) begin
      if (chain_a.fe_sof[0]) begin
        fe_sofs++;
        if (warm_next && !chain_a.fe_sof_cmd[0]) warm_want.push_back(fe_sofs);
      end
      if (chain_a.fe_eof[0]) begin
        // a fragment that ends before its own first decisions
        if (ld_sofs + int'(chain_a.ld_sof) < fe_sofs) early_ends++;
        warm_next = (ld_sofs + int'(chain_a.ld_sof) == fe_sofs) && (sm_track || (sync_since && !chain_a.ld_sof));
      end
      if (chain_a.ld_sof) ld_sofs++;
      sync_since = chain_a.ld_sof ? 1'b0 : (sync_since | sm_track);
      if (chain_a.u_itr.warm_load) warm_frag.push_back(fe_sofs);
    end
  end

  task automatic cut_warm_case(real ratio, int lead, int cut_bit, int gap, real offset);
    int f1, f3, bits;
    real rms;
    string name;
    name = $sformatf("itr_cut_warm_r%0d_l%0d_b%0d_g%0d_%0s", $rtoi(ratio * 10000), lead, cut_bit, gap,
                     off_name(offset));
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    f1 = src_frag(40, 1200, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_preamble_len(cut_bit);
    void'(src_frag(lead, 0, 1.0, -6.0, -1, 0, 0.0));
    bits = $rtoi(real'(gap * LANES) / src_bit_len() + 0.5);
    src_gap(bits);
    f3 = src_frag(32, 900, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    meas_lo = src_preamble_bit(f3) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 0;
    warm_frag.delete();
    warm_want.delete();
    fe_sofs = 0;
    ld_sofs = 0;
    sync_since = 0;
    warm_next = 0;
    gate_rises = 0;
    cmd_first_v = 1'b1;
    warm_mode = 1'b1;
    run(cut_cycles());
    warm_mode = 1'b0;
    cmd_first_v = 1'b1;
    rms = rms_now();
    $display("MEASURED %0s_warm_starts %0d %0d", name, warm_frag.size(), warm_want.size());
    $display("MEASURED %0s_rms %0.4f 0.1", name, rms);
    if (fe_sofs != 3 || gate_rises != 3) begin
      $error("%0s: %0d gate rises and %0d fragments taken, expected 3", name, gate_rises, fe_sofs);
      failures++;
    end
    if (warm_frag != warm_want || warm_want.size() == 0 || warm_want[0] != 2) begin
      $error("%0s: warm starts in fragments %p, expected %p", name, warm_frag, warm_want);
      failures++;
    end
    if (lock_bad(name)) failures++;
  endtask

  // A run of fragments with the gate high for one cycle and low for four, then
  // a fragment at the same step: the load queue fills to its bound, every run
  // fragment takes nominal loads and the last its estimate
  int run_fill_max;

  always @(posedge clk) begin
    if (cut_on && running && rst_n) begin
      int fill;
      fill = int'(chain_a.u_itr.u_frag.wr_ptr - chain_a.u_itr.u_frag.nco_ptr);
      if (fill > run_fill_max) run_fill_max = fill;
    end
  end

  task automatic cut_run_case(real ratio, int frags, real offset);
    int f, bits, first;
    string name;
    bit bad;
    name = $sformatf("itr_cut_run_r%0d_n%0d_%0s", $rtoi(ratio * 10000), frags, off_name(offset));
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    // Source cycle k samples the gate of the bit under its lane 0, sample
    // k * LANES, so a one-bit fragment on that bit is a gate of one cycle.
    first = $rtoi($ceil((real'(src_nbits()) * src_bit_len() + 8.0) / LANES)) + 1;
    for (int i = 0; i < frags; i++) begin
      bits = $rtoi($floor((real'((first + 5 * i) * LANES) - 8.0) / src_bit_len()));
      src_gap(bits - src_nbits());
      src_preamble_len(1);
      void'(src_frag(0, 0, 1.0, -6.0, -1, 0, 0.0));
    end
    src_gap($rtoi(5.0 * LANES / src_bit_len()));
    f = src_frag(32, 900, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    if (cut_model) configure_open(ratio);
    else configure(ratio, kp_a, ki_a, kp_t, ki_t);
    frag2_step = longint'(zone[23:0]);
    cut_clear();
    run_fill_max = 0;
    meas_lo = src_preamble_bit(f) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 0;
    if (cut_model) model_start();
    cut_run_source();
    $display("MEASURED %0s_queue_fill %0d %0d", name, run_fill_max, 32);
    // the bound of the chapter, fragments 5 cycles apart for DLY + 6 cycles
    if (run_fill_max < (DLY + 6) / 5 || run_fill_max > 32) begin
      $error("%0s: load queue held at most %0d fragments", name, run_fill_max);
      failures++;
    end
    if (takes.size() != frags + 1 || dc_ok_q.size() != frags + 1 || gain_ok_q.size() != frags + 1 ||
        cut_estimates != 1 || est_checked != 1) begin
      $error("%0s: %0d fragments taken, %0d DC and %0d gain loads, %0d estimates (%0d checked)", name,
             takes.size(), dc_ok_q.size(), gain_ok_q.size(), cut_estimates, est_checked);
      failures++;
      return;
    end
    bad = 0;
    for (int i = 0; i < frags; i++) begin
      if (takes[i].pos != 64'h0C0_0000 || takes[i].integ != 0 || takes[i].integ_ok ||
          takes[i].step != frag2_step || takes[i].sr != frag2_step || dc_ok_q[i] != '0 ||
          gain_ok_q[i] != '0)
        bad = 1;
    end
    if (takes[frags].pos != est_expected.pos || takes[frags].integ != est_expected.integ ||
        takes[frags].step != est_expected.step || takes[frags].sr != frag2_step)
      bad = 1;
    if (bad) begin
      $error("%0s: a run fragment took other than nominal loads, or the last not its estimate", name);
      failures++;
    end
    if (cut_model ? model_streams_bad(name, 0) : lock_bad(name)) failures++;
  endtask

  task automatic cut_sweep(real ratio, real ratio2, int gap_lo);
    int gaps[$];
    int cuts[3] = '{8, 64, 127};
    gaps = '{4, 8, 16, 24, 32, 40, 51, 64, 100, 160};
    est_check = 1;
    foreach (gaps[g]) begin
      if (gaps[g] < gap_lo) continue;
      foreach (cuts[c]) begin
        cut_case(ratio, ratio2, cuts[c], gaps[g], (g % 2 == 0) ? 0.005 : -0.005);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Runs
  // --------------------------------------------------------------------------

  // Electronic noise per sample for the test plan's nominal SNR (24 dB against
  // the isolated transition peak, noise taken in half the bit rate).
  real snr_db;

  function automatic real noise_sigma(real ratio);
    return src_peak() / $pow(10.0, snr_db / 20.0) / $sqrt(ratio);
  endfunction

  int kp_a, ki_a, kp_t, ki_t;
  bit gains_given;

  real jitter_rms;
  int  acq_len;

  task automatic configure(real ratio, int kp_acq, int ki_acq, int kp_trk, int ki_trk);
    zone = '0;
    zone[23:0] = 24'($rtoi(4194304.0 / ratio + 0.5));
    zone[31] = 1'b1;
    cfg_ta_thr = ta_thr;
    cfg_ta_guard = {19'd0, 5'(ta_gb), 8'(ta_ga)};
    cfg_fe_cfg = {7'd0, 9'(pref), 4'd0, 4'd10, 8'd0};
    cfg_loop_gain = {4'(acq_len), 4'd9, 4'd7, 5'(ki_trk), 5'(kp_trk), 5'(ki_acq), 5'(kp_acq)};
    cfg_skew = 32'd16;
  endtask

  task automatic run(int cycles);
    running = 1;
    gate_q = 0;
    since_sof = -1;
    err_sum2 = 0;
    err1_sum2 = 0;
    err_max = 0;
    err_n = 0;
    slips = 0;
    last_bit = -10;
    gb_bad = 0;
    gb_bauds = 0;
    gb_bubbles = 0;
    gb_groups = 0;
    gb_in = 0;
    gq.delete();
    lat_smp_cyc = -1;
    lat_nco_cyc = -1;
    rst_n = 0;
    repeat (4) @(posedge clk);
    rst_n = 1;
    start_cyc = cyc;
    repeat (cycles) @(posedge clk);
    running = 0;
    gate <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Asperity detection on the perpendicular medium: the register's reset
  // threshold, because a run of one polarity sums to 8 * 64 without an
  // asperity, and bursts of the test plan's nominal 6 Vpk
  bit perp_mode;

  // Preamble target at the front end: the FE_CFG reset value on the
  // perpendicular medium, whose data swing is 3.8 times its preamble
  int pref;

  function automatic int ta_threshold();
    return perp_mode ? 700 : 300;
  endfunction

  function automatic real ta_amp(real amp);
    return perp_mode ? 6.0 * 64.0 : amp;
  endfunction

  function automatic int cycles_for_source(int extra);
    return int'(real'(src_nbits()) * src_bit_len() / LANES) + FE_LAT + 40 + extra;
  endfunction

  function automatic string off_name(real offset);
    return offset > 0.0 ? "pos" : offset < 0.0 ? "neg" : "zero";
  endfunction

  // Acquisition: previous fragment at another gain and DC, measured fragment
  // after it; the error is measured over 512 bits after the preamble.
  task automatic acq_case(real ratio, real offset);
    int f;
    real rms;
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    void'(src_frag(20, 1500, 1.5, 14.0, -1, 0, 0.0));
    src_gap(200);
    f = src_frag(40, 1200, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    // Loop gains per zone, as firmware sets them: the loop latency in bauds
    // halves at ratio 0.5, which leaves room for one step more gain.
    if (gains_given || ratio > 0.6) configure(ratio, kp_a, ki_a, kp_t, ki_t);
    else configure(ratio, kp_a - 1, ki_a - 1, kp_t - 1, ki_t - 1);
    meas_lo = src_preamble_bit(f) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    run(cycles_for_source(0));
    rms = $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
    $display("MEASURED itr_acq_freq_err_%0s_r%0d %0.5f -", off_name(offset), $rtoi(ratio * 10000),
             freq_load - (1.0 / ratio) * (1.0 / (1.0 + offset) - 1.0));
    $display("MEASURED itr_acq_rms_%0s_r%0d_%0s %0.4f 0.04", off_name(offset), $rtoi(ratio * 10000), READERS > 1 ? "large" : "small", rms);
    $display("MEASURED itr_acq_max_%0s_r%0d_%0s %0.4f -", off_name(offset), $rtoi(ratio * 10000), READERS > 1 ? "large" : "small", err_max);
    if (READERS > 1) begin
      real rms1;
      rms1 = $sqrt(err1_sum2 / (err_n > 0 ? err_n : 1));
      $display("MEASURED itr_acq_rms_reader1_%0s_r%0d %0.4f 0.04", off_name(offset), $rtoi(ratio * 10000), rms1);
      if (!(rms1 < 0.04)) begin
        $error("reader 1 rms timing error %0.4f with the skew applied", rms1);
        failures++;
      end
    end
    if (err_n < 500) begin
      $error("only %0d bauds measured", err_n);
      failures++;
    end
    if (!(rms < 0.04)) begin
      $error("rms timing error %0.4f of a bit over the preamble and 512 bits", rms);
      failures++;
    end
  endtask

  task automatic latency_case(real ratio);
    int f;
    int lat;
    src_init(seed, READERS, LANES, ratio, 0.002, 1.0, 0.25);
    src_gap(400);
    f = src_frag(20, 700, 1.0, 0.0, -1, 0, 0.0);
    src_gap(400);
    src_sample_step($rtoi(src_bit_centre(src_preamble_bit(f) + 400)), 0.2);
    src_eq_design(pref);
    configure(ratio, 2, 0, 2, 0);
    meas_lo = 0;
    meas_hi = 0;
    skip_check = 1;
    run(cycles_for_source(0));
    lat = lat_nco_cyc - lat_smp_cyc;
    $display("MEASURED itr_latency_r%0d_%0s %0d 14", $rtoi(ratio * 10000), READERS > 1 ? "large" : "small", lat);
    if (lat_smp_cyc < 0 || lat_nco_cyc < 0) begin
      $error("no difference seen (sample cycle %0d, NCO cycle %0d)", lat_smp_cyc, lat_nco_cyc);
      failures++;
    end else if (lat > 14 || lat < 1) begin
      $error("loop latency %0d cycles", lat);
      failures++;
    end
  endtask

  // Loop latency through the blocks that hold the fewest bauds, a single baud
  // in the small build at ratio 0.5 with a negative offset. A probe run finds
  // those blocks, and the sample step is then placed on and ahead of each one.
  longint single_base[$];
  int single_cyc[$];
  bit single_probe;
  int sparse_cnt;

  always @(posedge clk) begin
    if (single_probe && running && rst_n && cyc > start_cyc + FE_LAT + 2 &&
        chain_a.u_itr.in_block && chain_a.u_itr.nco_cnt == 4'(sparse_cnt)) begin
      single_cyc.push_back(cyc);
      single_base.push_back(adc_start[cyc-FE_LAT]);
    end
  end

  task automatic latency_single_case(real ratio, real offset);
    int f;
    int lat;
    int lat_max;
    int lat_all;
    int reached;
    int runs;
    longint blocks[$];
    longint from;
    string name;
    sparse_cnt = $rtoi($floor(LANES * ratio * (1.0 + offset)));
    name = $sformatf("r%0d_%0s_%0s", $rtoi(ratio * 10000), off_name(offset), READERS > 1 ? "large" : "small");
    src_init(seed, READERS, LANES, ratio, offset, 1.0, 0.25);
    src_gap(400);
    f = src_frag(20, 700, 1.0, 0.0, -1, 0, 0.0);
    src_gap(400);
    from = longint'(src_bit_centre(src_preamble_bit(f) + 200));
    src_sample_step(-1, 0.0);
    src_eq_design(pref);
    configure(ratio, 2, 0, 2, 0);
    meas_lo = 0;
    meas_hi = 0;
    skip_check = 1;
    single_cyc.delete();
    single_base.delete();
    single_probe = 1;
    run(cycles_for_source(0));
    foreach (single_base[i]) if (single_base[i] >= from && blocks.size() < 3) blocks.push_back(single_base[i]);
    $display("MEASURED itr_latency_sparse_bauds_%0s %0d -", name, sparse_cnt);
    $display("MEASURED itr_latency_single_blocks %0d 1", blocks.size());
    lat_max = 0;
    lat_all = 0;
    reached = 0;
    runs = 0;
    foreach (blocks[b]) begin
      for (int d = -24; d <= 8; d += 2) begin
        bit hit;
        src_init(seed, READERS, LANES, ratio, offset, 1.0, 0.25);
        src_gap(400);
        f = src_frag(20, 700, 1.0, 0.0, -1, 0, 0.0);
        src_gap(400);
        src_sample_step(int'(blocks[b] + d), 0.2);
        src_eq_design(pref);
        single_cyc.delete();
        single_base.delete();
        run(cycles_for_source(0));
        runs++;
        if (lat_smp_cyc < 0 || lat_nco_cyc < 0) continue;
        lat = lat_nco_cyc - lat_smp_cyc;
        if (lat > lat_all) lat_all = lat;
        hit = 0;
        foreach (single_cyc[i]) if (single_cyc[i] >= lat_smp_cyc && single_cyc[i] <= lat_nco_cyc) hit = 1;
        if (debug) $display("DBGL block %0d step %0d latency %0d sparse %0d", blocks[b], d, lat, hit);
        if (hit) begin
          reached++;
          if (lat > lat_max) lat_max = lat;
        end
      end
    end
    single_probe = 0;
    $display("MEASURED itr_latency_single_runs %0d %0d", reached, runs);
    $display("MEASURED itr_latency_single_%0s %0d 14", name, lat_max);
    $display("MEASURED itr_latency_any_%0s %0d 14", name, lat_all);
    // every block of a single baud must be reached where the build and offset
    // give them, and the sparsest blocks otherwise
    if (reached == 0 || (LANES * ratio * (1.0 + offset) < 2.0 && sparse_cnt != 1)) begin
      $error("no run had a block of %0d bauds inside its latency span; the case was not reached", sparse_cnt);
      failures++;
    end else if (lat_max > 14 || lat_all > 14) begin
      $error("loop latency %0d cycles through a block of %0d bauds, %0d in any run", lat_max, sparse_cnt, lat_all);
      failures++;
    end
  endtask

  task automatic slip_case(real ratio, real offset, int bits);
    int f;
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_gap(400);
    f = src_frag(30, bits, 1.0, 3.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    meas_lo = src_preamble_bit(f);
    meas_hi = src_last_bit(f) - 30;
    skip_check = 0;
    run(cycles_for_source(0));
    $display("MEASURED itr_slips_%0s_r%0d %0d 0", offset > 0 ? "pos" : "neg", $rtoi(ratio * 10000), slips);
    $display("MEASURED gbox_bubbles_%0s_r%0d %0d -", offset > 0 ? "pos" : "neg", $rtoi(ratio * 10000), gb_bubbles);
    $display("MEASURED gbox_groups_%0s_r%0d %0d -", offset > 0 ? "pos" : "neg", $rtoi(ratio * 10000), gb_groups);
    $display("MEASURED itr_slip_rms_%0s_r%0d %0.4f 0.04", offset > 0 ? "pos" : "neg", $rtoi(ratio * 10000), $sqrt(err_sum2 / (err_n > 0 ? err_n : 1)));
    if (err_n < bits - 200) begin
      $error("only %0d bauds checked of %0d bits", err_n, bits);
      failures++;
    end
    if (slips != 0) begin
      $error("%0d lost or repeated bauds", slips);
      failures++;
    end
    if (gb_bad != 0 || gb_bauds == 0) begin
      $error("gearbox: %0d mismatches in %0d bauds", gb_bad, gb_bauds);
      failures++;
    end
  endtask

  // Asperity over the first half of the preamble: windows that hold flagged
  // samples must not be used, and the loop must still lock on the data.
  task automatic ta_case(real ratio, real offset, int lead);
    int f;
    real rms;
    longint w2, w3;
    int step_i;
    bit bad1, bad2, any_bad, ref_clean;
    int want_ok;
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_gap(400);
    void'(src_frag(20, 1500, 1.5, 14.0, -1, 0, 0.0));
    src_gap(200);
    f = src_frag(lead, 1500, 1.0, -6.0, 0, 64, ta_amp(150.0));
    src_gap(200);
    src_eq_design(pref);
    ta_thr = ta_threshold();
    ta_ga = 16;
    ta_gb = 8;
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    meas_lo = src_preamble_bit(f) + 400;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    run(cycles_for_source(0));
    // guaranteed windows 4 and 6 of the measured fragment, as placed by the
    // estimator: 32 samples from ceil(16 k step)
    step_i = $rtoi(4194304.0 / ratio + 0.5);
    w2 = (longint'(step_i) * 64 + 4194303) / 4194304;
    w3 = (longint'(step_i) * 96 + 4194303) / 4194304;
    bad1 = 0;
    bad2 = 0;
    for (int r = 0; r < READERS; r++) begin
      for (longint n = 0; n < 32; n++) begin
        bad1 |= flagged(r, sof_sample + w2 + n);
        bad2 |= flagged(r, sof_sample + w3 + n);
      end
    end
    // with windows 4 and 6 flagged, the loads come from the reference window
    // of a set of two or more, which must be clean for reader 0
    ref_clean = 0;
    if (est_expected.ref_win >= 0) begin
      longint wr;
      wr = (longint'(step_i) * 16 * est_expected.ref_win + 4194303) / 4194304;
      ref_clean = 1;
      for (longint n = 0; n < 32; n++) if (flagged(0, sof_sample + wr + n)) ref_clean = 0;
    end
    want_ok = !(bad1 && bad2) || ref_clean;
    rms = $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
    $display("MEASURED itr_ta_windows_flagged_lead%0d_off%0d %0d -", lead, $rtoi(offset * 1000), int'(bad1) + int'(bad2));
    $display("MEASURED itr_ta_reference_window_lead%0d_off%0d %0d -", lead, $rtoi(offset * 1000), est_expected.ref_win);
    $display("MEASURED itr_ta_rms_lead%0d_off%0d %0.4f 0.04", lead, $rtoi(offset * 1000), rms);
    if (offset != 0.0)
      $display("MEASURED itr_ta_freq_err_lead%0d_off%0d %0.3f -", lead, $rtoi(offset * 1000),
               (freq_load - (1.0 / ratio) * (1.0 / (1.0 + offset) - 1.0)) / ((1.0 / ratio) * offset));
    // From a lead of 30 bits the asperity reaches window 4; at shorter leads it
    // must still flag some window of the estimator
    any_bad = 0;
    for (int k = 0; k < 11; k++) begin
      longint wk;
      wk = (longint'(step_i) * 16 * k + 4194303) / 4194304;
      for (longint n = 0; n < 32; n++) any_bad |= flagged(0, sof_sample + wk + n);
    end
    if ((lead >= 30 && !bad1) || !any_bad) begin
      $error("the asperity did not reach window 4 (%0d) or any window (%0d); the case tests nothing", bad1, any_bad);
      failures++;
    end
    if (dc_ok_used[0] !== want_ok[0] || gain_ok_used[0] !== want_ok[0]) begin
      $error("DC and gain loads valid %b %b, expected %0d", dc_ok_used[0], gain_ok_used[0], want_ok);
      failures++;
    end
    // every window of the set behind a frequency load must be clean
    if (chain_a.u_itr.u_est.acq_integ_ok) begin
      for (int k = 0; k < 11; k++) begin
        longint wk;
        if (!est_expected.set[k]) continue;
        wk = (longint'(step_i) * 16 * k + 4194303) / 4194304;
        for (longint n = 0; n < 32; n++) begin
          if (flagged(est_expected.lead, sof_sample + wk + n)) begin
            $error("frequency loaded from window %0d, which holds flagged samples", k);
            failures++;
            break;
          end
        end
      end
    end
    if (!(rms < 0.04)) begin
      $error("rms timing error %0.4f after the asperity", rms);
      failures++;
    end
    ta_thr = 0;
  endtask

  // Source with an asperity on the readers of mask, after a fragment at
  // another gain and DC
  task automatic ta_one_reader(real ratio, real offset, int mask, int ta_bit, int ta_len,
                               output int f);
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_gap(400);
    void'(src_frag(20, 1500, 1.5, 14.0, -1, 0, 0.0));
    src_gap(200);
    src_ta_readers(mask);
    f = src_frag(40, 1500, 1.0, -6.0, ta_bit, ta_len, ta_amp(400.0));
    src_gap(200);
    src_eq_design(pref);
    ta_thr = ta_threshold();
    ta_ga = 16;
    ta_gb = 8;
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
  endtask

  // Asperity on reader 1 alone, inside the last window of the preamble run:
  // reader 1 gives no phase advance, so the frequency load is reader 0's.
  task automatic ta_reader1_case(real ratio, real offset);
    int f;
    real rms;
    int step_i;
    longint w4;
    bit bad0, bad1;
    int checked0;
    ta_one_reader(ratio, offset, 2, 100, 16, f);
    meas_lo = src_preamble_bit(f) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    checked0 = est_checked;
    run(cycles_for_source(0));
    step_i = $rtoi(4194304.0 / ratio + 0.5);
    w4 = (longint'(step_i) * 128 + 4194303) / 4194304;
    bad0 = 0;
    bad1 = 0;
    for (longint n = 0; n < 32; n++) begin
      bad0 |= flagged(0, sof_sample + w4 + n);
      bad1 |= flagged(1, sof_sample + w4 + n);
    end
    rms = $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
    $display("MEASURED itr_ta_reader1_est_checked %0d 2", est_checked - checked0);
    $display("MEASURED itr_ta_reader1_rms_off%0d %0.4f 0.04", $rtoi(offset * 1000), rms);
    if (bad0 || !bad1) begin
      $error("window 4 flags %0d %0d, the case needs reader 1 alone flagged", bad0, bad1);
      failures++;
    end
    if (est_expected.last < 4) begin
      $error("the preamble run ends at window %0d, before the flagged window", est_expected.last);
      failures++;
    end
    if (est_checked - checked0 < 2) begin
      $error("%0d fragments' loads checked", est_checked - checked0);
      failures++;
    end
    if (!(rms < 0.04)) begin
      $error("rms timing error %0.4f with reader 1 flagged", rms);
      failures++;
    end
    ta_thr = 0;
  endtask

  // Asperity on reader 0 alone over the whole preamble: reader 1 must lead,
  // so that the phase, frequency, gain and DC loads are still made.
  task automatic ta_reader0_case(real ratio, real offset);
    int f;
    real rms;
    int step_i;
    int checked0;
    bit bad0, bad1;
    ta_one_reader(ratio, offset, 1, 0, 128, f);
    meas_lo = src_preamble_bit(f) + 160;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    checked0 = est_checked;
    run(cycles_for_source(0));
    step_i = $rtoi(4194304.0 / ratio + 0.5);
    bad0 = 1;
    bad1 = 0;
    for (int k = 4; k <= 6; k++) begin
      longint wk;
      bit b0, b1;
      wk = (longint'(step_i) * 16 * k + 4194303) / 4194304;
      b0 = 0;
      b1 = 0;
      for (longint n = 0; n < 32; n++) begin
        b0 |= flagged(0, sof_sample + wk + n);
        b1 |= flagged(1, sof_sample + wk + n);
      end
      bad0 &= b0;
      bad1 |= b1;
    end
    rms = $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
    $display("MEASURED itr_ta_reader0_lead %0d 1", chain_a.u_itr.u_est.acq_lead);
    $display("MEASURED itr_ta_reader0_loads %0d%0d%0d%0d 1111", chain_a.u_itr.u_est.acq_integ_ok,
             est_expected.last >= 0, chain_a.u_itr.u_est.acq_gain_ok[1], chain_a.u_itr.u_est.acq_dc_ok[1]);
    $display("MEASURED itr_ta_reader0_rms_off%0d %0.4f 0.04", $rtoi(offset * 1000), rms);
    if (!bad0 || bad1) begin
      $error("guaranteed windows flagged on reader 0 %0d, on reader 1 %0d; the case needs reader 0 alone",
             bad0, bad1);
      failures++;
    end
    if (est_checked - checked0 < 2) begin
      $error("%0d fragments' loads checked", est_checked - checked0);
      failures++;
    end
    if (chain_a.u_itr.u_est.acq_lead !== 1'b1) begin
      $error("reader 1 does not lead");
      failures++;
    end
    if (chain_a.u_itr.u_est.acq_integ_ok !== 1'b1 || est_expected.last < 0) begin
      $error("no frequency (%b) or phase (window %0d) load", chain_a.u_itr.u_est.acq_integ_ok,
             est_expected.last);
      failures++;
    end
    if (chain_a.u_itr.u_est.acq_gain_ok[1] !== 1'b1 || chain_a.u_itr.u_est.acq_dc_ok[1] !== 1'b1) begin
      $error("reader 1 gain and DC loads valid %b %b", chain_a.u_itr.u_est.acq_gain_ok[1],
             chain_a.u_itr.u_est.acq_dc_ok[1]);
      failures++;
    end
    if (!(rms < 0.04)) begin
      $error("rms timing error %0.4f with reader 0 flagged", rms);
      failures++;
    end
    ta_thr = 0;
  endtask

  // A 32-fragment read of one command: every fragment after the first starts
  // warm from the loop's frequency at the end of the one before it.
  int warm_loads;
  int gate_rises;
  bit warm_mode;

  always @(posedge clk) begin
    if (running && rst_n && chain_a.u_itr.warm_load) warm_loads++;
    if (running && gate && !gate_q) gate_rises++;
    if (warm_mode && running && !gate && gate_rises > 0) cmd_first_v <= 1'b0;
  end

  task automatic warm_case(real ratio, real offset);
    int f[32];
    real rms;
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    for (int i = 0; i < 32; i++) begin
      f[i] = src_frag(40, 1200, 1.0, -6.0, -1, 0, 0.0);
      src_gap(200);
    end
    src_eq_design(pref);
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    meas_lo = src_preamble_bit(f[0]) + 128;
    meas_hi = meas_lo + 512;
    extra_lo.delete();
    extra_hi.delete();
    for (int i = 1; i < 32; i++) begin
      extra_lo.push_back(src_preamble_bit(f[i]) + 128);
      extra_hi.push_back(src_preamble_bit(f[i]) + 640);
    end
    skip_check = 0;
    warm_loads = 0;
    gate_rises = 0;
    cmd_first_v = 1'b1;
    warm_mode = 1'b1;
    run(cycles_for_source(0));
    warm_mode = 1'b0;
    rms = $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
    $display("MEASURED itr_warm_loads_%0s_r%0d %0d 31", off_name(offset), $rtoi(ratio * 10000), warm_loads);
    $display("MEASURED itr_warm_rms_%0s_r%0d_%0s %0.4f 0.04", off_name(offset), $rtoi(ratio * 10000),
             READERS > 1 ? "large" : "small", rms);
    $display("MEASURED itr_warm_slips_%0s_r%0d %0d 0", off_name(offset), $rtoi(ratio * 10000), slips);
    if (warm_loads != 31) begin
      $error("%0d warm starts in 31 fragments after the first", warm_loads);
      failures++;
    end
    if (err_n < 32 * 450 || !(rms < 0.04) || slips != 0) begin
      $error("warm fragments: %0d bauds, rms %0.4f, %0d slips", err_n, rms, slips);
      failures++;
    end
    extra_lo.delete();
    extra_hi.delete();
    cmd_first_v = 1'b1;
  endtask

  // Asperity over the first 64 preamble bits at gate leads of 16 to 64 bits
  task automatic ta_leads_case(real ratio);
    for (int lead = 16; lead <= 64; lead += 16) begin
      ta_case(ratio, 0.005, lead);
      ta_case(ratio, -0.005, lead);
    end
    ta_case(ratio, 0.005, 56);
    ta_case(ratio, -0.005, 56);
  endtask

  // Reset in the middle of a fragment: the next fragment acquires as if the
  // block had just been started, and no invariant breaks on the way.
  task automatic reset_case(real ratio, real offset);
    int f;
    real rms;
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_gap(400);
    void'(src_frag(20, 3000, 1.5, 14.0, -1, 0, 0.0));
    src_gap(400);
    f = src_frag(40, 1500, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    meas_lo = src_preamble_bit(f) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 0;
    fork
      run(cycles_for_source(0));
      begin
        // about a third into the first fragment
        repeat (4 + int'(1200.0 * src_bit_len() / LANES)) @(posedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        rst_n = 1'b1;
      end
    join
    rms = $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
    $display("MEASURED itr_reset_rms_r%0d %0.4f 0.04", $rtoi(ratio * 10000), rms);
    $display("MEASURED itr_reset_slips_r%0d %0d 0", $rtoi(ratio * 10000), slips);
    if (err_n < 400 || !(rms < 0.04) || slips != 0 || gb_bad != 0) begin
      $error("after a reset: %0d bauds, rms %0.4f, %0d slips, %0d gearbox mismatches", err_n, rms, slips, gb_bad);
      failures++;
    end
  endtask

  `include "tb_kkp_itr_find.svh"
  `include "tb_kkp_itr_lat.svh"
  `include "tb_kkp_itr_frag.svh"

  initial begin
    failures = 0;
    raw_sof_cyc = -1;
    est_ready_max = 0;
    ta_thr = 0;
    ta_ga = 16;
    ta_gb = 8;
    model_on = 0;
    find_on = 0;
    est_table_only = 0;
    if (!$value$plusargs("find_len=%d", find_len)) find_len = 100;
    est_check = 0;
    est_checked = 0;
    est_bad = 0;
    cfg_ta_thr = 0;
    cfg_ta_guard = 0;
    cfg_fe_cfg = 0;
    cfg_loop_gain = 0;
    cfg_skew = 0;
    zone = '0;
    running = 0;
    adc_a = '0;
    adc_b = '0;
    if (!$value$plusargs("mode=%s", mode)) mode = "acq";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    perp_mode = $test$plusargs("perp");
    est_rules = 1'b1;
    pref = perp_mode ? 48 : 128;
    src_medium(int'(perp_mode));
    // the nominal target on the perpendicular medium, which the stand-in's
    // slicer cannot take
    if (perp_mode && REAL_EQ) src_eq_target(1.0, 1.25, 0.375);
    else if (perp_mode) begin
      $error("the perpendicular medium needs the equalizer and loop detector in the loop");
      failures++;
    end
    if (!$value$plusargs("ratio=%f", one_ratio)) one_ratio = 0.0;
    if (!$value$plusargs("snr=%f", snr_db)) snr_db = 24.0;
    gains_given = $test$plusargs("kp_acq=");
    if (!$value$plusargs("kp_acq=%d", kp_a)) kp_a = 5;
    if (!$value$plusargs("ki_acq=%d", ki_a)) ki_a = 11;
    if (!$value$plusargs("kp_trk=%d", kp_t)) kp_t = 5;
    if (!$value$plusargs("ki_trk=%d", ki_t)) ki_t = 11;
    if (!$value$plusargs("jitter=%f", jitter_rms)) jitter_rms = 0.02;
    if (!$value$plusargs("acq_len=%d", acq_len)) acq_len = 0;
    case (mode)
      "acq_pos", "acq_neg", "acq_zero": begin
        real off;
        off = (mode == "acq_pos") ? 0.005 : (mode == "acq_neg") ? -0.005 : 0.0;
        est_check = 1;
        if (one_ratio > 0.0) acq_case(one_ratio, off);
        else begin
          acq_case(0.9375, off);
          acq_case(0.5, off);
          acq_case(0.99, off);
        end
      end
      "latency": begin
        latency_case(0.5);
        latency_case(0.9375);
        latency_case(0.99);
      end
      "latency_single": begin
        real off;
        if (!$value$plusargs("offset=%f", off)) off = -0.005;
        latency_single_case(0.5, off);
      end
      "latency_diff": begin
        real off;
        if (!$value$plusargs("offset=%f", off)) off = -0.005;
        latency_diff_case(0.5, off);
      end
      "latency_run": begin
        real off;
        if (!$value$plusargs("offset=%f", off)) off = -0.005;
        latency_run_case(0.5, off);
      end
      "ta": begin
        est_check = 1;
        if (READERS > 1) ta_reader1_case(0.9375, 0.004);
        ta_case(0.9375, 0.0, 30);
        ta_case(0.9375, 0.005, 0);
        ta_case(0.9375, -0.005, 0);
      end
      "find_tr14": begin
        find_tr14(0.005);
        find_tr14(-0.005);
      end
      "find_tr15": begin
        find_tr15(0.005);
        find_tr15(-0.005);
      end
      "find_tr16": begin
        find_tr16(0.5);
        find_tr16(0.9375);
      end
      "find_tr17": begin
        find_tr17(0.005);
        find_tr17(-0.005);
      end
      "find_tr21": begin
        find_tr21(0.005);
        find_tr21(-0.005);
      end
      "ta_reader0": begin
        est_check = 1;
        if (READERS < 2) begin
          $error("reader 0 flagged alone needs the large build");
          failures++;
        end else begin
          ta_reader0_case(0.9375, 0.005);
          ta_reader0_case(0.9375, -0.005);
        end
      end
      "warm": begin
        warm_case(0.9375, 0.005);
        warm_case(0.5, -0.005);
        warm_case(0.99, -0.005);
        if ($test$plusargs("warm_all")) begin
          warm_case(0.9375, -0.005);
          warm_case(0.5, 0.005);
          warm_case(0.99, 0.005);
        end
      end
      "ta_leads": begin
        est_check = 1;
        ta_leads_case(0.9375);
      end
      "ta_offset": begin
        int lead;
        est_check = 1;
        if (!$value$plusargs("lead=%d", lead)) lead = 30;
        ta_case(0.9375, 0.005, lead);
        ta_case(0.9375, -0.005, lead);
      end
      "model": begin
        model_case(0.9375, 0.003);
        model_case(0.5, -0.004);
      end
      "model_ta": begin
        est_check = 1;
        model_case(0.9375, 0.004, 64, 0, 64, 1'b1);
        model_case(0.9375, -0.004, 64, 0, 64, 1'b1);
      end
      "cut_same": begin
        cut_model = $test$plusargs("cut_model");
        cut_sweep(0.9375, 0.9375, 4);
        cut_sweep(0.5, 0.5, 4);
        cut_total("itr_cut_same");
        if (cut_abandoned == 0 || cut_finished_low == 0) begin
          $error("cut windows abandoned %0d times, finished with the gate low %0d times", cut_abandoned,
                 cut_finished_low);
          failures++;
        end
      end
      "cut_other": begin
        cut_model = $test$plusargs("cut_model");
        cut_sweep(0.9375, 0.5, 32);
        cut_sweep(0.5, 0.9375, 32);
        cut_total("itr_cut_other");
        if (cut_finished_low == 0) begin
          $error("cut windows never finished with the gate low");
          failures++;
        end
      end
      "cut_one": begin
        real r1, r2, off;
        int b, g;
        cut_alone = $test$plusargs("cut_alone");
        void'($value$plusargs("r1=%f", r1));
        void'($value$plusargs("r2=%f", r2));
        void'($value$plusargs("cut=%d", b));
        void'($value$plusargs("gap=%d", g));
        void'($value$plusargs("offset=%f", off));
        est_check = 1;
        cut_case(r1, r2, b, g, off);
      end
      "cut_warm": begin
        cut_warm_case(0.9375, 32, 8, 4, 0.005);
        cut_warm_case(0.9375, 32, 64, 8, -0.005);
        cut_warm_case(0.9375, 32, 127, 40, 0.005);
        cut_warm_case(0.5, 32, 8, 4, -0.005);
        cut_warm_case(0.5, 32, 64, 16, 0.005);
        cut_warm_case(0.5, 32, 127, 100, -0.005);
        // gates of about four and two blocks, shorter than the path to the
        // decision stream in either build
        cut_warm_case(0.9375, 0, 16, 4, 0.005);
        cut_warm_case(0.9375, 0, 8, 6, -0.005);
        $display("MEASURED itr_cut_warm_early_ends %0d -", early_ends);
        if (early_ends == 0) begin
          $error("no cut fragment ended before its own decisions; the case tests nothing");
          failures++;
        end
      end
      "cut_run": begin
        cut_model = $test$plusargs("cut_model");
        est_check = 1;
        cut_run_case(0.9375, 40, 0.005);
        cut_run_case(0.5, 40, -0.005);
      end
      "cut_skew": begin
        cut_model = $test$plusargs("cut_model");
        est_check = 1;
        cut_skew_sweep();
      end
      "reset_queue": begin
        est_check = 1;
        rq_cases = 0;
        rq_fill_min = 32;
        reset_queue_case(0.9375, 0.005);
        reset_queue_case(0.5, -0.005);
        $display("MEASURED itr_reset_queue_cases %0d 2", rq_cases);
      end
      "flags_late": begin
        est_check = 1;
        flags_late_sweep();
      end
      "zone_switch": begin
        zone_switch_case(0.9375, 0.5);
        zone_switch_case(0.5, 0.99);
      end
      "reset": begin
        est_check = 1;
        reset_case(0.9375, 0.002);
        reset_case(0.5, -0.002);
      end
      "slip": begin
        est_check = 1;
        slip_case(0.99, 0.005, 37072);
        slip_case(0.99, -0.005, 37072);
      end
      "slip_long": begin
        slip_case(0.99, 0.005, 1190000);
        slip_case(0.99, -0.005, 1190000);
      end
      default: begin
        $error("unknown mode %s", mode);
        failures++;
      end
    endcase
    $display("MEASURED itr_est_ready_cycles %0d %0d", est_ready_max, DLY);
    if (est_check) begin
      $display("MEASURED itr_est_loads_checked %0d -", est_checked);
      $display("MEASURED itr_est_loads_mismatched %0d 0", est_bad);
      if (est_checked == 0) begin
        $error("no acquisition load was checked");
        failures++;
      end
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d)", failures);
    $finish;
  end

  initial begin
    #(3.0 * 4000000);
    $fatal(1, "watchdog");
  end

endmodule
