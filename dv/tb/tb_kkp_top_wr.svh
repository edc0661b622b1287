// ============================================================================
// tb_kkp_top_wr.svh : write pacing, loopback and statistics marks
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LEAD_NONE = -9999;

  int      bp_wdata;      // percent of cycles the formatter offers a new beat
  int      bp_nrz;        // percent of cycles the serializer takes a word ahead, -1 off
  int      nrz_depth;     // words the serializer may take ahead of the medium
  bit      nrz_full;      // serializer takes a word in every cycle of the gate
  int      late_lead;     // lead of a held first beat that the case asks for
  int      loopback;      // read fragments that must be played from the block's NRZ
  kkp_rand rnd_wdata;
  kkp_rand rnd_nrz;

  initial begin
    int seed;
    if (!$value$plusargs("tbseed=%d", seed)) seed = 1;
    if (!$value$plusargs("bp_wdata=%d", bp_wdata)) bp_wdata = 100;
    if (!$value$plusargs("bp_nrz=%d", bp_nrz)) bp_nrz = -1;
    if (!$value$plusargs("nrz_depth=%d", nrz_depth)) nrz_depth = 4;
    if (!$value$plusargs("late_lead=%d", late_lead)) late_lead = LEAD_NONE;
    if (!$value$plusargs("loopback=%d", loopback)) loopback = 0;
    nrz_full  = $test$plusargs("nrz_full");
    rnd_wdata = new(seed * 11 + 4);
    rnd_nrz   = new(seed * 13 + 5);
  end

  // ==========================================================================
  // Formatter
  // ==========================================================================
  // Called once per clk edge after the model has stepped, so that a beat the
  // model holds back is offered at the same step in every simulator.
  bit     wdata_have;
  longint wdata_beat;
  int     wdata_last;
  bit     late_offered;
  bit     late_taken;
  longint late_taken_at;
  int     late_seen;
  longint wr_rise_at;
  longint wdata_gaps;
  longint nrz_waits;

  function automatic void wdata_edge();
    if (rst_n !== 1'b1 || !wdata_run || model == null) begin
      wdata_have   = 1'b0;
      late_offered = 1'b0;
      s_wdata_tvalid <= 1'b0;
    end else begin
      if (s_wdata_tvalid && s_wdata_tready === 1'b1) begin
        wdata_have = 1'b0;
        progress();
        if (late_offered) begin
          late_offered  = 1'b0;
          late_taken    = 1'b1;
          late_taken_at = cycle;
          if (late_lead < 0 && late_lead != LEAD_NONE) late_check(wr_rise_at - cycle);
        end
      end
      if (!wdata_have) begin
        if (!rnd_wdata.chance(bp_wdata)) wdata_gaps++;
        else if (kkp_model_wdata(model, wdata_beat, wdata_last) != 0) begin
          wdata_have   = 1'b1;
          late_offered = kkp_model_wdata_held(model) != 0;
        end
      end
      s_wdata_tvalid <= wdata_have;
      s_wdata_tdata  <= wdata_beat;
      s_wdata_tlast  <= wdata_last[0];
    end
  endfunction

  // A held first beat is checked against the lead the case asks for, which
  // is negative when the beat comes after the gate's first sampled edge
  function automatic void late_check(input longint lead);
    late_taken = 1'b0;
    late_seen++;
    $display("[tb] held write beat taken %0d cycles before its gate", lead);
    if (late_lead != LEAD_NONE && lead != late_lead)
      tb_fail($sformatf("held write beat taken %0d cycles before its gate, the case asks for %0d",
                        lead, late_lead));
  endfunction

  // ==========================================================================
  // Serializer
  // ==========================================================================
  // Words are counted per write fragment, numbered from 0 in each episode as
  // the model numbers them. The medium wants a word at each NRZ hint of the
  // model. With bp_nrz set, the serializer also takes up to nrz_depth words
  // ahead of the medium at random, and it is never ready before the fourth
  // cycle of the gate, where the first word is due.
  int     wr_episode;
  int     wr_frag_now;
  bit     wr_gate_was;
  int     wr_gate_cycles;
  int     nrz_due;
  int     nrz_taken;

  function automatic bit serializer_edge();
    bit ready;
    if (wr_episode != episode) begin
      wr_episode  = episode;
      wr_frag_now = -1;
      wr_gate_was = 1'b0;
    end
    if (wr_gate === 1'b1 && !wr_gate_was) begin
      wr_frag_now++;
      wr_gate_cycles = 0;
      nrz_due        = 0;
      nrz_taken      = 0;
      wr_rise_at     = cycle;
      if (late_taken && late_lead >= 0) late_check(cycle - late_taken_at);
    end
    wr_gate_was = wr_gate === 1'b1;
    if (wr_gate === 1'b1) begin
      wr_gate_cycles++;
      if (nrz_hint) nrz_due++;
      if (m_nrz_valid === 1'b1 && m_nrz_ready) nrz_taken++;
      if (m_nrz_valid === 1'b1 && !m_nrz_ready) nrz_waits++;
    end
    if (nrz_full) ready = wr_gate === 1'b1 && wr_gate_cycles >= 3;
    else if (bp_nrz >= 0)
      ready = wr_gate === 1'b1 && wr_gate_cycles >= 3 &&
              (nrz_taken < nrz_due || (nrz_taken < nrz_due + nrz_depth && rnd_nrz.chance(bp_nrz)));
    else ready = adc_run ? nrz_hint : 1'b1;
    return ready;
  endfunction

  // ==========================================================================
  // Statistics snapshot and clear
  // ==========================================================================
  // m_stat is held while the write is made, so that the model marks the
  // snapshot or the clear after exactly the status words the block counted.
  // The hold ends 8 clk cycles after the access, when the write has acted.
  bit stat_hold;

  task automatic stat_marked_write(input int kind, input bit [11:0] addr, input bit [31:0] data);
    stat_hold = 1'b1;
    repeat (2) @(posedge clk);
    activity = "statistics mark waits for the model's status words";
    while (sb != null && sb.pend_stat.size() != 0) @(posedge clk);
    kkp_model_stat_mark(model, kind);
    reg_write(addr, data);
    repeat (8) @(posedge clk);
    stat_hold = 1'b0;
  endtask

  // ==========================================================================
  // End of the run
  // ==========================================================================
  function automatic void write_close();
    longint played;
    if (wr_frag_now >= 0)
      $display("[tb] write: %0d fragments, %0d formatter gaps, %0d cycles of NRZ held by the serializer",
               wr_frag_now + 1, wdata_gaps, nrz_waits);
    if (late_lead != LEAD_NONE && late_seen == 0) tb_fail("no held write beat was taken");
    if (wdata_have || kkp_model_wdata(model, wdata_beat, wdata_last) != 0)
      tb_fail("write beats offered on s_wdata were never taken");
    if (loopback != 0) begin
      played = kkp_model_medium_reads(model);
      $display("[tb] loopback: %0d read fragments played from the block's NRZ", played);
      if (played != loopback)
        tb_fail($sformatf("loopback: %0d read fragments played from the block's NRZ, %0d expected",
                          played, loopback));
    end
  endfunction
