// ============================================================================
// tb_kkp_top_avg.svh : soft averaging monitors, reports and cases
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // need_* counts are the times a test's case must be seen, 0 for a test
  // that does not aim at it. The other settings steer the stimulus.
  int need_avg_used;     // avg sectors whose loads combined the store
  int need_updated;      // keep sectors added to the store
  int need_store_full;         // keep sectors that met a full store
  int need_busy;         // keep sectors not kept, staging busy
  int need_sweeps;       // sweeps whose every column was compared
  int need_empty;        // write events that emptied a store of their LBA
  int need_keep_forced;  // forced keep sectors added to the store
  int need_swept_nopass; // keep sectors swept without a decoder pass
  int need_avg_ext;      // extrinsic columns compared in combining passes
  int need_comb_reads;   // mask of store counts met by a combining sector
  int need_avg_iters;    // global iterations that combining sectors must run
  int need_avg_long;     // combining sectors that ran need_avg_iters
  int need_clr_sweep;    // AVG_CLR written while a sweep runs
  int need_clr_avg;      // AVG_CLR written between two passes of a combining sector
  int need_clr_pend;     // AVG_STAT reads with the clear pending
  int need_clr_merged;   // AVG_CLR written while a clear is pending
  int need_rst_sweep;    // clk resets in mid-sweep
  int need_rst_avg;      // clk resets in a combining pass
  int need_stall_avg;    // combining passes started while a release is held
  int need_cmd_first;    // command words offered in the first cycle after a clk reset
  int need_abort_keep;   // keep sectors ended by an abort before their first gate
  int need_abort_avg;    // avg sectors ended by an abort before their first gate
  int    clr_in_sweep;   // column of a sweep at which a clear marked S is written
  string clr_waits;      // per clear of the script: S sweep, A between passes, N at once
  int rst_in_sweep;      // clk reset this many cycles into a sweep onto reads held, -1 none
  int rst_in_avg;        // clk reset this many cycles into a combining pass, -1 none
  int stall_sector;      // read sector whose release is held, -1 none
  int stall_cycles;

  initial begin
    if (!$value$plusargs("need_avg_used=%d", need_avg_used)) need_avg_used = 0;
    if (!$value$plusargs("need_updated=%d", need_updated)) need_updated = 0;
    if (!$value$plusargs("need_store_full=%d", need_store_full)) need_store_full = 0;
    if (!$value$plusargs("need_busy=%d", need_busy)) need_busy = 0;
    if (!$value$plusargs("need_sweeps=%d", need_sweeps)) need_sweeps = 0;
    if (!$value$plusargs("need_empty=%d", need_empty)) need_empty = 0;
    if (!$value$plusargs("need_keep_forced=%d", need_keep_forced)) need_keep_forced = 0;
    if (!$value$plusargs("need_swept_nopass=%d", need_swept_nopass)) need_swept_nopass = 0;
    if (!$value$plusargs("need_avg_ext=%d", need_avg_ext)) need_avg_ext = 0;
    if (!$value$plusargs("need_comb_reads=%h", need_comb_reads)) need_comb_reads = 0;
    if (!$value$plusargs("need_avg_iters=%d", need_avg_iters)) need_avg_iters = 0;
    if (!$value$plusargs("need_avg_long=%d", need_avg_long)) need_avg_long = 0;
    if (!$value$plusargs("need_clr_sweep=%d", need_clr_sweep)) need_clr_sweep = 0;
    if (!$value$plusargs("need_clr_avg=%d", need_clr_avg)) need_clr_avg = 0;
    if (!$value$plusargs("need_clr_pend=%d", need_clr_pend)) need_clr_pend = 0;
    if (!$value$plusargs("need_clr_merged=%d", need_clr_merged)) need_clr_merged = 0;
    if (!$value$plusargs("need_rst_sweep=%d", need_rst_sweep)) need_rst_sweep = 0;
    if (!$value$plusargs("need_rst_avg=%d", need_rst_avg)) need_rst_avg = 0;
    if (!$value$plusargs("need_stall_avg=%d", need_stall_avg)) need_stall_avg = 0;
    if (!$value$plusargs("need_cmd_first=%d", need_cmd_first)) need_cmd_first = 0;
    if (!$value$plusargs("need_abort_keep=%d", need_abort_keep)) need_abort_keep = 0;
    if (!$value$plusargs("need_abort_avg=%d", need_abort_avg)) need_abort_avg = 0;
    if (!$value$plusargs("clr_in_sweep=%d", clr_in_sweep)) clr_in_sweep = 40;
    if (!$value$plusargs("clr_waits=%s", clr_waits)) clr_waits = "";
    if (!$value$plusargs("rst_in_sweep=%d", rst_in_sweep)) rst_in_sweep = -1;
    if (!$value$plusargs("rst_in_avg=%d", rst_in_avg)) rst_in_avg = -1;
    if (!$value$plusargs("stall_sector=%d", stall_sector)) stall_sector = -1;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 5000;
  end

  // ==========================================================================
  // Observations
  // ==========================================================================
  int     seen_avg_used;
  int     seen_updated;
  int     seen_store_full;
  int     seen_busy;
  int     seen_sweeps;
  int     seen_empty;
  int     seen_keep_forced;
  int     seen_swept_nopass;
  longint seen_avg_ext;
  int     seen_comb_reads;
  int     seen_avg_iters;
  int     seen_clr_sweep;
  int     seen_clr_avg;
  int     seen_clr_pend;
  int     seen_clr_merged;
  int     seen_rst_sweep;
  int     seen_rst_avg;
  int     seen_stall_avg;
  int     seen_cmd_first;
  int     seen_abort_keep;
  int     seen_abort_avg;
  longint avg_loads;      // load columns compared
  longint avg_chans;      // write-out re-reads compared
  longint avg_exts;       // extrinsic columns compared
  longint avg_sweep_cols; // store columns compared
  longint avg_errors;
  bit     avg_reset_request;
  bit     stall_on;
  bit     stall_done;
  int     rdata_sectors;

  localparam bit [11:0] AVG_STAT_ADDR = 12'h030;
  localparam bit [11:0] AVG_LBA_ADDR  = 12'h034;

  function automatic void avg_fail(input string text);
    avg_errors++;
    tb_fail(text);
  endfunction

  // ==========================================================================
  // Reads of the writer copy
  // ==========================================================================
  // A write takes neither keep nor avg, so the writer copy drops the tokens
  function automatic string without_avg(input string line);
    string text;
    string word;
    int    start;
    text  = "";
    start = 0;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " ") begin
        if (i > start) begin
          word = line.substr(start, i - 1);
          if (word != "keep" && word != "avg") text = text.len() == 0 ? word : {text, " ", word};
        end
        start = i + 1;
      end
    end
    return text;
  endfunction

  // ==========================================================================
  // Commands as firmware issued them
  // ==========================================================================
  // Keep and avg bits of every read sector in command order, and the
  // global-iteration budget of every capture sector (legal read sectors)
  bit [1:0] avg_rd_flags [$];  // {keep, avg}
  int       avg_cap_budget [$];
  bit       avg_cmd_second;
  bit [63:0] avg_cmd_first;
  int       avg_rd_index;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      avg_cmd_second = 1'b0;
      avg_rd_flags.delete();
      avg_cap_budget.delete();
      avg_rd_index = 0;
    end else if (s_cmd_tvalid && s_cmd_tready === 1'b1) begin
      if (avg_cmd_second) begin
        avg_cmd_second = 1'b0;
        if (cmd_op(avg_cmd_first) == 1)
          for (int k = 0; k < cmd_count(avg_cmd_first); k++) begin
            avg_rd_flags.push_back(avg_cmd_first[22:21]);
            if (read_legal(avg_cmd_first))
              avg_cap_budget.push_back(int'(zone_table[avg_cmd_first[59:54]][27:24]));
          end
      end else if (cmd_words(s_cmd_tdata) == 2) begin
        avg_cmd_second = 1'b1;
        avg_cmd_first  = s_cmd_tdata;
      end
    end
  end

  // ==========================================================================
  // Status words: m_stat_tuser by the rules of the specification
  // ==========================================================================
  // The model compares every bit in the scoreboard. These rules follow from
  // the field definitions alone.
  int avg_comb_hist [10];

  function automatic void avg_stat_taken(input bit [63:0] word, input bit [7:0] tuser);
    bit keep;
    bit avg;
    bit passed;
    if (word[63:60] != 4'h1) begin
      if (tuser !== 8'h00)
        avg_fail($sformatf("write status of LBA %0d with m_stat_tuser 0x%02h", word[31:0], tuser));
      return;
    end
    {keep, avg} = avg_rd_index < avg_rd_flags.size() ? avg_rd_flags[avg_rd_index] : 2'b00;
    avg_rd_index++;
    passed = word[47:44] != 4'd0;
    if (!keep && !avg && tuser !== 8'h00)
      avg_fail($sformatf("LBA %0d read without keep or avg, m_stat_tuser 0x%02h", word[31:0], tuser));
    if (!keep && tuser[7:5] != 3'b000)
      avg_fail($sformatf("LBA %0d not a keep sector, m_stat_tuser 0x%02h", word[31:0], tuser));
    if (!avg && tuser[4])
      avg_fail($sformatf("LBA %0d not an avg sector, m_stat_tuser 0x%02h", word[31:0], tuser));
    if ((keep || avg) && !passed && tuser[4:0] != 5'd0)
      avg_fail($sformatf("LBA %0d ran no decoder pass, m_stat_tuser 0x%02h", word[31:0], tuser));
    if ((keep || avg) && passed && tuser[4] && (tuser[3:0] < 4'd2 || tuser[3:0] > 4'd9))
      avg_fail($sformatf("LBA %0d used the store with %0d reads", word[31:0], tuser[3:0]));
    if ((keep || avg) && passed && !tuser[4] && tuser[3:0] != 4'd1)
      avg_fail($sformatf("LBA %0d decoded alone, reads %0d", word[31:0], tuser[3:0]));
    if ($countones(tuser[7:5]) > 1)
      avg_fail($sformatf("LBA %0d: updated, full and busy are exclusive, m_stat_tuser 0x%02h",
                         word[31:0], tuser));
    if (word[59] && tuser[6:5] != 2'b00)
      avg_fail($sformatf("LBA %0d converged but reports a store step, m_stat_tuser 0x%02h",
                         word[31:0], tuser));

    // An aborted sector runs no pass. A split sector aborted after its first
    // fragment may still have been kept and swept, so bits 7:5 are left to
    // the model and to the case's own expectations.
    if ((keep || avg) && word[48+KKP_F_ABORTED_BIT]) begin
      if (tuser[4:0] !== 5'd0 || word[59] || word[47:32] != 16'd0)
        avg_fail($sformatf("LBA %0d aborted: %s, m_stat_tuser 0x%02h, expected no pass",
                           word[31:0], stat_text(word), tuser));
      else begin
        if (keep) seen_abort_keep++;
        if (avg) seen_abort_avg++;
      end
    end
    if (tuser[4]) begin
      seen_avg_used++;
      avg_comb_hist[tuser[3:0]]++;
      if (tuser[3:0] >= 4'd2) seen_comb_reads |= 1 << (tuser[3:0] - 1);
      if (need_avg_iters != 0 && int'(word[47:44]) >= need_avg_iters) seen_avg_iters++;
    end
    if (tuser[5]) seen_updated++;
    if (tuser[6]) seen_store_full++;
    if (tuser[7]) seen_busy++;
    if (tuser[5] && word[48+KKP_F_FORCED_BIT]) seen_keep_forced++;
    if (tuser[5] && !passed) seen_swept_nopass++;
    if (keep || avg)
      $display("[tb] %0d: LBA %0d %s%s: %s, tuser %s", cycle, word[31:0], keep ? "keep" : "",
               avg ? (keep ? " avg" : "avg") : "", word[59] ? "ok" : "failed", tuser_text(tuser));
  endfunction

`ifndef KKP_TB_GATES
  // ==========================================================================
  // Capture sectors, slots and reports to the model
  // ==========================================================================
  // A slot is bound to a capture sector when it is allocated, by the
  // sector's LBA among the capture sectors not yet allocated, so overrun
  // sectors are skipped. The staging decision is read in the next cycle.
  localparam int AVG_MAX_SECTORS = 4096;

  int     slot_sector [SLOTS];
  bit     slot_aligned [SLOTS];
  bit     slot_syncfail [SLOTS];  // a fragment lost both marks, so no pass can run
  bit     slot_final_q [SLOTS];
  longint alloc_next;
  int     kept_slot;
  longint kept_sector;
  bit     kept_due;
  int     sec_passes  [longint];
  bit     sec_last_ok [longint];
  bit     sec_started [longint];
  bit     sec_keep    [longint];
  bit     sec_avg     [longint];
  int     sec_shift   [longint];
  bit     sec_comb    [longint];


  function automatic longint sector_of_lba(input bit [47:0] lba);
    int     keep;
    int     avg;
    longint info_lba;
    int     rc;
    for (longint n = alloc_next; n < alloc_next + AVG_MAX_SECTORS; n++) begin
      rc = kkp_model_avg_info(model, n, keep, avg, info_lba);
      if (rc != 1) return -1;
      if (info_lba[47:0] == lba) begin
        alloc_next   = n + 1;
        sec_keep[n]  = keep != 0;
        sec_avg[n]   = avg != 0;
        sec_passes[n] = 0;
        return n;
      end
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Columns compared with the model, waiting while it has not decoded yet
  // --------------------------------------------------------------------------
  localparam int OBS_LOAD = 0;
  localparam int OBS_CHAN = 1;
  localparam int OBS_EXT  = 2;

  int          obs_kind   [$];
  longint      obs_sector [$];
  int          obs_pass   [$];
  int          obs_col    [$];
  bit [2303:0] obs_data   [$];

  function automatic string obs_name(input int kind);
    case (kind)
      OBS_LOAD: return "decoder load";
      OBS_CHAN: return "write-out re-read";
      default:  return "extrinsic column";
    endcase
  endfunction

  // First differing row of two LLR columns, -1 when equal
  function automatic int llr_diff(input bit [2303:0] a, input bit [2303:0] b);
    for (int r = 0; r < 384; r++) if (a[6*r+:6] !== b[6*r+:6]) return r;
    return -1;
  endfunction

  function automatic void obs_drain();
    bit [2303:0] expected;
    int          rc;
    int          row;
    while (obs_kind.size() != 0) begin
      case (obs_kind[0])
        OBS_LOAD: rc = kkp_model_avg_load(model, obs_sector[0], obs_pass[0], obs_col[0], expected);
        OBS_CHAN: rc = kkp_model_avg_chan(model, obs_sector[0], obs_pass[0], obs_col[0], expected);
        default:  rc = kkp_model_avg_ext(model, obs_sector[0], obs_pass[0], obs_col[0], expected);
      endcase
      if (rc == 0) return;
      if (rc < 0) begin
        avg_fail($sformatf("%s of sector %0d pass %0d column %0d, which the model does not have",
                           obs_name(obs_kind[0]), obs_sector[0], obs_pass[0], obs_col[0]));
      end else begin
        row = llr_diff(obs_data[0], expected);
        case (obs_kind[0])
          OBS_LOAD: avg_loads++;
          OBS_CHAN: avg_chans++;
          default: begin
            avg_exts++;
            if (sec_comb.exists(obs_sector[0]) && sec_comb[obs_sector[0]]) seen_avg_ext++;
          end
        endcase
        if (row >= 0 && avg_errors < 40)
          avg_fail($sformatf("%s of sector %0d pass %0d column %0d: row %0d expected %0d, seen %0d",
                             obs_name(obs_kind[0]), obs_sector[0], obs_pass[0], obs_col[0], row,
                             $signed(expected[6*row+:6]), $signed(obs_data[0][6*row+:6])));
        else if (row >= 0) avg_errors++;
      end
      void'(obs_kind.pop_front());
      void'(obs_sector.pop_front());
      void'(obs_pass.pop_front());
      void'(obs_col.pop_front());
      void'(obs_data.pop_front());
    end
  endfunction

  function automatic void obs_push(input int kind, input longint sector, input int pass,
                                   input int col, input bit [2303:0] data);
    obs_kind.push_back(kind);
    obs_sector.push_back(sector);
    obs_pass.push_back(pass);
    obs_col.push_back(col);
    obs_data.push_back(data);
  endfunction

  // --------------------------------------------------------------------------
  // Decoder passes
  // --------------------------------------------------------------------------
  // Loads return in grant order, also after their pass was abandoned, so
  // each grant keeps the sector and pass it was made for
  bit [7:0] grant_q [$];  // {dl_own, dl_col}
  longint   grant_sector [$];
  int       grant_pass [$];
  bit       pass_open;
  longint   pass_sector;
  int       pass_number;
  longint   pass_start_at;
  bit       pass_comb;
  int       comb_first_done;  // first passes of combining sectors that did not converge

  function automatic void pass_started();
    longint n;
    int     used;
    int     reads;
    int     shift;
    int     rc;
    n = slot_sector[u_dut.dj_slot];
    pass_open     = 1'b1;
    pass_sector   = n;
    pass_start_at = cycle;
    pass_comb     = u_dut.dj_shift != 3'd0;
    if (n < 0) begin
      avg_fail($sformatf("decoder pass on slot %0d, which holds no capture sector", u_dut.dj_slot));
      return;
    end
    pass_number = sec_passes[n] + 1;
    if (sec_avg[n] && !sec_started.exists(n)) begin
      sec_started[n] = 1'b1;
      rc = kkp_model_avg_start(model, n);
      $display("[tb] %0d: avg sector %0d (slot %0d) starts its first decoder pass, shift %0d",
               cycle, n, u_dut.dj_slot, u_dut.dj_shift);
      if (rc < 0) avg_fail($sformatf("avg start of sector %0d: %s", n, kkp_model_error(model)));
    end
    rc = kkp_model_avg_sector(model, n, used, reads, shift);
    if (rc == 1) begin
      sec_shift[n] = shift;
      sec_comb[n]  = used != 0;
      if (u_dut.dj_shift !== 3'(shift))
        avg_fail($sformatf("sector %0d pass %0d: dj_shift %0d, the model's shift %0d", n,
                           pass_number, u_dut.dj_shift, shift));
    end else if (!sec_avg[n] && u_dut.dj_shift !== 3'd0) begin
      avg_fail($sformatf("sector %0d without avg: dj_shift %0d", n, u_dut.dj_shift));
    end
  endfunction

  function automatic void pass_ended(input bit done);
    if (pass_open && pass_sector >= 0 && done) begin
      sec_passes[pass_sector]++;
      sec_last_ok[pass_sector] = u_dut.dj_ok === 1'b1;
      if (pass_comb && pass_number == 1 && u_dut.dj_ok !== 1'b1) comb_first_done++;
    end
    pass_open = 1'b0;
  endfunction

  // Final of a keep or avg sector, with the forced flag of the status word:
  // the sector ended below its budget without converging, or before its
  // first pass though a fragment was aligned. A sector with a fragment that
  // lost sync runs no pass by nature and is not reported.
  function automatic void slot_made_final(input int slot);
    longint n;
    int     count;
    bit     forced;
    int     rc;
    n = slot_sector[slot];
    if (n < 0 || !(sec_keep[n] || sec_avg[n])) return;
    count = sec_passes[n];
    if (count == 0 && (!slot_aligned[slot] || slot_syncfail[slot])) return;
    forced = count == 0 ? 1'b1 :
             !sec_last_ok[n] && n < avg_cap_budget.size() && count < avg_cap_budget[n];
    rc = kkp_model_avg_final(model, n, count, forced);
    $display("[tb] %0d: %s sector %0d final after %0d global iterations%s", cycle,
             sec_avg[n] ? "avg" : "keep", n, count, forced ? ", forced" : "");
    if (rc < 0) avg_fail($sformatf("final of sector %0d: %s", n, kkp_model_error(model)));
    if (rc == 0) avg_fail($sformatf("final of sector %0d before the model captured it", n));
  endfunction

  // --------------------------------------------------------------------------
  // Store steps, sweeps and clears
  // --------------------------------------------------------------------------
  int          sweep_rc;
  bit          sweep_open;
  longint      sweep_start_at;
  int          sweep_writes;
  bit [95:0]   sweep_cols;
  bit [3455:0] sweep_exp [96];
  bit          clr_outstanding;
  int          clr_pulses;
  int          check_state_due;  // cycles until the count and LBA are compared

  function automatic void sweep_started();
    bit [47:0] lba;
    lba = u_dut.u_sbuf.u_store.sw_lba;
    sweep_rc = kkp_model_avg_sweep(model, lba);
    sweep_open     = 1'b1;
    sweep_start_at = cycle;
    sweep_writes   = 0;
    sweep_cols     = '0;
    $display("[tb] %0d: store step of LBA %0d starts, the model gives %s", cycle, lba,
             sweep_rc == 1 ? "a sweep" : sweep_rc == 2 ? "a full store" : "an error");
    if (sweep_rc < 0) begin
      avg_fail($sformatf("store step of LBA %0d: %s", lba, kkp_model_error(model)));
      return;
    end
    if (sweep_rc == 1)
      for (int k = 0; k < 96; k++) void'(kkp_model_avg_store_col(model, k, sweep_exp[k]));
  endfunction

  function automatic void sweep_write(input int column, input bit [3455:0] data);
    sweep_writes++;
    if (!sweep_open || sweep_rc != 1) begin
      avg_fail($sformatf("store write of column %0d outside a sweep", column));
      return;
    end
    if (column > 95 || sweep_cols[column]) begin
      avg_fail($sformatf("sweep writes column %0d twice or out of range", column));
      return;
    end
    sweep_cols[column] = 1'b1;
    avg_sweep_cols++;
    for (int r = 0; r < 384; r++) begin
      if (data[9*r+:9] !== sweep_exp[column][9*r+:9]) begin
        avg_fail($sformatf("sweep column %0d row %0d: expected %0d, seen %0d", column, r,
                           $signed(sweep_exp[column][9*r+:9]), $signed(data[9*r+:9])));
        break;
      end
    end
  endfunction

  function automatic void sweep_ended();
    bit updated;
    bit full;
    updated = u_dut.u_sbuf.u_store.sw_updated === 1'b1;
    full    = u_dut.u_sbuf.u_store.sw_full === 1'b1;
    if (sweep_open && sweep_rc > 0) begin
      if (updated != (sweep_rc == 1) || full != (sweep_rc == 2))
        avg_fail($sformatf("store step ends with updated %0d full %0d, the model gives %s", updated,
                           full, sweep_rc == 1 ? "a sweep" : "a full store"));
      if (sweep_rc == 1 && sweep_writes != 96)
        avg_fail($sformatf("sweep wrote %0d store columns, 96 expected", sweep_writes));
      if (sweep_rc == 1 && sweep_writes == 96 && sweep_cols == '1) seen_sweeps++;
      if (sweep_rc == 2 && sweep_writes != 0)
        avg_fail($sformatf("store step of a full store wrote %0d columns", sweep_writes));
      $display("[tb] %0d: store step ends after %0d cycles, %0d columns written", cycle,
               cycle - sweep_start_at, sweep_writes);
    end
    sweep_open      = 1'b0;
    check_state_due = 2;
  endfunction

  function automatic void avg_state_clear();
    foreach (slot_sector[s]) begin
      slot_sector[s]  = -1;
      slot_aligned[s] = 1'b0;
      slot_syncfail[s] = 1'b0;
      slot_final_q[s] = 1'b0;
    end
    alloc_next  = 0;
    kept_due    = 1'b0;
    sec_passes.delete();
    sec_last_ok.delete();
    sec_started.delete();
    sec_keep.delete();
    sec_avg.delete();
    sec_shift.delete();
    sec_comb.delete();
    obs_kind.delete();
    obs_sector.delete();
    obs_pass.delete();
    obs_col.delete();
    obs_data.delete();
    grant_q.delete();
    grant_sector.delete();
    grant_pass.delete();
    pass_open  = 1'b0;
    sweep_rc   = 0;
    sweep_open = 1'b0;
    clr_outstanding = 1'b0;
    clr_pulses = 0;
    check_state_due = 0;
  endfunction

  function automatic bit avg_overrun_refusal(input string text);
    for (int i = 0; i + 13 <= text.len(); i++)
      if (text.substr(i, i + 12) == "is an overrun") return 1'b1;
    return 1'b0;
  endfunction

  // Count and LBA of the store against the model, outside sweeps
  function automatic void store_state_check(input string when);
    int     reads;
    longint lba;
    int     pending;
    void'(kkp_model_avg_state(model, reads, lba, pending));
    if (u_dut.u_sbuf.u_store.av_reads !== 4'(reads) ||
        (reads != 0 && u_dut.u_sbuf.u_store.av_lba !== lba[47:0]))
      avg_fail($sformatf("store %s: %0d reads of LBA %0d, the model holds %0d reads of LBA %0d",
                         when, u_dut.u_sbuf.u_store.av_reads, u_dut.u_sbuf.u_store.av_lba, reads,
                         lba[47:0]));
  endfunction

  // --------------------------------------------------------------------------
  // Every clk edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n !== 1'b1 || model == null || sb == null) begin
      avg_state_clear();
    end else begin
      // Staging decision of the keep sector allocated in the last cycle
      if (kept_due) begin
        int kept;
        int rc;
        kept = u_dut.u_sbuf.u_order.sg_own === 1'b1 && u_dut.u_sbuf.u_order.sg_slot == kept_slot;
        rc = kkp_model_avg_kept(model, kept_sector, kept);
        $display("[tb] %0d: keep sector %0d %s", cycle, kept_sector,
                 kept ? "owns the staging region" : "finds the staging region busy");

        // A keep sector that the case marks overrun under the slot account is
        // allocated and then displaced, and the model keeps no staging
        // decision for it
        if (rc < 0 && reclaim_on && avg_overrun_refusal(kkp_model_error(model)))
          $display("[tb] %0d: keep sector %0d is displaced later", cycle, kept_sector);
        else if (rc < 0)
          avg_fail($sformatf("kept report of sector %0d: %s", kept_sector, kkp_model_error(model)));
        kept_due = 1'b0;
      end

      // Allocation
      if (u_dut.u_sbuf.u_order.al_vld === 1'b1) begin
        int     slot;
        longint n;
        slot = u_dut.u_sbuf.u_order.al_slot;
        n    = sector_of_lba(u_dut.u_sbuf.u_order.al_lba);
        slot_sector[slot]  = n;
        slot_aligned[slot] = 1'b0;
        slot_syncfail[slot] = 1'b0;
        slot_final_q[slot] = 1'b0;
        if (n < 0) begin
          avg_fail($sformatf("slot %0d allocated to LBA %0d, which is no capture sector", slot,
                             u_dut.u_sbuf.u_order.al_lba));
        end else begin
          if (u_dut.u_sbuf.u_order.al_keep !== sec_keep[n] ||
              u_dut.u_sbuf.u_order.al_avg !== sec_avg[n])
            avg_fail($sformatf("sector %0d allocated with keep %b avg %b, its command has %0d and %0d",
                               n, u_dut.u_sbuf.u_order.al_keep, u_dut.u_sbuf.u_order.al_avg,
                               sec_keep[n], sec_avg[n]));
          if (sec_keep[n]) begin
            kept_due    = 1'b1;
            kept_slot   = slot;
            kept_sector = n;
          end
        end
      end

      // Aligned fragments
      if (u_dut.u_sbuf.u_order.fe_vld === 1'b1 && u_dut.u_sbuf.u_order.fe_fail === 1'b0 &&
          u_dut.u_sbuf.u_order.fe_close === 1'b0)
        slot_aligned[u_dut.u_sbuf.u_order.fe_slot] = 1'b1;
      if (u_dut.u_sbuf.u_order.fe_vld === 1'b1 && u_dut.u_sbuf.u_order.fe_fail === 1'b1)
        slot_syncfail[u_dut.u_sbuf.u_order.fe_slot] = 1'b1;

      // Decoder passes
      if (u_dut.dj_abort === 1'b1) pass_ended(1'b0);
      if (u_dut.dj_done === 1'b1) pass_ended(1'b1);
      if (u_dut.dj_start === 1'b1) pass_started();
      if (u_dut.dl_req === 1'b1 && u_dut.dl_gnt === 1'b1) begin
        grant_q.push_back({u_dut.dl_own, u_dut.dl_col});
        grant_sector.push_back(pass_open ? pass_sector : -1);
        grant_pass.push_back(pass_number);
      end
      if (u_dut.dl_vld === 1'b1) begin
        if (grant_q.size() == 0) begin
          avg_fail("dl_vld with no granted load outstanding");
        end else begin
          bit [7:0] grant;
          longint   sector;
          int       pass;
          grant  = grant_q.pop_front();
          sector = grant_sector.pop_front();
          pass   = grant_pass.pop_front();
          if (sector >= 0)
            obs_push(grant[7] ? OBS_CHAN : OBS_LOAD, sector, pass, int'(grant[6:0]), u_dut.dl_data);
        end
      end
      if (pass_open && pass_sector >= 0 && u_dut.dx_vld === 1'b1 && u_dut.dx_rdy === 1'b1)
        obs_push(OBS_EXT, pass_sector, pass_number, int'(u_dut.dx_col), u_dut.dx_data);

      // Keep and avg sectors made final, ahead of their store steps
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.u_sbuf.u_order.slot_final[s] === 1'b1 && !slot_final_q[s]) slot_made_final(s);
        slot_final_q[s] = u_dut.u_sbuf.u_order.slot_final[s] === 1'b1;
      end

      // Store steps
      if (u_dut.u_sbuf.u_store.sw_start === 1'b1) sweep_started();
      if (u_dut.u_sbuf.u_store.u_ram.en === 1'b1 && u_dut.u_sbuf.u_store.u_ram.we === 1'b1)
        sweep_write(int'(u_dut.u_sbuf.u_store.u_ram.addr), u_dut.u_sbuf.u_store.u_ram.wdata);
      if (u_dut.u_sbuf.u_store.sw_done === 1'b1) sweep_ended();

      // Empties by write events
      if (u_dut.u_sbuf.u_store.em_req === 1'b1 &&
          u_dut.u_sbuf.u_store.av_reads != 4'd0 &&
          u_dut.u_sbuf.u_store.av_lba === u_dut.u_sbuf.u_store.em_lba)
        seen_empty++;

      // Firmware clears. A clear counts as applied once it is no longer
      // pending, in the cycle after its pulse at the earliest.
      if (clr_outstanding && u_dut.u_sbuf.u_store.av_clr_pend !== 1'b1) begin
        int rc;
        rc = kkp_model_avg_clear(model, clr_pulses);
        $display("[tb] %0d: store clear applied (%0d clear writes)", cycle, clr_pulses);
        if (rc < 0) avg_fail($sformatf("clear report: %s", kkp_model_error(model)));
        clr_outstanding = 1'b0;
        check_state_due = 2;
      end
      if (u_dut.u_sbuf.u_store.av_clr === 1'b1) begin
        clr_pulses++;
        clr_outstanding = 1'b1;
        if (u_dut.u_sbuf.u_store.sw_busy === 1'b1) begin
          seen_clr_sweep++;
          $display("[tb] %0d: AVG_CLR with a sweep running, %0d columns written", cycle,
                   sweep_writes);
        end
        if (u_dut.u_sbuf.u_store.av_clr_pend === 1'b1) seen_clr_merged++;
        if (u_dut.u_sbuf.u_store.av_hold === 1'b1 && !pass_open) begin
          seen_clr_avg++;
          $display("[tb] %0d: AVG_CLR between two passes of a combining sector", cycle);
        end
      end

      if (check_state_due > 0) begin
        check_state_due--;
        if (check_state_due == 0 && !sweep_open && !clr_outstanding) store_state_check("after a step");
      end

      // Combining passes started while a release is held
      if (u_dut.dj_start === 1'b1 && stall_on && u_dut.dj_shift !== 3'd0) seen_stall_avg++;

      obs_drain();
    end
  end

  // ==========================================================================
  // Stimulus steered by the block's state
  // ==========================================================================
  // A firmware clear of the script waits for a sweep at the given column
  // (S), for the end of a combining sector's first pass (A) or for nothing
  // (N or no letter), by its order in the script
  int clr_index;

  task automatic avg_clear_wait();
    byte kind;
    kind = clr_index < clr_waits.len() ? clr_waits[clr_index] : "N";
    clr_index++;
    if (kind == "S") begin
      activity = $sformatf("AVG_CLR waits for column %0d of a sweep", clr_in_sweep);
      while (!(sweep_open && sweep_rc == 1 && sweep_writes >= clr_in_sweep)) @(posedge clk);
    end else if (kind == "A") begin
      int done_so_far;
      activity = "AVG_CLR waits for the first pass of a combining sector to end";
      done_so_far = comb_first_done;
      while (comb_first_done == done_so_far) @(posedge clk);
    end
  endtask

  // AVG_STAT right after a clear written in mid-sweep shows the pending bit
  task automatic avg_clear_after();
    bit [31:0] data;
    if (!sweep_open) return;
    reg_read(AVG_STAT_ADDR, data);
    $display("[tb] AVG_STAT 0x%08h after a clear in mid-sweep", data);
    if (data[8]) seen_clr_pend++;
    else if (sweep_open) avg_fail("AVG_STAT shows no pending clear while the sweep still runs");
  endtask

  // clk reset in mid-sweep or in a combining pass
  always @(posedge clk) begin
    if (rst_n === 1'b1 && model != null && !avg_reset_request) begin
      if (rst_in_sweep >= 0 && sweep_open && sweep_rc == 1 && cycle - sweep_start_at >= rst_in_sweep &&
          u_dut.u_sbuf.u_store.av_reads != 4'd0)
        avg_reset_request = 1'b1;
      if (rst_in_avg >= 0 && pass_open && pass_comb && cycle - pass_start_at >= rst_in_avg)
        avg_reset_request = 1'b1;
    end
  end

  always @(negedge rst_n) begin
    if (cycle > 0 && u_dut.u_sbuf.u_store.sw_busy === 1'b1) begin
      seen_rst_sweep++;
      $display("[tb] clk reset in a sweep, %0d columns written", sweep_writes);
    end
    if (cycle > 0 && pass_open && pass_comb) begin
      seen_rst_avg++;
      $display("[tb] clk reset %0d cycles into a combining decoder pass", cycle - pass_start_at);
    end
  end
`else
  function automatic void avg_state_clear();
  endfunction
  task automatic avg_clear_wait();
  endtask
  task automatic avg_clear_after();
  endtask
`endif

  // ==========================================================================
  // Command word in the first cycle after a clk reset
  // ==========================================================================
  bit rst_seen_q;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && rst_seen_q === 1'b0 && cycle > 100 && s_cmd_tvalid === 1'b1)
      seen_cmd_first++;
    rst_seen_q = rst_n;
  end

  // ==========================================================================
  // Held release
  // ==========================================================================
  // m_rdata_tready is held low for stall_cycles from the first beat offered
  // of read sector stall_sector
  always @(posedge clk) begin
    if (rst_n === 1'b1 && m_rdata_tvalid === 1'b1 && m_rdata_tready === 1'b1 &&
        m_rdata_tlast === 1'b1)
      rdata_sectors++;
  end

  initial begin
    if (stall_sector >= 0) begin
      wait (model != null && adc_run);
      while (!(m_rdata_tvalid === 1'b1 && rdata_sectors == stall_sector)) @(posedge clk);
      @(negedge clk);
      force m_rdata_tready = 1'b0;
      stall_on = 1'b1;
      $display("[tb] %0d: m_rdata held for %0d cycles from the first beat of read sector %0d", cycle,
               stall_cycles, stall_sector);
      repeat (stall_cycles) begin
        @(posedge clk);
        progress();
      end
      @(negedge clk);
      release m_rdata_tready;
      stall_on   = 1'b0;
      stall_done = 1'b1;
    end
  end

  // ==========================================================================
  // End of an episode
  // ==========================================================================
  // The store's registers read through the APB path against the model
  task automatic avg_regs_check();
    bit [31:0] stat;
    bit [31:0] low;
    int        reads;
    longint    lba;
    int        pending;
    if (model == null) return;
    void'(kkp_model_avg_state(model, reads, lba, pending));
    reg_read(AVG_STAT_ADDR, stat);
    reg_read(AVG_LBA_ADDR, low);
    $display("[tb] AVG_STAT 0x%08h AVG_LBA 0x%08h at the end, the model holds %0d reads of LBA %0d%s",
             stat, low, reads, lba, pending ? ", a clear pending" : "");
    if (stat[3:0] !== 4'(reads) || stat[8] !== pending[0] ||
        (reads != 0 && {stat[31:16], low} !== lba[47:0]))
      avg_fail($sformatf("AVG_STAT 0x%08h AVG_LBA 0x%08h, expected %0d reads of LBA 0x%012h, pending %0d",
                         stat, low, reads, lba[47:0], pending));
  endtask

  function automatic void avg_episode_close(input bit cut);
`ifndef KKP_TB_GATES
    if (!cut && obs_kind.size() != 0)
      avg_fail($sformatf("%0d decoder columns never compared, the model did not decode their sector",
                         obs_kind.size()));
`endif
    $display("[tb] soft averaging: %0d loads, %0d write-out re-reads, %0d extrinsic columns, %0d sweep columns compared, %0d sweeps whole",
             avg_loads, avg_chans, avg_exts, avg_sweep_cols, seen_sweeps);
    for (int c = 2; c < 10; c++)
      if (avg_comb_hist[c] != 0)
        $display("[tb] avg sectors released combining %0d reads: %0d", c, avg_comb_hist[c]);
  endfunction

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int avg_cases_missed();
    int errors;
    errors = 0;
    errors += need_one("an avg sector that combined the store", seen_avg_used, need_avg_used);
    errors += need_one("a keep sector added to the store", seen_updated, need_updated);
    errors += need_one("a keep sector that met a full store", seen_store_full, need_store_full);
    errors += need_one("a keep sector not kept, staging busy", seen_busy, need_busy);
    errors += need_one("a sweep with every column compared", seen_sweeps, need_sweeps);
    errors += need_one("a write event that emptied the store", seen_empty, need_empty);
    errors += need_one("a forced keep sector added to the store", seen_keep_forced,
                       need_keep_forced);
    errors += need_one("a keep sector swept without a decoder pass", seen_swept_nopass,
                       need_swept_nopass);
    errors += need_one("an extrinsic column of a combining pass compared", int'(seen_avg_ext),
                       need_avg_ext);
    errors += need_one($sformatf("a combining sector with %0d global iterations", need_avg_iters),
                       seen_avg_iters, need_avg_long);
    errors += need_one("AVG_CLR written with a sweep running", seen_clr_sweep, need_clr_sweep);
    errors += need_one("AVG_CLR written between passes of a combining sector", seen_clr_avg,
                       need_clr_avg);
    errors += need_one("AVG_STAT read with the clear pending", seen_clr_pend, need_clr_pend);
    errors += need_one("AVG_CLR written with a clear pending", seen_clr_merged, need_clr_merged);
    errors += need_one("a clk reset in mid-sweep", seen_rst_sweep, need_rst_sweep);
    errors += need_one("a clk reset in a combining pass", seen_rst_avg, need_rst_avg);
    errors += need_one("a combining pass started while a release was held", seen_stall_avg,
                       need_stall_avg);
    errors += need_one("a command word offered in the first cycle after a clk reset",
                       seen_cmd_first, need_cmd_first);
    errors += need_one("an aborted keep sector", seen_abort_keep, need_abort_keep);
    errors += need_one("an aborted avg sector", seen_abort_avg, need_abort_avg);
    if (need_comb_reads != 0) begin
      $display("[tb] case reached: store counts met by combining sectors, mask 0x%03h, the test needs 0x%03h",
               seen_comb_reads, need_comb_reads);
      if ((seen_comb_reads & need_comb_reads) != need_comb_reads) begin
        tb_fail($sformatf("combining sectors met store counts 0x%03h, the test needs 0x%03h",
                          seen_comb_reads, need_comb_reads));
        errors++;
      end
    end
    if (stall_sector >= 0 && !stall_done) begin
      tb_fail($sformatf("the release of read sector %0d was never held", stall_sector));
      errors++;
    end
    return errors;
  endfunction
