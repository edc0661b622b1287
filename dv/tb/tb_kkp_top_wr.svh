// ============================================================================
// tb_kkp_top_wr.svh : write pacing, loopback and statistics marks
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LEAD_NONE   = -9999;
  localparam int FRAME_WORDS = 37072 / 8;  // NRZ words of an unsplit sector

  int      bp_wdata;      // percent of cycles the formatter offers a new beat
  int      bp_nrz;        // percent of cycles the serializer takes a word ahead, -1 off
  int      nrz_depth;     // words the serializer may take ahead of the medium
  bit      nrz_full;      // serializer takes a word in every cycle of the gate
  bit      nrz_always;    // serializer ready in every cycle, also outside the gates
  bit      nrz_gate;      // serializer ready from the cycle after a gate is seen high
  bit      lead_ports;    // hold the sector of the held beat to its pacing at the ports
  bit      nrz_keep;      // that sector's fragment takes a word in every cycle
  int      cmd_lead;      // cycles from the write command to its gate, -1 open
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
    if (!$value$plusargs("cmd_lead=%d", cmd_lead)) cmd_lead = -1;
    nrz_full   = $test$plusargs("nrz_full");
    nrz_always = $test$plusargs("nrz_always");
    nrz_gate   = $test$plusargs("nrz_gate");
    lead_ports = $test$plusargs("lead_ports");
    nrz_keep   = $test$plusargs("nrz_keep");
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
  int     held_beats;     // beats of the held sector taken after its first
  int     held_gaps;      // cycles s_wdata_tvalid was low within them
  int     held_stalls;    // cycles s_wdata_tready held them off

  function automatic void wdata_edge();
    if (rst_n !== 1'b1 || !wdata_run || model == null) begin
      wdata_have   = 1'b0;
      late_offered = 1'b0;
      s_wdata_tvalid <= 1'b0;
    end else begin
      if (late_seen == 1 && held_beats < KKP_BEATS_N - 1) begin
        if (!s_wdata_tvalid) held_gaps++;
        else if (s_wdata_tready !== 1'b1) held_stalls++;
        else held_beats++;
      end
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
  // cycle of the gate, where the first word is due. With nrz_always or
  // nrz_gate it takes a word whenever one is offered.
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
    frag_edge();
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
    if (nrz_always) ready = 1'b1;
    else if (nrz_gate) ready = wr_gate === 1'b1;
    else if (nrz_full) ready = wr_gate === 1'b1 && wr_gate_cycles >= 3;
    else if (bp_nrz >= 0)
      ready = wr_gate === 1'b1 && wr_gate_cycles >= 3 &&
              (nrz_taken < nrz_due || (nrz_taken < nrz_due + nrz_depth && rnd_nrz.chance(bp_nrz)));
    else ready = adc_run ? nrz_hint : 1'b1;
    return ready;
  endfunction

  // ==========================================================================
  // Write fragments at the ports
  // ==========================================================================
  // Every edge is counted from the ports alone. The rise edge is the first
  // edge that samples wr_gate high, and the fragment in whose gate the held
  // beat was taken is kept for the checks at the end.
  typedef struct {
    longint rise_at;
    longint fall_at;
    longint high_before;  // last edge before the rise with m_nrz_ready high
    longint low_before;   // last edge before the rise with m_nrz_ready low
    bit     ready_at_rise;
    int     ready_low;    // edges after the rise, to the fall, with m_nrz_ready low
    int     words;
    longint first_word_at;
    longint last_word_at;
    int     idle;         // edges between two words with m_nrz_ready high and no word
  } frag_rec_t;

  frag_rec_t frag_now;
  frag_rec_t frag_held;
  int        frag_held_seen;
  longint    ready_high_at = -1;
  longint    ready_low_at = -1;
  int        idle_open;

  function automatic void frag_edge();
    bit ready;
    bit taken;
    ready = m_nrz_ready === 1'b1;
    taken = m_nrz_valid === 1'b1 && ready;

    // Fragment opens
    if (wr_gate === 1'b1 && !wr_gate_was) begin
      frag_now               = '{default: 0};
      frag_now.rise_at       = cycle;
      frag_now.fall_at       = -1;
      frag_now.high_before   = ready_high_at;
      frag_now.low_before    = ready_low_at;
      frag_now.ready_at_rise = ready;
      frag_now.first_word_at = -1;
      frag_now.last_word_at  = -1;
      idle_open              = 0;
    end else if (wr_gate_was) begin
      if (!ready) frag_now.ready_low++;
    end

    // Words of the open fragment
    if (wr_gate === 1'b1) begin
      if (taken) begin
        if (frag_now.words == 0) frag_now.first_word_at = cycle;
        frag_now.last_word_at = cycle;
        frag_now.words++;
        frag_now.idle += idle_open;
        idle_open = 0;
      end else if (ready && frag_now.words != 0) begin
        idle_open++;
      end
    end

    // Fragment closes
    if (wr_gate !== 1'b1 && wr_gate_was) begin
      frag_now.fall_at = cycle;
      if (late_seen != 0 && late_taken_at > frag_now.rise_at) begin
        frag_held = frag_now;
        frag_held_seen++;
      end
    end
    if (ready) ready_high_at = cycle;
    else ready_low_at = cycle;
  endfunction

  // The held beat, the beats after it, the serializer and the command, as
  // the ports saw them
  function automatic void lead_close();
    longint cmd_ahead;
    longint take;
    string  serializer;
    if (!lead_ports) return;
    if (late_seen != 1 || frag_held_seen != 1) begin
      tb_fail($sformatf("%0d held beats taken in %0d write gates, the case needs one in one",
                        late_seen, frag_held_seen));
      return;
    end
    take      = late_taken_at - frag_held.rise_at;
    cmd_ahead = frag_held.rise_at - wr_cmd_at;
    serializer = nrz_always ? "in every cycle" : nrz_gate ? "from the cycle after the gate rose" :
                 "as the case paces it";
    $display("[tb] held sector: command %0d cycles before its gate, beat 0 at gate + %0d, %0d beats after it, %0d cycles without a beat offered, %0d held off by s_wdata_tready",
             cmd_ahead, take, held_beats, held_gaps, held_stalls);
    $display("[tb] held sector: serializer ready %s, %0d NRZ words from gate + %0d to gate + %0d, %0d cycles ready with no word between them, gate fell at + %0d",
             serializer, frag_held.words, frag_held.first_word_at - frag_held.rise_at,
             frag_held.last_word_at - frag_held.rise_at, frag_held.idle,
             frag_held.fall_at - frag_held.rise_at);

    // Command ahead of the gate
    if (wr_cmd_at < 0 || cmd_ahead < 4)
      tb_fail($sformatf("write command taken %0d cycles before its gate, the formatter rule needs four",
                        cmd_ahead));
    if (cmd_lead >= 0 && cmd_ahead != cmd_lead)
      tb_fail($sformatf("write command taken %0d cycles before its gate, the case asks for %0d",
                        cmd_ahead, cmd_lead));

    // Beats 1 to 511 without a gap
    if (held_beats != KKP_BEATS_N - 1 || held_gaps != 0)
      tb_fail($sformatf("%0d beats of the held sector followed its first, with %0d cycles not offered, the case needs %0d without a gap",
                        held_beats, held_gaps, KKP_BEATS_N - 1));

    // Serializer
    if (nrz_always && (frag_held.low_before >= wr_cmd_at || !frag_held.ready_at_rise ||
                       frag_held.ready_low != 0))
      tb_fail($sformatf("m_nrz_ready low between the write command and the gate's fall (last low edge at gate %0d, %0d low in the gate)",
                        frag_held.low_before - frag_held.rise_at, frag_held.ready_low));
    if (nrz_gate && (frag_held.high_before >= wr_cmd_at || frag_held.ready_at_rise ||
                     frag_held.ready_low != 0))
      tb_fail($sformatf("m_nrz_ready not low from the command to the gate and high after it (last high edge at gate %0d, %0d low in the gate)",
                        frag_held.high_before - frag_held.rise_at, frag_held.ready_low));

    // A serializer that takes a word in every cycle is kept up with
    if (nrz_keep && (frag_held.words != FRAME_WORDS || frag_held.idle != 0))
      tb_fail($sformatf("held sector: %0d NRZ words with %0d idle cycles between them, %0d words in a row expected",
                        frag_held.words, frag_held.idle, FRAME_WORDS));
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
    lead_close();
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
