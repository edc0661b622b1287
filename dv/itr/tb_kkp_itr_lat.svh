// ============================================================================
// tb_kkp_itr_lat.svh : loop latency of one stepped sample, by difference
// ============================================================================

  // --------------------------------------------------------------------------
  // Blocks of the probe run, by their first sample on fe_smp
  // --------------------------------------------------------------------------
  // A block's bauds leave on bd_* two cycles after the block was on fe_smp.
  bit     diff_probe;
  longint diff_block_base[$];
  int     diff_block_bauds[$];

  // Fragment markers of the probe run at the stages' outputs
  int diff_sof_cyc[4];

  always @(posedge clk) begin
    if (diff_probe && running && rst_n && cyc > start_cyc + FE_LAT + 2) begin
      diff_block_base.push_back(adc_start[cyc-2-FE_LAT]);
      diff_block_bauds.push_back(int'(chain_a.bd_cnt));
      if (chain_a.fe_sof[0] && diff_sof_cyc[0] < 0) diff_sof_cyc[0] = cyc;
      if (chain_a.bd_sof && diff_sof_cyc[1] < 0) diff_sof_cyc[1] = cyc;
      if (chain_a.eq_sof && diff_sof_cyc[2] < 0) diff_sof_cyc[2] = cyc;
      if (chain_a.ld_sof && diff_sof_cyc[3] < 0) diff_sof_cyc[3] = cyc;
    end
  end

  // --------------------------------------------------------------------------
  // Mueller-Muller terms of the decision stream, per chain
  // --------------------------------------------------------------------------
  // The terms follow the timing-recovery chapter (Loop errors) and locate the
  // cycle in which the step first reaches a used term. Their sum is checked
  // against e_mm after every decision cycle, so that the trace stands on the
  // unit's own error.
  localparam longint MM_UNUSED = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef struct {
    bit     armed;
    int     index;
    int     dec[3];
    longint yg[3];
    bit     era;
  } mm_state_t;

  mm_state_t mm_state[2];
  longint    mm_term[2][8];
  longint    mm_sum_q[2];
  bit        mm_decided_q;
  int        mm_checked, mm_mismatches;

  function automatic longint mm_cycle(inout mm_state_t st, input logic [3:0] cnt,
                                      input logic [LANES-1:0] dec,
                                      input logic [LANES*48-1:0] yg,
                                      input logic [LANES-1:0] era, input logic sof,
                                      input logic eof, output longint term[8]);
    longint sum;
    sum = 0;
    for (int k = 0; k < 8; k++) term[k] = MM_UNUSED;
    if (sof) begin
      st.armed = 1'b1;
      st.index = 0;
    end
    for (int k = 0; k < LANES; k++) begin
      int     a;
      longint g[3];
      longint z;
      if (k >= cnt) break;
      a = dec[k] ? 1 : -1;
      for (int j = 0; j < 3; j++) g[j] = longint'($signed(yg[k*48+j*16+:16]));
      z = st.dec[0] * g[0] + st.dec[1] * g[1] + st.dec[2] * g[2]
          - (a * st.yg[0] + st.dec[0] * st.yg[1] + st.dec[1] * st.yg[2]);
      if (st.armed && st.index >= 136 && !era[k] && !st.era) begin
        term[k] = z;
        sum += z;
      end
      st.dec = '{a, st.dec[0], st.dec[1]};
      st.yg  = g;
      st.era = era[k];
      st.index++;
    end
    if (eof) st.armed = 1'b0;
    return sum;
  endfunction

  function automatic mm_state_t mm_reset();
    mm_state_t st;
    st.armed = 1'b0;
    st.index = 0;
    st.dec   = '{-1, -1, -1};
    st.yg    = '{0, 0, 0};
    st.era   = 1'b1;
    return st;
  endfunction

  // --------------------------------------------------------------------------
  // Streams of the two chains compared over their valid lanes
  // --------------------------------------------------------------------------
  function automatic bit bd_differs();
    if ({chain_a.bd_cnt, chain_a.bd_sof, chain_a.bd_eof} !==
        {chain_b.bd_cnt, chain_b.bd_sof, chain_b.bd_eof})
      return 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (k >= chain_a.bd_cnt) break;
      if (chain_a.bd_era[k] !== chain_b.bd_era[k]) return 1'b1;
      for (int r = 0; r < READERS; r++)
        if (chain_a.bd_smp[(r*LANES+k)*10+:10] !== chain_b.bd_smp[(r*LANES+k)*10+:10]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit eq_differs();
    if ({chain_a.eq_cnt, chain_a.eq_sof, chain_a.eq_eof} !==
        {chain_b.eq_cnt, chain_b.eq_sof, chain_b.eq_eof})
      return 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (k >= chain_a.eq_cnt) break;
      if ({chain_a.eq_era[k], chain_a.eq_smp[k*8+:8]} !== {chain_b.eq_era[k], chain_b.eq_smp[k*8+:8]})
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit ld_differs();
    if ({chain_a.ld_cnt, chain_a.ld_sof, chain_a.ld_eof} !==
        {chain_b.ld_cnt, chain_b.ld_sof, chain_b.ld_eof})
      return 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (k >= chain_a.ld_cnt) break;
      if ({chain_a.ld_era[k], chain_a.ld_dec[k], chain_a.ld_smp[k*8+:8], chain_a.ld_ideal[k*8+:8],
           chain_a.ld_yg[k*48+:48]} !==
          {chain_b.ld_era[k], chain_b.ld_dec[k], chain_b.ld_smp[k*8+:8], chain_b.ld_ideal[k*8+:8],
           chain_b.ld_yg[k*48+:48]})
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // First cycle in which each stage of the two chains differs
  // --------------------------------------------------------------------------
  localparam int ST_FE = 0;
  localparam int ST_BD = 1;
  localparam int ST_EQ = 2;
  localparam int ST_LD = 3;
  localparam int ST_TERM = 4;
  localparam int ST_EMM = 5;
  localparam int ST_P = 6;
  localparam int STAGES = 7;
  localparam string STAGE_NAME[STAGES] = '{"fe", "bd", "eq", "ld", "term", "emm", "p"};

  bit     diff_on;
  longint diff_sample;
  int     diff_entry;
  int     diff_lane;
  int     diff_fe_lane;
  int     diff_bauds[2];
  int     diff_first[STAGES];

  always @(posedge clk) begin
    if (!rst_n) begin
      mm_state[0] = mm_reset();
      mm_state[1] = mm_reset();
      mm_decided_q = 1'b0;
    end else if (diff_on && running) begin
      longint base;
      longint sum[2];
      bit     term_diff;

      // entry of the step sample, and its block's bauds
      if (cyc > start_cyc + FE_LAT + 2) begin
        base = adc_start[cyc-FE_LAT];
        if (diff_entry < 0 && diff_sample >= base && diff_sample < base + LANES) begin
          diff_entry = cyc;
          diff_lane  = int'(diff_sample - base);
        end
      end
      if (diff_entry >= 0 && cyc == diff_entry + 2) begin
        diff_bauds[0] = int'(chain_a.bd_cnt);
        diff_bauds[1] = int'(chain_b.bd_cnt);
      end

      // front end
      if (diff_first[ST_FE] < 0 && chain_a.fe_smp !== chain_b.fe_smp) begin
        diff_first[ST_FE] = cyc;
        for (int l = LANES - 1; l >= 0; l--)
          for (int r = 0; r < READERS; r++)
            if (chain_a.fe_smp[(r*LANES+l)*10+:10] !== chain_b.fe_smp[(r*LANES+l)*10+:10])
              diff_fe_lane = l;
      end

      // interpolator, equalizer and loop detector outputs, valid lanes only
      if (diff_first[ST_BD] < 0 && bd_differs()) diff_first[ST_BD] = cyc;
      if (diff_first[ST_EQ] < 0 && eq_differs()) diff_first[ST_EQ] = cyc;
      if (diff_first[ST_LD] < 0 && ld_differs()) diff_first[ST_LD] = cyc;

      // used terms, and e_mm against the terms of the cycle before
      if (mm_decided_q) begin
        mm_checked++;
        if (longint'($signed(chain_a.u_itr.e_mm)) != mm_sum_q[0]) mm_mismatches++;
        if (longint'($signed(chain_b.u_itr.e_mm)) != mm_sum_q[1]) mm_mismatches++;
      end
      sum[0] = mm_cycle(mm_state[0], chain_a.ld_cnt, chain_a.ld_dec, chain_a.ld_yg, chain_a.ld_era,
                        chain_a.ld_sof, chain_a.ld_eof, mm_term[0]);
      sum[1] = mm_cycle(mm_state[1], chain_b.ld_cnt, chain_b.ld_dec, chain_b.ld_yg, chain_b.ld_era,
                        chain_b.ld_sof, chain_b.ld_eof, mm_term[1]);
      mm_sum_q = sum;
      mm_decided_q = chain_a.ld_cnt != 0 && chain_b.ld_cnt != 0;
      term_diff = 1'b0;
      for (int k = 0; k < 8; k++) term_diff |= mm_term[0][k] != mm_term[1][k];
      if (diff_first[ST_TERM] < 0 && term_diff) diff_first[ST_TERM] = cyc;

      // loop error and NCO position
      if (diff_first[ST_EMM] < 0 && chain_a.u_itr.e_mm !== chain_b.u_itr.e_mm)
        diff_first[ST_EMM] = cyc;
      if (diff_first[ST_P] < 0 && chain_a.u_itr.u_nco.nco_p !== chain_b.u_itr.u_nco.nco_p)
        diff_first[ST_P] = cyc;
      if (debug && diff_entry >= 0 && cyc <= diff_entry + 16) diff_trace();
    end
  end

  // --------------------------------------------------------------------------
  // Source of the difference runs
  // --------------------------------------------------------------------------
  task automatic diff_source(real ratio, real offset, longint step_at, output int f);
    src_init(seed, READERS, LANES, ratio, offset, noise_sigma(ratio), 0.25);
    src_jitter(jitter_rms);
    src_gap(400);
    f = src_frag(20, 5000, 1.0, 0.0, -1, 0, 0.0);
    src_gap(200);
    src_sample_step(int'(step_at), 0.2);
    src_eq_design(pref);
    if (gains_given || ratio > 0.6) configure(ratio, kp_a, ki_a, kp_t, ki_t);
    else configure(ratio, kp_a - 1, ki_a - 1, kp_t - 1, ki_t - 1);
  endtask

  function automatic int stage_delay(int s);
    return (diff_first[s] < 0 || diff_entry < 0) ? -1 : diff_first[s] - diff_entry;
  endfunction

  // --------------------------------------------------------------------------
  // Latency through the sparsest blocks, by difference
  // --------------------------------------------------------------------------
  // A probe run without the step finds the blocks with the fewest bauds. Each
  // run then steps the phase of chain_a's source from one sample of such a
  // block on, and chain_b keeps the same samples without the step. The count
  // runs from the cycle in which that sample is on fe_smp to the first cycle
  // in which the two NCO positions P differ.
  localparam int DIFF_RUNS_MIN = 50;

  task automatic latency_diff_case(real ratio, real offset);
    int     f;
    int     sparse;
    int     expected;
    int     blocks;
    int     runs;
    int     reached;
    int     worst;
    int     over;
    int     hist[64];
    int     stage_max[STAGES];
    int     step_hist[STAGES][16];
    longint from;
    longint to;
    longint sparse_base[$];
    longint aims[$];
    string  name;
    string  spread;

    expected = $rtoi($floor(LANES * ratio * (1.0 + offset)));
    name = $sformatf("r%0d_%0s_%0s", $rtoi(ratio * 10000), off_name(offset),
                     READERS > 1 ? "large" : "small");

    // probe run
    diff_source(ratio, offset, -1, f);
    from = longint'(src_bit_centre(src_preamble_bit(f) + 400));
    to = longint'(src_bit_centre(src_last_bit(f) - 200));
    meas_lo = 0;
    meas_hi = 0;
    skip_check = 1;
    diff_block_base.delete();
    diff_block_bauds.delete();
    diff_sof_cyc = '{-1, -1, -1, -1};
    diff_probe = 1'b1;
    run(cycles_for_source(0));
    diff_probe = 1'b0;
    $display("MEASURED itr_latency_diff_sof_cycles_%0s bd %0d eq %0d ld %0d -", name,
             diff_sof_cyc[1] - diff_sof_cyc[0], diff_sof_cyc[2] - diff_sof_cyc[0],
             diff_sof_cyc[3] - diff_sof_cyc[0]);
    sparse = LANES + 1;
    foreach (diff_block_base[i])
      if (diff_block_base[i] >= from && diff_block_base[i] < to && diff_block_bauds[i] < sparse)
        sparse = diff_block_bauds[i];
    foreach (diff_block_base[i])
      if (diff_block_base[i] >= from && diff_block_base[i] < to && diff_block_bauds[i] == sparse)
        sparse_base.push_back(diff_block_base[i]);
    $display("MEASURED itr_latency_diff_sparse_bauds_%0s %0d %0d", name, sparse, expected);
    $display("MEASURED itr_latency_diff_sparse_blocks_%0s %0d -", name, sparse_base.size());

    // every lane of evenly spread sparse blocks
    blocks = (DIFF_RUNS_MIN + LANES - 1) / LANES;
    if (sparse != expected || sparse_base.size() < blocks) begin
      $error("probe run: fewest bauds %0d (expected %0d) in %0d blocks, %0d needed", sparse, expected,
             sparse_base.size(), blocks);
      failures++;
      return;
    end
    for (int b = 0; b < blocks; b++)
      for (int l = 0; l < LANES; l++) aims.push_back(sparse_base[b*sparse_base.size()/blocks] + l);

    runs = 0;
    reached = 0;
    worst = 0;
    over = 0;
    for (int i = 0; i < 64; i++) hist[i] = 0;
    for (int s = 0; s < STAGES; s++) begin
      stage_max[s] = 0;
      for (int d = 0; d < 16; d++) step_hist[s][d] = 0;
    end
    mm_checked = 0;
    mm_mismatches = 0;
    foreach (aims[i]) begin
      int  lat;
      bit  ok;
      diff_source(ratio, offset, aims[i], f);
      diff_sample = aims[i];
      diff_entry = -1;
      diff_lane = -1;
      diff_fe_lane = -1;
      diff_bauds = '{-1, -1};
      for (int s = 0; s < STAGES; s++) diff_first[s] = -1;
      diff_on = 1'b1;
      run(cycles_for_source(0));
      diff_on = 1'b0;
      runs++;
      lat = stage_delay(ST_P);
      $display("%s", {$sformatf("LATENCY_DIFF %0s run %0d sample %0d lane %0d bauds %0d/%0d:", name, i, aims[i],
                                diff_lane, diff_bauds[0], diff_bauds[1]),
                      $sformatf(" fe %0d (lane %0d) bd %0d eq %0d ld %0d term %0d e_mm %0d P %0d",
                                stage_delay(ST_FE), diff_fe_lane, stage_delay(ST_BD), stage_delay(ST_EQ),
                                stage_delay(ST_LD), stage_delay(ST_TERM), stage_delay(ST_EMM), lat)});

      // the case: the sample reached fe_smp in a sparsest block, the chains
      // were equal before it, and the NCOs came to differ
      ok = 1'b1;
      if (diff_entry < 0 || diff_first[ST_FE] != diff_entry || diff_fe_lane < diff_lane) begin
        $error("run %0d: step sample %0d on fe_smp at cycle %0d (lane %0d), first difference at %0d (lane %0d)", i,
               aims[i], diff_entry, diff_lane, diff_first[ST_FE], diff_fe_lane);
        ok = 1'b0;
      end
      if (diff_bauds[0] != sparse || diff_bauds[1] != sparse) begin
        $error("run %0d: the step sample's block holds %0d/%0d bauds, not %0d", i, diff_bauds[0],
               diff_bauds[1], sparse);
        ok = 1'b0;
      end
      for (int s = 0; s < STAGES; s++) begin
        if (diff_first[s] >= 0 && diff_entry >= 0 && diff_first[s] < diff_entry) begin
          $error("run %0d: stage %0d differs at cycle %0d, before the step sample at %0d", i, s,
                 diff_first[s], diff_entry);
          ok = 1'b0;
        end
      end
      if (lat < 0) begin
        $error("run %0d: the two NCO positions never differ; the case was not reached", i);
        ok = 1'b0;
      end
      if (!ok) continue;
      reached++;
      if (lat > worst) worst = lat;
      if (lat > 14) over++;
      hist[lat < 63 ? lat : 63]++;
      for (int s = 0; s < STAGES; s++) if (stage_delay(s) > stage_max[s]) stage_max[s] = stage_delay(s);
      for (int s = 1; s < STAGES; s++) begin
        int d;
        d = stage_delay(s) - stage_delay(s - 1);
        step_hist[s][d < 0 ? 0 : d > 15 ? 15 : d]++;
      end
    end

    spread = "";
    for (int i = 0; i < 64; i++)
      if (hist[i] != 0) spread = {spread, spread == "" ? "" : ",", $sformatf("%0d:%0d", i, hist[i])};
    $display("MEASURED itr_latency_diff_runs_%0s %0d %0d", name, reached, runs);
    $display("MEASURED itr_latency_diff_%0s %0d 14", name, worst);
    $display("MEASURED itr_latency_diff_over_%0s %0d 0", name, over);
    $display("MEASURED itr_latency_diff_hist_%0s %0s -", name, spread);
    $display("MEASURED itr_latency_diff_stage_max_%0s bd %0d eq %0d ld %0d term %0d e_mm %0d -", name,
             stage_max[ST_BD], stage_max[ST_EQ], stage_max[ST_LD], stage_max[ST_TERM], stage_max[ST_EMM]);
    for (int s = 1; s < STAGES; s++) begin
      spread = "";
      for (int d = 0; d < 16; d++)
        if (step_hist[s][d] != 0)
          spread = {spread, spread == "" ? "" : ",", $sformatf("%0d:%0d", d, step_hist[s][d])};
      $display("MEASURED itr_latency_diff_step_%0s_%0s_%0s %0s -", name, STAGE_NAME[s-1], STAGE_NAME[s], spread);
    end
    $display("MEASURED itr_latency_diff_mm_model_mismatches_%0s %0d 0", name, mm_mismatches);
    $display("MEASURED itr_latency_diff_mm_model_cycles_%0s %0d -", name, mm_checked);
    if (runs < DIFF_RUNS_MIN || reached != runs) begin
      $error("%0d of %0d runs reached their case, %0d needed", reached, runs, DIFF_RUNS_MIN);
      failures++;
    end
    if (mm_checked == 0 || mm_mismatches != 0) begin
      $error("e_mm differs from the chapter's terms in %0d of %0d cycles", mm_mismatches, mm_checked);
      failures++;
    end
    if (over != 0) begin
      $error("loop latency %0d cycles, %0d of %0d runs over 14", worst, over, runs);
      failures++;
    end
  endtask


  // --------------------------------------------------------------------------
  // Trace of the 16 cycles after the entry, with +debug
  // --------------------------------------------------------------------------
  // Each value is given as chain_a/chain_b; t is a lane's used term, 99999 where
  // the lane's term is not used.
  function automatic longint term_shown(longint t);
    return t == MM_UNUSED ? 99999 : t;
  endfunction

  task automatic diff_trace();
    string line;
    line = $sformatf("DBGD +%0d cnt bd %0d/%0d eq %0d/%0d ld %0d/%0d:", cyc - diff_entry, chain_a.bd_cnt,
                     chain_b.bd_cnt, chain_a.eq_cnt, chain_b.eq_cnt, chain_a.ld_cnt, chain_b.ld_cnt);
    for (int k = 0; k < LANES && k < chain_a.bd_cnt; k++)
      line = {line, $sformatf(" bd%0d %0d/%0d", k, $signed(chain_a.bd_smp[k*10+:10]),
                              $signed(chain_b.bd_smp[k*10+:10]))};
    for (int k = 0; k < LANES && k < chain_a.eq_cnt; k++)
      line = {line, $sformatf(" eq%0d %0d/%0d", k, $signed(chain_a.eq_smp[k*8+:8]),
                              $signed(chain_b.eq_smp[k*8+:8]))};
    for (int k = 0; k < LANES && k < chain_a.ld_cnt; k++)
      line = {line, $sformatf(" ld%0d smp %0d/%0d dec %0d/%0d ideal %0d/%0d yg0 %0d/%0d t %0d/%0d", k,
                              $signed(chain_a.ld_smp[k*8+:8]), $signed(chain_b.ld_smp[k*8+:8]),
                              chain_a.ld_dec[k], chain_b.ld_dec[k], $signed(chain_a.ld_ideal[k*8+:8]),
                              $signed(chain_b.ld_ideal[k*8+:8]), $signed(chain_a.ld_yg[k*48+:16]),
                              $signed(chain_b.ld_yg[k*48+:16]), term_shown(mm_term[0][k]),
                              term_shown(mm_term[1][k]))};
    line = {line, $sformatf(" e_mm %0d/%0d P %0d/%0d", $signed(chain_a.u_itr.e_mm), $signed(chain_b.u_itr.e_mm),
                            chain_a.u_itr.u_nco.nco_p, chain_b.u_itr.u_nco.nco_p)};
    $display("%s", line);
  endtask


  // --------------------------------------------------------------------------
  // Baud and decision streams of chain_b, by index from the fragment start
  // --------------------------------------------------------------------------
  bit run_on;
  int run_bd_index;
  int run_ld_index;
  int run_bd_smp[int];
  int run_dec[int];

  // First changed baud of the stepped chain
  int run_first;
  int run_first_lane;
  int run_first_index;
  int run_first_cnt;
  int run_next_cnt;

  // Block of the bd stream a given number of cycles after the entry
  int run_at;
  int run_at_index;
  int run_at_cnt;
  int run_at_next;

  always @(posedge clk) begin
    if (run_on && running && rst_n) begin
      if (chain_b.bd_sof) run_bd_index = 0;
      if (chain_b.ld_sof) run_ld_index = 0;

      if (run_first >= 0 && cyc == run_first + 1) run_next_cnt = int'(chain_a.bd_cnt);
      if (diff_entry >= 0 && run_at >= 0 && cyc == diff_entry + run_at) begin
        run_at_index = run_bd_index;
        run_at_cnt = chain_a.bd_cnt == chain_b.bd_cnt ? int'(chain_b.bd_cnt) : -1;
      end
      if (diff_entry >= 0 && run_at >= 0 && cyc == diff_entry + run_at + 1)
        run_at_next = chain_a.bd_cnt == chain_b.bd_cnt ? int'(chain_b.bd_cnt) : -1;
      if (run_first < 0 && bd_differs()) begin
        run_first = cyc;
        run_first_cnt = int'(chain_a.bd_cnt);
        run_first_lane = -1;
        if (chain_a.bd_cnt == chain_b.bd_cnt)
          for (int k = LANES - 1; k >= 0; k--)
            if (k < chain_b.bd_cnt && chain_a.bd_smp[k*10+:10] !== chain_b.bd_smp[k*10+:10])
              run_first_lane = k;
        run_first_index = run_first_lane < 0 ? -1 : run_bd_index + run_first_lane;
      end

      for (int k = 0; k < LANES; k++) begin
        if (k >= chain_b.bd_cnt) break;
        run_bd_smp[run_bd_index+k] = int'($signed(chain_b.bd_smp[k*10+:10]));
      end
      run_bd_index += int'(chain_b.bd_cnt);
      for (int k = 0; k < LANES; k++) begin
        if (k >= chain_b.ld_cnt) break;
        run_dec[run_ld_index+k] = chain_b.ld_dec[k] ? 1 : -1;
      end
      run_ld_index += int'(chain_b.ld_cnt);
    end
  end

  // Offset from a stream index to the source bit, and the share of indices
  // that agree. A baud sample on the Lorentzian medium takes the sign of
  // a(n+1) - a(n-1) where the two differ, and a decision is the bit itself.
  function automatic void run_align(bit use_dec, int lo, int hi, int near, output int offset,
                                    output real agree);
    agree = 0.0;
    offset = 0;
    for (int o = near - 24; o <= near + 24; o++) begin
      int used;
      int same;
      used = 0;
      same = 0;
      for (int k = lo; k < hi; k++) begin
        int want;
        int got;
        if (use_dec) begin
          if (!run_dec.exists(k)) continue;
          want = src_bit(k + o);
          got = run_dec[k];
        end else begin
          if (!run_bd_smp.exists(k) || run_bd_smp[k] == 0) continue;
          want = src_bit(k + o + 1) - src_bit(k + o - 1);
          if (want == 0) continue;
          got = run_bd_smp[k];
        end
        used++;
        if ((want > 0) == (got > 0)) same++;
      end
      if (used > 0 && real'(same) / used > agree) begin
        agree = real'(same) / used;
        offset = o;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Latency through a run of equal bits, by difference
  // --------------------------------------------------------------------------
  // The stepped sample's first changed baud is the last baud of a full block
  // with a sparsest block behind it, and bits from 8 bauds before to 3 after
  // that baud are set equal, so every Mueller-Muller weight that the changed
  // bauds meet at first is zero (timing-recovery chapter, Latency). A pilot
  // run without the run of bits finds, for each lane of the full block, the
  // first baud that the step changes, and the lanes whose first changed baud
  // is that last baud are then run with the bits set.
  localparam int RUN_BEFORE   = 8;
  localparam int RUN_AFTER    = 3;
  localparam int RUN_BLOCKS   = 16;
  localparam int RUN_RUNS_MIN = 8;

  task automatic run_reset_trace();
    run_bd_smp.delete();
    run_dec.delete();
    run_bd_index = 0;
    run_ld_index = 0;
    run_first = -1;
    run_first_lane = -1;
    run_first_index = -1;
    run_first_cnt = -1;
    run_next_cnt = -1;
    run_at_index = -1;
    run_at_cnt = -1;
    run_at_next = -1;
  endtask

  task automatic run_arm(longint sample, int at);
    diff_sample = sample;
    diff_entry = -1;
    diff_lane = -1;
    diff_fe_lane = -1;
    diff_bauds = '{-1, -1};
    for (int s = 0; s < STAGES; s++) diff_first[s] = -1;
    run_reset_trace();
    run_at = at;
  endtask

  task automatic latency_run_case(real ratio, real offset);
    int     f;
    int     sparse;
    int     full;
    int     bd_offset;
    int     ld_offset;
    real    bd_agree;
    real    ld_agree;
    int     runs;
    int     reached;
    int     worst;
    int     over;
    int     hist[64];
    longint from;
    longint to;
    longint full_base[$];
    longint aims[$];
    int     aim_index[$];
    int     aim_at[$];
    int     aim_value[$];
    int     covered;
    string  name;
    string  spread;

    sparse = $rtoi($floor(LANES * ratio * (1.0 + offset)));
    full = sparse + 1;
    name = $sformatf("r%0d_%0s_%0s", $rtoi(ratio * 10000), off_name(offset),
                     READERS > 1 ? "large" : "small");

    // probe run: blocks, and the stream-to-bit offsets
    diff_source(ratio, offset, -1, f);
    from = longint'(src_bit_centre(src_preamble_bit(f) + 400));
    to = longint'(src_bit_centre(src_last_bit(f) - 200));
    meas_lo = 0;
    meas_hi = 0;
    skip_check = 1;
    diff_block_base.delete();
    diff_block_bauds.delete();
    diff_sof_cyc = '{-1, -1, -1, -1};
    run_reset_trace();
    diff_probe = 1'b1;
    run_on = 1'b1;
    run(cycles_for_source(0));
    diff_probe = 1'b0;
    run_on = 1'b0;
    run_align(1'b0, 400, 4000, src_preamble_bit(f) - 20, bd_offset, bd_agree);
    run_align(1'b1, 400, 4000, src_preamble_bit(f) - 20, ld_offset, ld_agree);
    $display("MEASURED itr_latency_run_align_%0s bd %0d (%0.4f) ld %0d (%0.4f) -", name, bd_offset, bd_agree,
             ld_offset, ld_agree);
    if (bd_agree < 0.98 || ld_agree < 0.95) begin
      $error("probe run: baud or decision stream not aligned with the source bits");
      failures++;
      return;
    end

    // full blocks with a sparsest block behind them
    for (int i = 1; i < diff_block_base.size(); i++)
      if (diff_block_base[i-1] >= from && diff_block_base[i] < to && diff_block_bauds[i] == sparse &&
          diff_block_bauds[i-1] == full && diff_block_base[i] == diff_block_base[i-1] + LANES)
        full_base.push_back(diff_block_base[i-1]);
    $display("MEASURED itr_latency_run_blocks_%0s %0d -", name, full_base.size());
    if (full_base.size() < RUN_BLOCKS) begin
      $error("probe run: %0d blocks of %0d bauds ahead of one of %0d, %0d needed", full_base.size(), full,
             sparse, RUN_BLOCKS);
      failures++;
      return;
    end

    // pilots: every lane of evenly spread blocks, random data
    for (int b = 0; b < RUN_BLOCKS; b++) begin
      longint base;
      base = full_base[b*full_base.size()/RUN_BLOCKS];
      for (int l = 0; l < LANES; l++) begin
        diff_source(ratio, offset, base + l, f);
        run_arm(base + l, -1);
        diff_on = 1'b1;
        run_on = 1'b1;
        run(cycles_for_source(0));
        diff_on = 1'b0;
        run_on = 1'b0;
        $display("LATENCY_RUN_PILOT %0s sample %0d: first changed baud %0d, lane %0d of %0d, next block %0d, +%0d",
                 name, base + l, run_first_index, run_first_lane, run_first_cnt, run_next_cnt,
                 run_first - diff_entry);
        if (diff_entry < 0 || run_first_cnt != full || run_first_lane != full - 1 || run_next_cnt != sparse)
          continue;

        // The set bits reach the loop through the pulse tails before the step
        // does, so the block is checked again with the bits set.
        begin
          int index;
          int at;
          index = run_first_index;
          at = run_first - diff_entry;
          for (int v = -1; v <= 1; v += 2) begin
            diff_source(ratio, offset, -1, f);
            src_bit_run(index + bd_offset - RUN_BEFORE, RUN_BEFORE + 1 + RUN_AFTER, v);
            run_arm(base + l, at);
            diff_on = 1'b1;
            run_on = 1'b1;
            run(cycles_for_source(0));
            diff_on = 1'b0;
            run_on = 1'b0;
            if (run_at_cnt != full || run_at_index + full - 1 != index || run_at_next != sparse) continue;
            aims.push_back(base + l);
            aim_index.push_back(index);
            aim_at.push_back(at);
            aim_value.push_back(v);
          end
        end
      end
    end

    // the runs, bits set equal around the first changed baud
    runs = 0;
    reached = 0;
    covered = 0;
    worst = 0;
    over = 0;
    for (int i = 0; i < 64; i++) hist[i] = 0;
    mm_checked = 0;
    mm_mismatches = 0;
    foreach (aims[i]) begin
      int  lat;
      int  bit_index;
      int  value;
      int  equal;
      bit  ok;
      diff_source(ratio, offset, aims[i], f);
      bit_index = aim_index[i] + bd_offset;
      value = aim_value[i];
      src_bit_run(bit_index - RUN_BEFORE, RUN_BEFORE + 1 + RUN_AFTER, value);
      run_arm(aims[i], aim_at[i]);
      diff_on = 1'b1;
      run_on = 1'b1;
      run(cycles_for_source(0));
      diff_on = 1'b0;
      run_on = 1'b0;
      runs++;
      lat = stage_delay(ST_P);

      // decisions of the unstepped chain over the bits that were set
      equal = 0;
      for (int k = -RUN_BEFORE; k <= RUN_AFTER; k++)
        if (run_dec.exists(bit_index + k - ld_offset) && run_dec[bit_index+k-ld_offset] == value) equal++;

      $display("%s", {$sformatf("LATENCY_RUN %0s run %0d sample %0d lane %0d: baud %0d of a block of %0d, next %0d,",
                                name, i, aims[i], diff_lane, run_at_index + run_at_cnt - 1, run_at_cnt, run_at_next),
                      $sformatf(" first changed baud %0d, bit %0d, %0d of %0d decisions equal to %0d:", run_first_index,
                                bit_index, equal, RUN_BEFORE + 1 + RUN_AFTER, value),
                      $sformatf(" bd %0d eq %0d ld %0d term %0d e_mm %0d P %0d", stage_delay(ST_BD),
                                stage_delay(ST_EQ), stage_delay(ST_LD), stage_delay(ST_TERM), stage_delay(ST_EMM),
                                lat)});

      // the case: the step entered in the aimed block, its first baud was the
      // aimed one, the bits around it were decided equal, and the NCOs came to
      // differ
      ok = 1'b1;
      // A step inside the run of equal bits can leave the stepped sample's
      // code unchanged, so the first difference of fe_smp may come later.
      if (diff_entry < 0 || diff_first[ST_FE] < diff_entry ||
          (diff_first[ST_FE] == diff_entry && diff_fe_lane < diff_lane) ||
          diff_bauds[0] != full || diff_bauds[1] != full) begin
        $error("run %0d: step sample %0d on fe_smp at cycle %0d (lane %0d), first difference at %0d (lane %0d), block of %0d/%0d bauds",
               i, aims[i], diff_entry, diff_lane, diff_first[ST_FE], diff_fe_lane, diff_bauds[0], diff_bauds[1]);
        ok = 1'b0;
      end
      if (run_at_cnt != full || run_at_index + full - 1 != aim_index[i] || run_at_next != sparse) begin
        $error("run %0d: block of %0d bauds from baud %0d, next %0d, aimed at baud %0d last of %0d", i,
               run_at_cnt, run_at_index, run_at_next, aim_index[i], full);
        ok = 1'b0;
      end
      for (int s = 0; s < STAGES; s++) begin
        if (diff_first[s] >= 0 && diff_entry >= 0 && diff_first[s] < diff_entry) begin
          $error("run %0d: stage %0d differs at cycle %0d, before the step sample at %0d", i, s,
                 diff_first[s], diff_entry);
          ok = 1'b0;
        end
      end
      if (lat < 0) begin
        $error("run %0d: the two NCO positions never differ; the case was not reached", i);
        ok = 1'b0;
      end
      if (!ok) continue;
      reached++;
      if (lat > worst) worst = lat;
      if (lat > 14) over++;
      hist[lat < 63 ? lat : 63]++;

      // The short-memory detector can decide some bits of the run wrong, and
      // those runs leave nonzero weights, so only the others reach the case.
      if (equal == RUN_BEFORE + 1 + RUN_AFTER) covered++;
    end

    spread = "";
    for (int i = 0; i < 64; i++)
      if (hist[i] != 0) spread = {spread, spread == "" ? "" : ",", $sformatf("%0d:%0d", i, hist[i])};
    $display("MEASURED itr_latency_run_runs_%0s %0d %0d", name, reached, runs);
    $display("MEASURED itr_latency_run_covered_%0s %0d %0d", name, covered, RUN_RUNS_MIN);
    $display("MEASURED itr_latency_run_%0s %0d 14", name, worst);
    $display("MEASURED itr_latency_run_over_%0s %0d 0", name, over);
    $display("MEASURED itr_latency_run_hist_%0s %0s -", name, spread);
    $display("MEASURED itr_latency_run_mm_model_mismatches_%0s %0d 0", name, mm_mismatches);
    if (reached != runs || covered < RUN_RUNS_MIN) begin
      $error("%0d of %0d runs reached their block, %0d decided the run equal, %0d needed", reached, runs, covered,
             RUN_RUNS_MIN);
      failures++;
    end
    if (mm_checked == 0 || mm_mismatches != 0) begin
      $error("e_mm differs from the chapter's terms in %0d of %0d cycles", mm_mismatches, mm_checked);
      failures++;
    end
    if (over != 0) begin
      $error("loop latency %0d cycles, %0d of %0d runs over 14", worst, over, runs);
      failures++;
    end
  endtask
