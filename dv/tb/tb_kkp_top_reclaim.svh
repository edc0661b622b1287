// ============================================================================
// tb_kkp_top_reclaim.svh : slot account and reclaim cases at the ports
// ============================================================================

  // ==========================================================================
  // Limits of the account
  // ==========================================================================
  // A capture starts a fixed number of cycles after its gate rise, and the
  // specification does not give the number. The account allows up to
  // RC_DELAY_MAX cycles for it, and up to RC_ENTRY_MAX cycles from the
  // handshake that lets a status word into the two-word queue to its entry.
  // A verdict that turns on a free inside these spans is left open.
  localparam int RC_DELAY_MAX = 32;
  localparam int RC_ENTRY_MAX = 16;
  localparam int RC_AGE_SLACK = 2;

  // A final keep sector keeps its slot. A sector that found its sync mark
  // is final only after a decoder pass, which takes more than one local
  // iteration (279 cycles) after its capture has ended, so it cannot be final
  // within RC_FINAL_MIN cycles of its last gate fall. A gate high for at
  // least RC_MARK_BAUDS bauds at the high SNR of these cases finds its mark.
  localparam int RC_FINAL_MIN  = 256;
  localparam int RC_MARK_BAUDS = 1000;

  // A sector whose only gate was high for fewer bauds than the preamble has
  // no sync mark, so it is final once its capture has ended, which is within
  // the read path's allowance of the fall
  localparam int RC_NOMARK_BAUDS = 100;
  localparam int RC_FINAL_MAX    = T_PATH + 64;

  // Verdicts
  localparam int RC_SLOT = 0;  // no overrun flag
  localparam int RC_OVER = 1;  // overrun flag
  localparam int RC_OPEN = 2;  // either

  // ==========================================================================
  // Settings
  // ==========================================================================
  bit     reclaim_on;
  bit     reclaim_trace;
  int     reclaim_open_max;
  string  reclaim_hold_text;
  int     reclaim_holds [$];     // m_rdata held until after these capture rises
  int     rc_hold_index;
  int     reclaim_hold_after;
  int     reclaim_reset_after;   // clk reset this many cycles after a sure reclaim
  int     need_displace;
  int     need_full_over;
  int     need_reset_reclaim;
  int     need_late_free;
  int     need_pinned;
  bit     reclaim_no_overrun;
  bit     reclaim_hold_on;
  bit     reclaim_reset_request;

  initial begin
    reclaim_on    = $test$plusargs("reclaim_account");
    reclaim_trace = $test$plusargs("reclaim_trace");
    if (!$value$plusargs("reclaim_open_max=%d", reclaim_open_max)) reclaim_open_max = 0;
    if (!$value$plusargs("reclaim_hold=%s", reclaim_hold_text)) reclaim_hold_text = "";
    rc_hold_parse();
    if (!$value$plusargs("reclaim_hold_after=%d", reclaim_hold_after)) reclaim_hold_after = 400;
    if (!$value$plusargs("reclaim_reset_after=%d", reclaim_reset_after)) reclaim_reset_after = -1;
    if (!$value$plusargs("need_displace=%d", need_displace)) need_displace = 0;
    if (!$value$plusargs("need_full_over=%d", need_full_over)) need_full_over = 0;
    if (!$value$plusargs("need_reset_reclaim=%d", need_reset_reclaim)) need_reset_reclaim = 0;
    if (!$value$plusargs("need_late_free=%d", need_late_free)) need_late_free = 0;
    if (!$value$plusargs("need_pinned=%d", need_pinned)) need_pinned = 0;
    reclaim_no_overrun = $test$plusargs("reclaim_no_overrun");
    reclaim_reset_request = 1'b0;
  end

  // A list such as "3/6/9": m_rdata is held from the start of the episode
  // until reclaim_hold_after cycles after the gate rise of read sector 3 - 1,
  // and held again once every sector before it has left, and so on
  function automatic void rc_hold_parse();
    int value;
    int from;
    from = 0;
    for (int i = 0; i <= reclaim_hold_text.len(); i++) begin
      if (i == reclaim_hold_text.len() || reclaim_hold_text[i] == "/") begin
        if (i > from && $sscanf(reclaim_hold_text.substr(from, i - 1), "%d", value) == 1)
          reclaim_holds.push_back(value);
        from = i + 1;
      end
    end
  endfunction

  // ==========================================================================
  // Account state
  // ==========================================================================
  // Read sectors in command order
  int     rc_frags    [$];
  bit     rc_capture  [$];  // legal, so its first fragment takes a slot
  bit     rc_store    [$];  // keep or avg
  bit     rc_keep     [$];
  int     rc_capture_n [$]; // capture sector number of the model
  bit     rc_marked   [$];  // given to the model as overrun
  int     rc_writes   [$];  // writes accepted before it
  longint rc_sectime  [$];
  bit [31:0] rc_lba   [$];
  longint rc_start    [$];  // rise of its first gate, -1 before
  longint rc_fall     [$];  // last fall of its gates, -1 before
  longint rc_free     [$];  // earliest entry of its status word, -1 before
  int     rc_verdict  [$];

  // Status words in command order: read index, or -1 for a write sector
  int     rc_order    [$];
  int     rc_entered;
  int     rc_taken;
  int     rc_read_taken;
  int     rc_read_seen;
  int     rc_captures;
  int     rc_reads_done;    // read sectors whose last beat was taken
  int     rc_head_beats;

  // Fragments still to come, and captures waiting for their verdict
  int     rc_frag_sector [$];
  bit     rc_frag_first  [$];
  int     rc_pending     [$];
  int     rc_held        [$];  // slotted sectors in allocation order
  bit [63:0] rc_words    [$];  // read status words waiting for the verdicts
  longint rc_word_at     [$];
  int     rc_writes_seen;

  // Write commands: LBA range, fragments and the first gate rise, which is
  // where a legal write's event marks older keep and avg sectors of its LBAs
  bit [31:0] rc_wr_lba   [$];
  int     rc_wr_count    [$];
  bit     rc_wr_legal    [$];
  longint rc_wr_rise     [$];
  int     rc_wr_frags    [$];
  int     rc_wr_head;
  int     rc_wr_done;
  bit     rc_wgate_q;
  int     rc_episode;
  bit     rc_second;
  bit [63:0] rc_first_word;
  bit     rc_gate_q;
  int     rc_frag_now;
  longint rc_reset_at;

  // Counts
  int     rc_full;
  int     rc_displaced;
  int     rc_full_over;
  int     rc_open;
  int     rc_checked;
  int     rc_reset_reclaim;
  int     rc_late_free;
  int     rc_pinned;

  function automatic void rc_clear();
    rc_frags.delete();
    rc_capture.delete();
    rc_store.delete();
    rc_keep.delete();
    rc_capture_n.delete();
    rc_marked.delete();
    rc_writes.delete();
    rc_sectime.delete();
    rc_lba.delete();
    rc_start.delete();
    rc_fall.delete();
    rc_free.delete();
    rc_verdict.delete();
    rc_order.delete();
    rc_frag_sector.delete();
    rc_frag_first.delete();
    rc_pending.delete();
    rc_held.delete();
    rc_words.delete();
    rc_word_at.delete();
    rc_entered     = 0;
    rc_taken       = 0;
    rc_read_taken  = 0;
    rc_read_seen   = 0;
    rc_captures    = 0;
    rc_reads_done  = 0;
    rc_head_beats  = 0;
    rc_writes_seen = 0;
    rc_wr_lba.delete();
    rc_wr_count.delete();
    rc_wr_legal.delete();
    rc_wr_rise.delete();
    rc_wr_frags.delete();
    rc_wr_head     = 0;
    rc_wr_done     = 0;
    rc_wgate_q     = 1'b0;
    rc_second      = 1'b0;
    rc_gate_q      = 1'b0;
    rc_frag_now    = -1;
    rc_reset_at    = -1;
  endfunction

  function automatic void rc_note(input string text);
    if (reclaim_trace) $display("[tb] %0d: account: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================
  function automatic void rc_command(input bit [63:0] word);
    int r;
    if (!rc_second) begin
      if (cmd_words(word) == 2) begin
        rc_second     = 1'b1;
        rc_first_word = word;
      end
      return;
    end
    rc_second = 1'b0;
    if (cmd_op(rc_first_word) == 2) begin
      rc_writes_seen++;
      rc_wr_lba.push_back(word[31:0]);
      rc_wr_count.push_back(cmd_count(rc_first_word));
      rc_wr_legal.push_back(read_legal(rc_first_word));
      rc_wr_rise.push_back(-1);
      rc_wr_frags.push_back(read_frags(rc_first_word));
      for (int k = 0; k < cmd_count(rc_first_word); k++) rc_order.push_back(-1);
      return;
    end
    for (int k = 0; k < cmd_count(rc_first_word); k++) begin
      r = rc_frags.size();
      rc_frags.push_back(rc_first_word[44] && k == int'(rc_first_word[43:36]) ? 2 : 1);
      rc_capture.push_back(read_legal(rc_first_word));
      rc_store.push_back(rc_first_word[22] || rc_first_word[21]);
      rc_keep.push_back(rc_first_word[22]);
      if (rc_capture[r]) begin
        rc_capture_n.push_back(rc_captures);
        rc_captures++;
      end else begin
        rc_capture_n.push_back(-1);
      end
      rc_marked.push_back(1'b0);
      rc_writes.push_back(rc_writes_seen);
      rc_sectime.push_back(sector_cycles_floor(zone_table[rc_first_word[59:54]][23:0]));
      rc_lba.push_back(word[31:0] + k);
      rc_start.push_back(-1);
      rc_fall.push_back(-1);
      rc_free.push_back(-1);
      rc_verdict.push_back(RC_SLOT);
      rc_order.push_back(r);
      for (int f = 0; f < rc_frags[r]; f++) begin
        rc_frag_sector.push_back(r);
        rc_frag_first.push_back(f == 0);
      end
    end
  endfunction

  // An abort ends every fragment not yet started. The split sector whose
  // first fragment was taken keeps its slot and is closed by the abort.
  function automatic void rc_abort();
    rc_note($sformatf("abort, %0d fragments dropped", rc_frag_sector.size()));
    rc_frag_sector.delete();
    rc_frag_first.delete();
  endfunction

  // ==========================================================================
  // Verdict of a capture
  // ==========================================================================
  // Slot of sector s at a capture whose gate rose in cycle at: 0 surely free,
  // 1 surely held, 2 either
  function automatic int rc_slot_state(input int s, input longint at);
    if (rc_free[s] >= 0 && rc_free[s] + RC_ENTRY_MAX < at) return 0;
    if (rc_free[s] < 0 || rc_free[s] >= at + RC_DELAY_MAX) return 1;
    return 2;
  endfunction

  function automatic int rc_beats_of(input int s);
    if (s < rc_reads_done) return KKP_BEATS_N;
    if (s == rc_reads_done) return rc_head_beats;
    return 0;
  endfunction

  // The model is told of every sector that the account makes overrun. A keep
  // or avg sector can only be marked by an overrun line of the case, which
  // the model then already follows.
  function automatic void rc_mark(input int r);
    if (rc_marked[r] || rc_capture_n[r] < 0 || rc_store[r] || model == null) return;
    rc_marked[r] = 1'b1;
    if (kkp_model_overrun(model, rc_capture_n[r]) < 0)
      tb_fail($sformatf("LBA %0d cannot be marked overrun in the model: %s", rc_lba[r],
                        kkp_model_error(model)));
  endfunction

  // A keep or avg sector is surely marked when a legal write of its LBA,
  // taken after it, raised its first gate a few cycles before the capture
  function automatic bit rc_write_marked(input int s, input longint at);
    if (!rc_store[s]) return 1'b0;
    for (int w = rc_writes[s]; w < rc_wr_lba.size(); w++)
      if (rc_wr_legal[w] && rc_wr_rise[w] >= 0 && rc_wr_rise[w] + 8 < at &&
          rc_lba[s] - rc_wr_lba[w] < 32'(rc_wr_count[w]))
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic void rc_decide(input int n);
    longint at;
    int     held;
    int     either;
    int     newest;
    int     list [$];
    longint age;
    longint limit;
    bit     young;
    bit     old;
    bit     guarded;
    bit     pinned;
    at     = rc_start[n];
    held   = 0;
    either = 0;
    foreach (rc_held[i]) begin
      case (rc_slot_state(rc_held[i], at))
        0: ;
        1: begin
          held++;
          list.push_back(rc_held[i]);
        end
        default: begin
          either++;
          list.push_back(rc_held[i]);
        end
      endcase
    end

    // A slot is free. When the last capture took the last slot, it was freed
    // since then.
    if (held + either < SLOTS) begin
      if (rc_held.size() == SLOTS) begin
        rc_late_free++;
        rc_note($sformatf("LBA %0d finds a slot freed since the last capture", rc_lba[n]));
      end
      rc_held = list;
      rc_held.push_back(n);
      return;
    end

    // Every slot may be taken: the newest slotted sector decides
    newest = list[list.size()-1];
    age    = at - rc_start[newest];
    limit  = rc_sectime[newest] - rc_sectime[newest] / 64;
    young  = age < limit - RC_AGE_SLACK;
    old    = age >= limit + RC_AGE_SLACK;
    guarded = (rc_keep[newest] &&
               ((rc_fall[newest] - rc_start[newest]) * 37072 < RC_MARK_BAUDS * rc_sectime[newest] ||
                at - rc_fall[newest] >= RC_FINAL_MIN)) ||
              (rc_store[newest] && rc_writes[newest] != rc_writes_seen);
    pinned  = rc_write_marked(newest, at) ||
              (rc_keep[newest] && rc_frags[newest] == 1 && rc_fall[newest] >= 0 &&
               at - rc_fall[newest] > RC_FINAL_MAX && rc_writes[newest] == rc_writes_seen &&
               (rc_fall[newest] - rc_start[newest]) * 37072 < RC_NOMARK_BAUDS * rc_sectime[newest]);
    if (held == SLOTS && young && !guarded) begin
      rc_full++;
      rc_displaced++;
      rc_verdict[newest] = RC_OVER;
      rc_mark(newest);
      void'(list.pop_back());
      rc_held = list;
      rc_held.push_back(n);
      rc_note($sformatf("LBA %0d takes the slot of LBA %0d, %0d cycles after its capture (limit %0d)",
                        rc_lba[n], rc_lba[newest], age, limit));
      return;
    end
    if (held == SLOTS && (old || pinned)) begin
      rc_full++;
      rc_full_over++;
      rc_verdict[n] = RC_OVER;
      rc_mark(n);
      rc_held = list;
      if (pinned) rc_pinned++;
      rc_note($sformatf("LBA %0d finds every slot held, the newest LBA %0d %0d cycles old (limit %0d)%s",
                        rc_lba[n], rc_lba[newest], age, limit, pinned ? ", a pinned store sector" : ""));
      return;
    end

    // Too close to call: both sectors are left open, and the account goes on
    // as if the slot was free, or else reclaimed
    rc_open++;
    rc_verdict[n] = RC_OPEN;
    if (!old) rc_verdict[newest] = RC_OPEN;
    rc_note($sformatf("LBA %0d open: %0d slots held, %0d either, newest LBA %0d %0d cycles old (limit %0d)",
                      rc_lba[n], held, either, rc_lba[newest], age, limit));
    if (held < SLOTS) begin
      rc_held = list;
      rc_held.push_back(n);
    end else if (!old) begin
      void'(list.pop_back());
      rc_held = list;
      rc_held.push_back(n);
    end else begin
      rc_held = list;
    end
  endfunction

  // A reclaim that is sure at the gate rise already: every slot is held by
  // a sector with more beats to go than the capture can be late, and the
  // newest is young and no store sector
  function automatic bit rc_sure_reclaim(input int n);
    int newest;
    int count;
    count = 0;
    foreach (rc_held[i])
      if (rc_free[rc_held[i]] < 0 && rc_beats_of(rc_held[i]) < KKP_BEATS_N - 64) count++;
    if (count < SLOTS || rc_held.size() != SLOTS) return 1'b0;
    newest = rc_held[SLOTS-1];
    return !rc_store[newest] &&
           cycle - rc_start[newest] < rc_sectime[newest] - rc_sectime[newest] / 64 - 64;
  endfunction

  // ==========================================================================
  // Status words against the verdicts
  // ==========================================================================
  function automatic void rc_check(input bit [63:0] word);
    int r;
    bit over;
    r = rc_read_taken++;
    if (r >= rc_lba.size()) return;
    over = word[48+KKP_F_OVERRUN_BIT];
    rc_checked++;
    if (reclaim_no_overrun && over)
      tb_fail($sformatf("LBA %0d reports overrun where no sector may", rc_lba[r]));
    if (rc_verdict[r] == RC_SLOT && over)
      tb_fail($sformatf("LBA %0d reports overrun, the slot account gives it a slot%s", rc_lba[r],
                        rc_start[r] < 0 ? " it never needed" : ""));
    else if (rc_verdict[r] == RC_OVER && !over)
      tb_fail($sformatf("LBA %0d reports no overrun, the slot account has it %s", rc_lba[r],
                        rc_start[r] >= 0 && rc_free[r] < 0 ? "displaced or without a slot" :
                        "without a slot"));
  endfunction

  // ==========================================================================
  // Port monitor
  // ==========================================================================
  always @(posedge clk) begin
    int r;
    if (rc_episode != episode || rst_n !== 1'b1) begin
      rc_episode = episode;
      rc_clear();
      rc_hold_index   = 0;
      reclaim_hold_on = reclaim_holds.size() != 0 && episode <= 1;
    end
    if (rst_n === 1'b1 && reclaim_on) begin
      if (s_cmd_tvalid && s_cmd_tready === 1'b1) rc_command(s_cmd_tdata);
      if (psel && penable && pwrite && pready === 1'b1 && paddr == KKP_R_CTRL &&
          pwdata[KKP_CTRL_ABORT])
        rc_abort();

      // Gates: each rise takes the next fragment, and the first fragment of
      // a legal read sector starts a capture
      if (rd_gate && !rc_gate_q) begin
        if (rc_frag_sector.size() == 0) begin
          rc_note("read gate with no fragment due");
          rc_frag_now = -1;
        end else begin
          r           = rc_frag_sector.pop_front();
          rc_frag_now = r;
          if (rc_frag_first.pop_front() && rc_capture[r]) begin
            rc_start[r] = cycle;
            rc_pending.push_back(r);
            if (reclaim_reset_after >= 0 && episode <= 1 && rc_reset_at < 0 &&
                rc_sure_reclaim(r)) begin
              rc_reset_at = cycle + reclaim_reset_after;
              rc_note($sformatf("clk reset due %0d cycles after the capture of LBA %0d",
                                reclaim_reset_after, rc_lba[r]));
            end
          end
        end
      end
      if (!rd_gate && rc_gate_q && rc_frag_now >= 0) rc_fall[rc_frag_now] = cycle;
      rc_gate_q = rd_gate;
      if (wr_gate && !rc_wgate_q) begin
        while (rc_wr_head < rc_wr_frags.size() && rc_wr_done >= rc_wr_frags[rc_wr_head]) begin
          rc_wr_head++;
          rc_wr_done = 0;
        end
        if (rc_wr_head < rc_wr_frags.size()) begin
          if (rc_wr_rise[rc_wr_head] < 0) rc_wr_rise[rc_wr_head] = cycle;
          rc_wr_done++;
        end
      end
      rc_wgate_q = wr_gate;

      // Beats, status words and entries to the status queue
      if (m_rdata_tvalid === 1'b1 && m_rdata_tready) begin
        rc_head_beats++;
        if (rc_head_beats == KKP_BEATS_N) begin
          rc_head_beats = 0;
          rc_reads_done++;
        end
      end
      if (m_stat_tvalid === 1'b1 && m_stat_tready) rc_taken++;
      while (rc_entered < rc_order.size() && rc_entered - rc_taken < 2) begin
        r = rc_order[rc_entered];
        if (r >= 0 && r >= rc_reads_done) break;
        if (r >= 0) rc_free[r] = cycle;
        rc_entered++;
      end

      // Verdicts once every free that could precede the capture is seen
      while (rc_pending.size() != 0 &&
             cycle > rc_start[rc_pending[0]] + RC_DELAY_MAX + RC_ENTRY_MAX)
        rc_decide(rc_pending.pop_front());
      // A word is judged once no capture that may have displaced it waits
      if (m_stat_tvalid === 1'b1 && m_stat_tready && m_stat_tdata[63:60] == 4'h1) begin
        rc_read_seen++;
        rc_words.push_back(m_stat_tdata);
        rc_word_at.push_back(cycle);
      end
      while (rc_words.size() != 0 &&
             (rc_pending.size() == 0 || rc_start[rc_pending[0]] > rc_word_at[0])) begin
        rc_check(rc_words.pop_front());
        void'(rc_word_at.pop_front());
      end

      // Formatter hold and the clk reset
      if (rc_hold_index < reclaim_holds.size() && episode <= 1) begin
        r = reclaim_holds[rc_hold_index] - 1;
        if (reclaim_hold_on && r < rc_start.size() && rc_start[r] >= 0 &&
            cycle >= rc_start[r] + reclaim_hold_after) begin
          reclaim_hold_on = 1'b0;
          rc_hold_index++;
        end
      end
      if (!reclaim_hold_on && rc_hold_index != 0 && rc_hold_index < reclaim_holds.size() &&
          rc_reads_done >= reclaim_holds[rc_hold_index-1] && episode <= 1)
        reclaim_hold_on = 1'b1;
      if (rc_reset_at >= 0 && cycle >= rc_reset_at && !reclaim_reset_request) begin
        rc_reset_reclaim++;
        reclaim_reset_request = 1'b1;
      end
    end
    if (rst_n !== 1'b1) reclaim_reset_request = 1'b0;
  end

  // An open sector released as overrun is marked in the model before the
  // edge that takes its status word, and before the scoreboard matches it
  always @(negedge clk) begin
    if (rst_n === 1'b1 && reclaim_on && m_stat_tvalid === 1'b1 && m_stat_tready &&
        m_stat_tdata[63:60] == 4'h1 && m_stat_tdata[48+KKP_F_OVERRUN_BIT] &&
        rc_read_seen < rc_verdict.size() && rc_verdict[rc_read_seen] == RC_OPEN)
      rc_mark(rc_read_seen);
  end

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int reclaim_cases_missed();
    int missed;
    missed = 0;
    if (!reclaim_on) return 0;
    $display("[tb] slot account: %0d read statuses checked, %0d captures with every slot held, %0d displaced, %0d overrun with no reclaim, %0d open, %0d with a slot freed since the last took the last one",
             rc_checked, rc_full, rc_displaced, rc_full_over, rc_open, rc_late_free);
    if (rc_displaced < need_displace) begin
      tb_fail($sformatf("%0d sure reclaims reached, the test needs %0d", rc_displaced, need_displace));
      missed++;
    end
    if (rc_full_over < need_full_over) begin
      tb_fail($sformatf("%0d sure overruns with no reclaim reached, the test needs %0d", rc_full_over,
                        need_full_over));
      missed++;
    end
    if (rc_open > reclaim_open_max) begin
      tb_fail($sformatf("%0d captures the slot account could not decide, at most %0d allowed", rc_open,
                        reclaim_open_max));
      missed++;
    end
    if (rc_pinned < need_pinned) begin
      tb_fail($sformatf("%0d captures found a pinned store sector newest, the test needs %0d", rc_pinned,
                        need_pinned));
      missed++;
    end
    if (rc_late_free < need_late_free) begin
      tb_fail($sformatf("%0d captures found a slot freed since the last one took the last slot, the test needs %0d",
                        rc_late_free, need_late_free));
      missed++;
    end
    if (rc_reset_reclaim < need_reset_reclaim) begin
      tb_fail($sformatf("a clk reset at a sure reclaim was reached %0d times, the test needs %0d",
                        rc_reset_reclaim, need_reset_reclaim));
      missed++;
    end
    return missed;
  endfunction
