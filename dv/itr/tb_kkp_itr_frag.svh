// ============================================================================
// tb_kkp_itr_frag.svh : short-fragment cases at skew, reset and guard limits
// ============================================================================

  // --------------------------------------------------------------------------
  // Fragment markers of every stream, counted per case
  // --------------------------------------------------------------------------
  int frag_fe_sofs, frag_bd_sofs, frag_bd_eofs, frag_ld_sofs;
  bit frag_bd_open;
  int frag_bd_orphans;

  always @(posedge clk) begin
    if (!rst_n) begin
      frag_bd_open = 1'b0;
    end else if (cut_on && running) begin
      if (chain_a.fe_sof[0]) frag_fe_sofs++;
      if (chain_a.ld_sof) frag_ld_sofs++;
      if (chain_a.bd_sof) begin
        frag_bd_sofs++;
        frag_bd_open = 1'b1;
      end
      if (chain_a.bd_eof) begin
        frag_bd_eofs++;
        if (!frag_bd_open) frag_bd_orphans++;
        frag_bd_open = 1'b0;
      end
    end
  end

  task automatic frag_counts_clear();
    frag_fe_sofs = 0;
    frag_bd_sofs = 0;
    frag_bd_eofs = 0;
    frag_ld_sofs = 0;
    frag_bd_open = 1'b0;
    frag_bd_orphans = 0;
  endtask

  // Every fragment gives its bauds a start, and its decisions reach the loops
  function automatic bit frag_counts_bad(string name, int frags);
    $display("MEASURED %0s_fragments %0d %0d", name, frag_fe_sofs, frags);
    $display("MEASURED %0s_bd_sof %0d %0d", name, frag_bd_sofs, frags);
    $display("MEASURED %0s_bd_eof_without_sof %0d 0", name, frag_bd_orphans);
    $display("MEASURED %0s_ld_sof %0d %0d", name, frag_ld_sofs, frags);
    $display("MEASURED %0s_taken_left %0d 0", name, chain_a.u_itr.taken);
    if (frag_fe_sofs != frags || frag_bd_sofs != frags || frag_bd_eofs != frags || frag_bd_orphans != 0 ||
        frag_ld_sofs != frags || chain_a.u_itr.taken != 0) begin
      $error("%0s: %0d fragments, %0d bd_sof, %0d bd_eof (%0d without a start), %0d ld_sof, %0d left taken",
             name, frag_fe_sofs, frag_bd_sofs, frag_bd_eofs, frag_bd_orphans, frag_ld_sofs,
             chain_a.u_itr.taken);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Source bit under lane 0 of cycle c, for gates of whole cycles
  function automatic int frag_bit_at(int c);
    return $rtoi($floor((real'(c * LANES) - 8.0) / src_bit_len()));
  endfunction

  // One-cycle fragments five cycles apart from cycle first, n of them
  task automatic frag_one_cycle_run(int first, int n);
    for (int i = 0; i < n; i++) begin
      src_gap(frag_bit_at(first + 5 * i) - src_nbits());
      src_preamble_len(1);
      void'(src_frag(0, 0, 1.0, -6.0, -1, 0, 0.0));
    end
  endtask

  // Loads taken from index first on: nominal for all but the last, the
  // chapter's estimate for the last
  function automatic bit frag_loads_bad(string name, int first, int frags, longint step);
    bit bad;
    if (takes.size() != first + frags || dc_ok_q.size() != first + frags ||
        gain_ok_q.size() != first + frags) begin
      $error("%0s: %0d fragments taken, %0d DC and %0d gain loads, expected %0d", name, takes.size(),
             dc_ok_q.size(), gain_ok_q.size(), first + frags);
      return 1'b1;
    end
    bad = 0;
    for (int i = first; i < first + frags - 1; i++) begin
      if (takes[i].pos != 64'h0C0_0000 || takes[i].integ != 0 || takes[i].integ_ok || takes[i].lead ||
          takes[i].step != step || takes[i].sr != step || dc_ok_q[i] != '0 || gain_ok_q[i] != '0)
        bad = 1;
    end
    begin
      int i = first + frags - 1;
      if (takes[i].pos != est_expected.pos || takes[i].integ != est_expected.integ ||
          takes[i].integ_ok != est_expected.integ_ok || takes[i].lead != est_expected.lead ||
          takes[i].step != est_expected.step || takes[i].sr != step)
        bad = 1;
      for (int r = 0; r < READERS; r++) begin
        if (dc_ok_q[i][r] != est_expected.dc_ok[r] || gain_ok_q[i][r] != est_expected.gain_ok[r]) bad = 1;
        if (est_expected.dc_ok[r] && dc_q[i][r*14+:14] != 14'(est_expected.dc[r])) bad = 1;
        if (est_expected.gain_ok[r] && gain_q[i][r*16+:16] != 16'(est_expected.gain[r])) bad = 1;
      end
    end
    if (bad) $error("%0s: a cut fragment took other than nominal loads, or the last not its estimate", name);
    return bad;
  endfunction

  // --------------------------------------------------------------------------
  // Skew at its legal extremes: a run of one-cycle fragments and a fragment
  // cut in its preamble, then one at the same step. With nominal loads the
  // later reader's first baud must still fall in the first block.
  // --------------------------------------------------------------------------
  int skew_late, skew_late_total;

  always @(posedge clk) begin
    if (cut_on && running && rst_n && chain_a.u_itr.fe_sof_next && !chain_a.u_itr.acq_integ_ok &&
        chain_a.u_itr.acq_pos == 27'h0C0_0000) begin
      longint d;
      d = asr(longint'($signed(cfg_skew[8:0])) * longint'(chain_a.u_itr.acq_step), 6);
      if (READERS > 1 && 3 * 4194304 + (d > 0 ? d : 0) >= LANES * 4194304) skew_late++;
    end
  end

  task automatic cut_skew_case(real ratio, int skew, real offset);
    int f, first, frags;
    string name;
    longint step;
    bit bad;
    name = $sformatf("itr_cut_skew_r%0d_s%0d_%0s", $rtoi(ratio * 10000), skew, off_name(offset));
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), READERS > 1 ? real'(skew) / 64.0 : 0.0);
    src_jitter(jitter_rms);
    src_gap(400);
    first = $rtoi($ceil((real'(src_nbits()) * src_bit_len() + 8.0) / LANES)) + 1;
    frag_one_cycle_run(first, 6);
    // a gate cut at preamble bit 8, several blocks long
    src_gap($rtoi(5.0 * LANES / src_bit_len()));
    src_preamble_len(8);
    void'(src_frag(32, 0, 1.0, -6.0, -1, 0, 0.0));
    src_gap($rtoi(5.0 * LANES / src_bit_len()));
    f = src_frag(32, 900, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    frags = 8;
    if (cut_model) configure_open(ratio);
    else if (ratio > 0.6) configure(ratio, kp_a, ki_a, kp_t, ki_t);
    else configure(ratio, kp_a - 1, ki_a - 1, kp_t - 1, ki_t - 1);
    cfg_skew = 32'(skew) & 32'h1FF;
    step = longint'(zone[23:0]);
    cut_loads_clear();
    frag_counts_clear();
    skew_late = 0;
    meas_lo = src_preamble_bit(f) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 0;
    if (cut_model) model_start();
    cut_run_source();
    $display("MEASURED %0s_late_nominal %0d -", name, skew_late);
    bad = frag_counts_bad(name, frags);
    if (estimates_bad(name, 1)) bad = 1;
    else if (frag_loads_bad(name, 0, frags, step)) bad = 1;
    if (cut_model) begin
      if (model_streams_bad(name, 0)) bad = 1;
    end else begin
      $display("MEASURED %0s_rms %0.4f 0.1", name, rms_now());
      $display("MEASURED %0s_slips %0d 0", name, slips);
      if (lock_bad(name)) bad = 1;
    end
    if (bad) failures++;
    skew_late_total += skew_late;
  endtask

  // The positive extreme at ratios where the nominal first baud of reader 0
  // lies past the first block, and the negative extreme, where reader 0 is
  // the later reader
  task automatic cut_skew_sweep();
    skew_late_total = 0;
    cut_skew_case(0.5, 255, 0.005);
    cut_skew_case(0.75, 255, -0.005);
    cut_skew_case(0.5, -256, -0.005);
    cut_skew_case(0.9375, -256, 0.005);
    $display("MEASURED itr_cut_skew_late_nominal %0d -", skew_late_total);
    if (READERS > 1 && skew_late_total == 0) begin
      $error("no nominal load with its first baud past the first block; the case tests nothing");
      failures++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset of clk with fragments in the load queue and an estimate in
  // computation: after it, every fragment takes its own loads, and no result
  // from before the reset reaches a slot
  // --------------------------------------------------------------------------
  function automatic int frag_fill();
    return int'(6'(chain_a.u_itr.u_frag.wr_ptr - chain_a.u_itr.u_frag.nco_ptr));
  endfunction

  int rq_cases, rq_fill_min;

  task automatic reset_queue_case(real ratio, real offset);
    int f1, f2, first, limit, fill_at, post_at;
    string name;
    longint step;
    bit bad, reached;
    name = $sformatf("itr_reset_queue_r%0d_%0s", $rtoi(ratio * 10000), off_name(offset));
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    first = $rtoi($ceil((real'(src_nbits()) * src_bit_len() + 8.0) / LANES)) + 1;
    frag_one_cycle_run(first, 8);
    src_gap($rtoi(5.0 * LANES / src_bit_len()));
    f1 = src_frag(32, 600, 1.5, 14.0, -1, 0, 0.0);
    src_gap(200);
    first = $rtoi($ceil((real'(src_nbits()) * src_bit_len() + 8.0) / LANES)) + 1;
    frag_one_cycle_run(first, 8);
    src_gap($rtoi(5.0 * LANES / src_bit_len()));
    f2 = src_frag(32, 900, 1.0, -6.0, -1, 0, 0.0);
    src_gap(200);
    src_eq_design(pref);
    if (ratio > 0.6) configure(ratio, kp_a, ki_a, kp_t, ki_t);
    else configure(ratio, kp_a - 1, ki_a - 1, kp_t - 1, ki_t - 1);
    step = longint'(zone[23:0]);
    cut_loads_clear();
    frag_counts_clear();
    meas_lo = src_preamble_bit(f2) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 0;
    reached = 0;
    fill_at = 0;
    post_at = 0;
    limit = cut_cycles();
    cut_on = 1;
    fork
      run(limit);
      begin
        // the first cycle with an estimate halfway through its stages and at
        // least four fragments in the queue
        for (int c = 0; c < limit && !reached; c++) begin
          @(posedge clk);
          if (running && rst_n && cyc > start_cyc + 8 && chain_a.u_itr.u_est.post[12] && frag_fill() >= 4) begin
            reached = 1;
            fill_at = frag_fill();
            post_at = $clog2(int'(chain_a.u_itr.u_est.post)) + 1;
            rst_n = 1'b0;
            repeat (3) @(posedge clk);
            cut_loads_clear();
            frag_counts_clear();
            rst_n = 1'b1;
          end
        end
      end
    join
    cut_on = 0;
    $display("MEASURED %0s_queue_at_reset %0d -", name, fill_at);
    $display("MEASURED %0s_estimate_stage_at_reset %0d -", name, post_at);
    bad = 0;
    if (!reached) begin
      $error("%0s: no cycle with an estimate in computation and four fragments queued; the case tests nothing",
             name);
      bad = 1;
    end else begin
      rq_cases++;
      if (fill_at < rq_fill_min) rq_fill_min = fill_at;
      if (frag_counts_bad(name, 9)) bad = 1;
      if (cut_estimates != 1 || est_checked != 1) begin
        $error("%0s: %0d estimates after the reset, %0d checked against the chapter, expected 1", name,
               cut_estimates, est_checked);
        bad = 1;
      end else if (frag_loads_bad(name, 0, 9, step)) bad = 1;
      $display("MEASURED %0s_rms %0.4f 0.1", name, rms_now());
      if (err_n < 500 || slips != 0 || !(rms_now() < 0.1) || gb_bad != 0) begin
        $error("%0s: %0d bauds measured, rms %0.4f, %0d slips, %0d gearbox mismatches", name, err_n, rms_now(),
               slips, gb_bad);
        bad = 1;
      end
    end
    if (bad) failures++;
  endtask

  // --------------------------------------------------------------------------
  // Two estimated fragments at the least finish spacing: the first gate falls
  // in the cycle after its finish cycle and the next rises four cycles later.
  // The first carries an asperity just past window 10, which flags that
  // window through the guard alone, and the next one over its guaranteed
  // windows, so an estimate that took the other fragment's flags, or flags
  // copied before the last guard sample, differs from the chapter.
  // --------------------------------------------------------------------------
  int fl_fins[$];
  int fl_e3_cyc, fl_margin_min;

  always @(posedge clk) begin
    if (cut_on && running && rst_n) begin
      if (chain_a.u_itr.u_est.fin_go) fl_fins.push_back(cyc);
      if (chain_a.u_itr.u_est.fin_e3) fl_e3_cyc = cyc;
      if (chain_a.u_itr.u_est.last_vec && cyc - fl_e3_cyc < fl_margin_min) fl_margin_min = cyc - fl_e3_cyc;
    end
  end

  // Window k of reader r flagged with a guard of gb samples after it
  function automatic bit window_flagged(int r, longint sof_n, longint w, int gb);
    for (longint m = sof_n + w - ta_ga; m <= sof_n + w + 31 + gb; m++)
      if (m >= 0 && m < MAXS && raw_hit[r][m]) return 1'b1;
    return 1'b0;
  endfunction

  int fl_cases, fl_tail_cases;

  task automatic flags_late_case(real ratio, int gb, real offset);
    int fa, fb, c_a, c_fin, spacing, want_spacing, bits, tail_bit;
    longint step, w10, wd, fin_a, fin_b, sof_a;
    string name;
    bit bad, tail;
    name = $sformatf("itr_flags_late_r%0d_gb%0d_%0s", $rtoi(ratio * 10000), gb, off_name(offset));
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    step = longint'(zone[23:0]);
    // finish sample of the chapter, and its cycle from the sof
    w10 = (160 * step + 4194303) >> 22;
    wd = (READERS > 1) ? asr(longint'($signed(cfg_skew[8:0])) * step + (longint'(1) << 27), 28) : 0;
    fin_a = w10 + (wd > 0 ? wd : 0) + 31 + gb;
    fin_b = fin_a;
    c_a = $rtoi($ceil((real'(src_nbits()) * src_bit_len() + 8.0) / LANES)) + 1;
    c_fin = c_a + int'(fin_a / LANES);
    src_gap(frag_bit_at(c_a) - src_nbits());
    // first fragment: the asperity from 49 samples after window 10 starts
    tail_bit = $rtoi($floor((real'(c_a * LANES) + real'(w10 + 49) - 8.0) / src_bit_len())) -
        (frag_bit_at(c_a) + 64);
    bits = frag_bit_at(c_fin) - frag_bit_at(c_a) + 1;
    fa = src_frag(64, bits - 192, 1.0, -6.0, tail_bit, 6, ta_amp(600.0));
    src_gap(frag_bit_at(c_fin + 5) - src_nbits());
    fb = src_frag(32, 900, 1.0, -6.0, 48, 24, ta_amp(150.0));
    src_gap(200);
    src_eq_design(pref);
    ta_thr = ta_threshold();
    ta_ga = 16;
    ta_gb = gb;
    configure(ratio, kp_a, ki_a, kp_t, ki_t);
    cut_loads_clear();
    frag_counts_clear();
    fl_fins.delete();
    fl_e3_cyc = -1000;
    fl_margin_min = 1000;
    est_sofs.delete();
    est_sof_fifo = 1'b1;
    meas_lo = src_preamble_bit(fb) + 128;
    meas_hi = meas_lo + 512;
    skip_check = 1;
    cut_run_source();
    est_sof_fifo = 1'b0;
    ta_thr = 0;
    want_spacing = 5 + int'(fin_b / LANES);
    spacing = (fl_fins.size() == 2) ? fl_fins[1] - fl_fins[0] : -1;
    // the first fragment's window 10 flagged by its guard tail alone
    sof_a = longint'(c_a) * LANES;
    tail = 1'b1;
    for (int r = 0; r < READERS; r++) begin
      longint wr = w10 + (r == 1 ? wd : 0);
      if (!window_flagged(r, sof_a, wr, gb) || window_flagged(r, sof_a, wr, 0)) tail = 1'b0;
    end
    $display("MEASURED %0s_finish_spacing %0d %0d", name, spacing, want_spacing);
    $display("MEASURED %0s_flags_to_last_vector %0d -", name, fl_margin_min);
    $display("MEASURED %0s_tail_flag %0d -", name, tail);
    bad = frag_counts_bad(name, 2);
    if (spacing != want_spacing) begin
      $error("%0s: finish cycles %p, expected %0d apart", name, fl_fins, want_spacing);
      bad = 1;
    end
    if (estimates_bad(name, 2)) bad = 1;
    if (gb != 0 && !tail) begin
      $error("%0s: window 10 of the first fragment not flagged by its guard alone; the case tests nothing", name);
      bad = 1;
    end
    fl_cases++;
    if (tail) fl_tail_cases++;
    if (bad) failures++;
  endtask

  task automatic flags_late_sweep();
    int margin;
    fl_cases = 0;
    fl_tail_cases = 0;
    margin = 1000;
    flags_late_case(0.99, 0, 0.005);
    flags_late_case(0.99, 0, -0.005);
    flags_late_case(0.99, 31, 0.005);
    if (fl_margin_min < margin) margin = fl_margin_min;
    flags_late_case(0.99, 31, -0.005);
    if (fl_margin_min < margin) margin = fl_margin_min;
    $display("MEASURED itr_flags_late_tail_cases %0d 2", fl_tail_cases);
    $display("MEASURED itr_flags_late_margin_gb31 %0d -", margin);
  endtask
