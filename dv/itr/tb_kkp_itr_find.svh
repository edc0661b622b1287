// ============================================================================
// tb_kkp_itr_find.svh : cases of the lead-reader review findings
// ============================================================================

  // --------------------------------------------------------------------------
  // Loads of every fragment, from the RTL and from both sets of rules
  // --------------------------------------------------------------------------
  typedef struct {
    bit     lead;
    bit     integ_ok;
    longint integ;
    longint pos;
    bit     gain_ok[2];
    bit     dc_ok[2];
    int     gain[2];
    int     dc[2];
  } rtl_load_t;

  bit        find_on;
  int        find_len;
  est_t      find_new[$];
  est_t      find_old[$];
  est_t      find_tab[$];
  rtl_load_t find_rtl[$];

  always @(posedge clk) begin
    if (find_on && running && rst_n && chain_a.u_itr.u_est.acq_rdy && !rdy_q) begin
      rtl_load_t got;
      bit        keep;
      keep = est_rules;
      est_rules = 1'b1;
      find_new.push_back(est_expect(sof_sample, longint'(zone[23:0]), pref));
      est_table_only = 1'b1;
      find_tab.push_back(est_expect(sof_sample, longint'(zone[23:0]), pref));
      est_table_only = 1'b0;
      est_rules = 1'b0;
      find_old.push_back(est_expect(sof_sample, longint'(zone[23:0]), pref));
      est_rules = keep;
      got.lead     = chain_a.u_itr.u_est.acq_lead;
      got.integ_ok = chain_a.u_itr.u_est.acq_integ_ok;
      got.integ    = longint'($signed(chain_a.u_itr.u_est.acq_integ));
      got.pos      = longint'(chain_a.u_itr.u_est.acq_pos);
      for (int r = 0; r < 2; r++) begin
        got.gain_ok[r] = (r < READERS) ? chain_a.u_itr.u_est.acq_gain_ok[r] : 1'b0;
        got.dc_ok[r]   = (r < READERS) ? chain_a.u_itr.u_est.acq_dc_ok[r] : 1'b0;
        got.gain[r]    = (r < READERS) ? int'(chain_a.u_itr.u_est.acq_gain[r*16+:16]) : 0;
        got.dc[r]      = (r < READERS) ? int'($signed(chain_a.u_itr.u_est.acq_dc[r*14+:14])) : 0;
      end
      find_rtl.push_back(got);
    end
  end

  // Source of one measured fragment after a fragment at another gain and DC,
  // or at the same ones with same_gain, with an asperity on the readers of
  // mask, a second one on the readers of mask2 (none when 0) and the skew
  // given in bauds
  task automatic find_source(real ratio, real offset, int lead, int mask, int ta_bit, int ta_len,
                             int mask2, int ta2_bit, int ta2_len, real skew, output int f,
                             input bit same_gain = 1'b0);
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), skew);
    src_jitter(jitter_rms);
    src_gap(400);
    void'(src_frag(20, 1500, same_gain ? 1.0 : 1.5, same_gain ? -6.0 : 14.0, -1, 0, 0.0));
    src_gap(200);
    src_ta_readers(mask);
    if (mask2 != 0) src_ta_second(mask2, ta2_bit, ta2_len, 400.0);
    f = src_frag(lead, 1500, 1.0, -6.0, ta_bit, ta_len, 400.0);
    src_gap(200);
    src_eq_design(pref);
    ta_thr = ta_threshold();
    ta_ga = 16;
    ta_gb = 8;
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    cfg_skew = 32'($rtoi(skew * 64.0));
    find_new.delete();
    find_old.delete();
    find_tab.delete();
    find_rtl.delete();
    find_on = 1'b1;
  endtask

  function automatic string flag_text(est_t x, int r);
    string text = "";
    for (int k = 0; k < 11; k++) text = {text, x.flag[r][k] ? "x" : "."};
    return text;
  endfunction

  // The measured fragment's loads, with the outcome of the case: fails when
  // the fragment gave no loads or the case's flags were not reached
  function automatic bit find_last(string name, bit reached, output est_t x, output est_t o,
                                   output rtl_load_t got);
    if (find_rtl.size() < 2) begin
      $error("%s: %0d fragments' loads seen", name, find_rtl.size());
      failures++;
      return 0;
    end
    x = find_new[$];
    o = find_old[$];
    got = find_rtl[$];
    $display("MEASURED %s_flags_reader0 %s -", name, flag_text(x, 0));
    if (READERS > 1) $display("MEASURED %s_flags_reader1 %s -", name, flag_text(x, 1));
    return 1;
  endfunction

  function automatic void find_reached(string name, bit reached);
    $display("MEASURED %s_reached %0d 1", name, reached);
    if (!reached) begin
      $error("%s: the case's windows were not reached", name);
      failures++;
    end
  endfunction

  function automatic void find_rms(string name);
    real rms;
    rms = $sqrt(err_sum2 / (err_n > 0 ? err_n : 1));
    $display("MEASURED %s_rms %0.4f 0.04", name, rms);
    if (err_n < 500 || !(rms < 0.04)) begin
      $error("%s: rms timing error %0.4f over %0d bauds", name, rms, err_n);
      failures++;
    end
  endfunction

  function automatic void find_expect(string name, string what, longint got, longint want);
    $display("MEASURED %s_%s %0d %0d", name, what, got, want);
    if (got != want) begin
      $error("%s: %s %0d, expected %0d", name, what, got, want);
      failures++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // TR-14: reader 0 with window 6 alone of its guaranteed windows clean, and
  // reader 1 clean. Reader 1 must lead, so that a frequency is loaded.
  // --------------------------------------------------------------------------
  task automatic find_tr14(real offset);
    int f;
    est_t x, o;
    rtl_load_t got;
    string name;
    bit reached;
    name = $sformatf("itr_tr14_%0s", off_name(offset));
    find_source(0.9375, offset, 0, 1, 0, find_len, 0, 0, 0, 0.25, f);
    meas_lo = src_preamble_bit(f) + 160;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    run(cycles_for_source(0));
    find_on = 1'b0;
    if (!find_last(name, reached, x, o, got)) return;
    // the first rules leave reader 0 leading with no frequency load
    reached = x.flag[0][4] && x.flag[0][5] && !x.flag[0][6] &&
              !x.flag[1][4] && !x.flag[1][5] && !x.flag[1][6] && !o.integ_ok && x.lead;
    find_reached(name, reached);
    find_expect(name, "lead", got.lead, 1);
    find_expect(name, "integ_ok", got.integ_ok, 1);
    find_expect(name, "integ", got.integ, x.integ);
    find_rms(name);
    ta_thr = 0;
  endtask

  // --------------------------------------------------------------------------
  // TR-15: both readers flagged over windows 4 to 6, reader 0 also over the
  // end of the preamble, reader 1 clean at windows 9 and 10. Reader 1 must
  // lead and give a pair load. Neither reader has a clean guaranteed window
  // for its gain and DC, so the fragment before has the same gain and DC.
  // --------------------------------------------------------------------------
  task automatic find_tr15(real offset);
    int f;
    est_t x, o;
    rtl_load_t got;
    string name;
    bit reached;
    name = $sformatf("itr_tr15_%0s", off_name(offset));
    find_source(0.9375, offset, 64, 3, 0, 64, 1, 64, 64, 0.25, f, 1'b1);
    meas_lo = src_preamble_bit(f) + 160;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    run(cycles_for_source(0));
    find_on = 1'b0;
    if (!find_last(name, reached, x, o, got)) return;
    reached = x.flag[0][4] && x.flag[0][5] && x.flag[0][6] && x.flag[1][4] && x.flag[1][5] &&
              x.flag[1][6] && x.flag[0][9] && x.flag[0][10] && !x.flag[1][9] && !x.flag[1][10] &&
              !o.integ_ok && x.lead;
    find_reached(name, reached);
    find_expect(name, "lead", got.lead, 1);
    find_expect(name, "integ_ok", got.integ_ok, 1);
    find_expect(name, "integ", got.integ, x.integ);
    find_expect(name, "pos", got.pos, x.pos);
    find_rms(name);
    ta_thr = 0;
  endtask

  // --------------------------------------------------------------------------
  // TR-16: reader 1 four bauds behind reader 0 and a gate lead of 64 bits.
  // Reader 1's windows must move by the skew, so that its window 4 holds no
  // bit from before the preamble and its gain and DC match reader 0's.
  // --------------------------------------------------------------------------
  task automatic find_tr16(real ratio);
    int f;
    est_t x, o;
    rtl_load_t got;
    string name;
    bit reached;
    real first_bit;
    longint w4;
    name = $sformatf("itr_tr16_r%0d", $rtoi(ratio * 10000));
    find_source(ratio, 0.0, 64, 0, -1, 0, 0, 0, 0, 255.0 / 64.0, f);
    meas_lo = src_preamble_bit(f) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    run(cycles_for_source(0));
    find_on = 1'b0;
    if (!find_last(name, reached, x, o, got)) return;
    // first sample of reader 1's preamble, counted from the fragment start
    first_bit = (src_preamble_bit(f) + 255.0 / 64.0) * src_bit_len() + 8.0 - real'(sof_sample);
    w4 = (longint'(zone[23:0]) * 64 + 4194303) >> 22;
    $display("MEASURED %s_reader1_preamble_sample %0.1f -", name, first_bit);
    $display("MEASURED %s_window_shift %0d -", name, x.skew_smp);
    reached = real'(w4) < first_bit - 1.0 && x.skew_smp > 0 && READERS > 1;
    find_reached(name, reached);
    find_expect(name, "gain_ok_reader1", got.gain_ok[1], 1);
    find_expect(name, "dc_ok_reader1", got.dc_ok[1], 1);
    find_expect(name, "gain_reader1", got.gain[1], x.gain[1]);
    find_expect(name, "dc_reader1", got.dc[1], x.dc[1]);
    find_expect(name, "gain_reader0", got.gain[0], x.gain[0]);
    $display("MEASURED %s_gain_ratio %0.4f 1", name, real'(got.gain[1]) / real'(got.gain[0] > 0 ? got.gain[0] : 1));
    ta_thr = 0;
  endtask

  // --------------------------------------------------------------------------
  // TR-17: reader 0 flagged over windows 4 and 5, reader 1 clean, so that
  // reader 1 leads. Each reader's gain and DC must come from its own clean
  // guaranteed windows: window 6 for reader 0, windows 4 and 6 for reader 1.
  // --------------------------------------------------------------------------
  task automatic find_tr17(real offset);
    int f;
    est_t x, o;
    rtl_load_t got;
    string name;
    bit reached;
    name = $sformatf("itr_tr17_%0s", off_name(offset));
    find_source(0.9375, offset, 40, 1, 4, 40, 0, 0, 0, 0.25, f);
    meas_lo = src_preamble_bit(f) + 160;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    run(cycles_for_source(0));
    find_on = 1'b0;
    if (!find_last(name, reached, x, o, got)) return;
    reached = x.flag[0][4] && x.flag[0][5] && !x.flag[0][6] &&
              !x.flag[1][4] && !x.flag[1][5] && !x.flag[1][6] && x.lead;
    find_reached(name, reached);
    find_expect(name, "lead", got.lead, 1);
    for (int r = 0; r < 2; r++) begin
      find_expect(name, $sformatf("gain_ok_reader%0d", r), got.gain_ok[r], 1);
      find_expect(name, $sformatf("dc_ok_reader%0d", r), got.dc_ok[r], 1);
      find_expect(name, $sformatf("gain_reader%0d", r), got.gain[r], x.gain[r]);
      find_expect(name, $sformatf("dc_reader%0d", r), got.dc[r], x.dc[r]);
    end
    find_rms(name);
    ta_thr = 0;
  endtask

  // --------------------------------------------------------------------------
  // TR-21: the start phase at ratio 0.99 over many cold fragments. Every
  // position load must be the one of the refined reciprocal, and some
  // fragment must be one where the table's reciprocal alone would move it by
  // more than 0.1% of a sample.
  // --------------------------------------------------------------------------
  task automatic find_tr21(real offset);
    int f[16];
    int far;
    int bad;
    int first;
    longint worst;
    string name;
    name = $sformatf("itr_tr21_%0s", off_name(offset));
    src_init(seed, READERS, LANES, 0.99, offset, noise_sigma(0.99), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    for (int i = 0; i < 16; i++) begin
      f[i] = src_frag(20 + 3 * i, 900, 1.0, -6.0, -1, 0, 0.0);
      src_gap(200);
    end
    src_eq_design(pref);
    configure(0.99, kp_a, ki_a, kp_t, ki_t);
    meas_lo = 0;
    meas_hi = 0;
    skip_check = 1;
    find_new.delete();
    find_old.delete();
    find_tab.delete();
    find_rtl.delete();
    find_on = 1'b1;
    run(cycles_for_source(0));
    find_on = 1'b0;
    far = 0;
    bad = 0;
    first = 0;
    worst = 0;
    foreach (find_rtl[i]) begin
      longint moved;
      moved = find_tab[i].pos - find_new[i].pos;
      if (moved < 0) moved = -moved;
      if (moved > worst) worst = moved;
      if (real'(moved) > 0.001 * real'(zone[23:0])) far++;
      if (find_rtl[i].pos != find_old[i].pos) first++;
      if (find_rtl[i].pos != find_new[i].pos) begin
        bad++;
        if (bad <= 4) $display("%s: fragment %0d position %0d, expected %0d", name, i, find_rtl[i].pos, find_new[i].pos);
      end
    end
    $display("MEASURED %s_fragments %0d 16", name, find_rtl.size());
    $display("MEASURED %s_table_shift_max %0.5f -", name, real'(worst) / real'(zone[23:0]));
    $display("MEASURED %s_fragments_over_0.1pct %0d 1", name, far);
    $display("MEASURED %s_position_mismatches %0d 0", name, bad);
    $display("MEASURED %s_table_reciprocal_mismatches %0d -", name, first);
    find_reached(name, find_rtl.size() >= 16 && far > 0);
    if (bad != 0) begin
      $error("%s: %0d of %0d position loads differ from the refined reciprocal", name, bad, find_rtl.size());
      failures++;
    end
  endtask
