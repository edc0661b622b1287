// ============================================================================
// kkp_tb_pkg.sv : reference model imports, CRC and scoreboard
// ============================================================================

`timescale 1ps / 1ps

package kkp_tb_pkg;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function chandle kkp_model_new(input int readers, input int lanes, input int slots);
  import "DPI-C" function void kkp_model_free(input chandle m);
  import "DPI-C" function int kkp_model_line(input chandle m, input string line);
  import "DPI-C" function string kkp_model_error(input chandle m);
  import "DPI-C" function int kkp_model_next(input chandle m, output int kind, output longint a,
                                             output longint b);
  import "DPI-C" function int kkp_model_wdata(input chandle m, output longint beat, output int last);
  import "DPI-C" function int kkp_model_step(input chandle m, input int accepted,
                                             output bit [127:0] adc, output int gates);
  import "DPI-C" function longint kkp_model_cycle(input chandle m);
  import "DPI-C" function int kkp_model_exp_stat(input chandle m, output longint word,
                                                 output longint mask);
  import "DPI-C" function int kkp_model_exp_rdata(input chandle m, output longint beat,
                                                  output int last, output int known);
  import "DPI-C" function int kkp_model_exp_nrz(input chandle m, output int data, output int pcomp);
  import "DPI-C" function int kkp_model_exp_nrz_frag(input chandle m, output int frag, output int cut);
  import "DPI-C" function void kkp_model_nrz_seen(input chandle m, input int frag, input int data,
                                                  input int pcomp);
  import "DPI-C" function longint kkp_model_medium_reads(input chandle m);
  import "DPI-C" function longint kkp_model_played(input chandle m);
  import "DPI-C" function void kkp_model_stat_mark(input chandle m, input int kind);
  import "DPI-C" function int kkp_model_wdata_held(input chandle m);
  import "DPI-C" function int kkp_model_exp_servo(input chandle m, output longint word,
                                                  output longint mask);
  import "DPI-C" function int kkp_model_exp_servo_last(input chandle m, output longint word,
                                                       output longint mask, output int last);
  import "DPI-C" function int kkp_model_servo_rro(input chandle m, output int outcome,
                                                  output longint named_cycle,
                                                  output longint due_cycle, output int wedge,
                                                  output int recorded, output int rro_read,
                                                  output int rro_write);
  import "DPI-C" function int kkp_model_exp_stream(input chandle m, input int stream,
                                                   output bit [2047:0] rec);
  import "DPI-C" function int kkp_model_exp_read_info(input chandle m, output longint sector,
                                                      output int budget, output int passes);
  import "DPI-C" function int kkp_model_exp_choose(input chandle m, input int count,
                                                   input int forced);
  import "DPI-C" function int kkp_model_overrun(input chandle m, input longint sector);
  import "DPI-C" function int kkp_model_it_info(input chandle m, input longint sector,
                                                output int passes, output int frags);
  import "DPI-C" function int kkp_model_it_llr(input chandle m, input longint sector, input int pass,
                                               input int frag, input int start,
                                               output bit [63:0] rec);

  import "DPI-C" function int kkp_model_avg_info(input chandle m, input longint sector,
                                                 output int keep, output int avg,
                                                 output longint lba);
  import "DPI-C" function int kkp_model_avg_kept(input chandle m, input longint sector,
                                                 input int kept);
  import "DPI-C" function int kkp_model_avg_final(input chandle m, input longint sector,
                                                  input int count, input int forced);
  import "DPI-C" function int kkp_model_avg_start(input chandle m, input longint sector);
  import "DPI-C" function int kkp_model_avg_sweep(input chandle m, input longint lba);
  import "DPI-C" function int kkp_model_avg_clear(input chandle m, input int writes);
  import "DPI-C" function int kkp_model_avg_state(input chandle m, output int reads,
                                                  output longint lba, output int pending);
  import "DPI-C" function int kkp_model_avg_store_col(input chandle m, input int column,
                                                      output bit [3455:0] data);
  import "DPI-C" function int kkp_model_avg_sector(input chandle m, input longint sector,
                                                   output int used, output int reads,
                                                   output int shift);
  import "DPI-C" function int kkp_model_avg_load(input chandle m, input longint sector,
                                                 input int pass, input int column,
                                                 output bit [2303:0] data);
  import "DPI-C" function int kkp_model_avg_chan(input chandle m, input longint sector,
                                                 input int pass, input int column,
                                                 output bit [2303:0] data);
  import "DPI-C" function int kkp_model_avg_ext(input chandle m, input longint sector,
                                                input int pass, input int column,
                                                output bit [2303:0] data);
  import "DPI-C" function int kkp_model_exp_tuser(input chandle m, output int tuser);

  localparam int ACT_APB_WRITE = 1;
  localparam int ACT_APB_READ  = 2;
  localparam int ACT_APB_PEEK  = 3;
  localparam int ACT_CMD       = 4;
  localparam int ACT_DRAIN     = 5;
  localparam int ACT_WAIT_PLAYED = 6;
  localparam int ACT_WAIT_CYCLES = 7;
  localparam int ACT_STAT_SNAP   = 8;
  localparam int ACT_STAT_CLEAR  = 9;

  localparam int GATE_RD       = 1;
  localparam int GATE_WR       = 2;
  localparam int GATE_SERVO    = 4;
  localparam int GATE_NRZ      = 8;

  localparam int RRO_DECODED   = 0;
  localparam int RRO_NO_MARK   = 1;
  localparam int RRO_GATE      = 2;
  localparam int RRO_MISSING   = 3;

  localparam int RRO_REC_FIELDS = 1;
  localparam int RRO_REC_ERASED = 2;
  localparam int RRO_REC_PAR_RD = 4;
  localparam int RRO_REC_PAR_WR = 8;

  localparam int STREAM_FE     = 0;
  localparam int STREAM_BD     = 1;
  localparam int STREAM_EQ     = 2;
  localparam int STREAM_LD     = 3;
  localparam int STREAM_PK     = 4;
  localparam int STREAM_SM     = 5;
  localparam int STREAM_SD     = 6;
  localparam int STREAMS       = 7;

  // Model of the running episode. A reset of clk starts a new episode with a
  // fresh model, so monitors always ask this handle.
  chandle model;
  int     episode;

  // Failures of the bound checkers, so the closing line can count them
  int     chk_errors;

  // User data as the write path takes it, by LBA, from a second model fed
  // the case's reads as writes. It never passes through the read chain, so
  // the CRC and write-back checks do not rest on the model's read prediction.
  bit [63:0] written_data [bit [31:0]][$];
  bit [31:0] written_crc  [bit [31:0]];

  // Stream monitor bookkeeping, read by the final report
  longint stream_records [STREAMS];
  longint stream_errors  [STREAMS];
  longint stream_pending [STREAMS];  // records of the block still unmatched
  bit     stream_absent  [STREAMS];
  longint stream_first   [STREAMS];  // first mismatching record and its cycle
  longint stream_first_t [STREAMS];
  longint stream_last    [STREAMS];
  longint stream_skipped [STREAMS];  // records of discarded fragments
  bit     stream_seen    [STREAMS];

  // Read fragments in gate order, set where the command is illegal. The read
  // path carries such a fragment and the sector buffer discards its samples.
  // The model predicts the records of some of these fragments and not of
  // others, so by default they are compared like any other, and a count
  // mismatch shows. +skip_discard leaves them out of every stream.
  bit     frag_discard [$];

  function automatic bit frag_skip(input int index);
    if (!$test$plusargs("skip_discard")) return 1'b0;
    return index >= 0 && index < frag_discard.size() && frag_discard[index];
  endfunction

  // Global iterations. Sectors are the model's capture sectors, the legal
  // read sectors of an episode in command order. The scoreboard marks a
  // sector released when its status word is taken, and the iterative
  // detector's monitor counts the passes it has matched.
  bit     it_released [longint];
  int     it_next_pass [longint];
  int     it_next_frag [longint];
  longint it_low;
  longint it_frags_matched;
  longint it_frags_cut;
  longint it_errors;
  longint it_frags_needed;   // fragments of the iterative passes the status words report
  int     it_passes_hist [16];   // reported global iterations per read sector
  longint it_forced;

  bit     it_mon_present;

  // Servo words, by their order in the episode, whose command the
  // demodulator took late. Only their wedge field is predicted.
  bit     servo_late_word [longint];

  // The iterative soft-detector instance, by its name in kkp_top
  function automatic bit is_iterative_path(input string path);
    for (int i = 0; i + 9 <= path.len(); i++)
      if (path.substr(i, i + 8) == "u_sdet_it") return 1'b1;
    return 1'b0;
  endfunction

  function automatic void it_clear();
    it_released.delete();
    it_next_pass.delete();
    it_next_frag.delete();
    it_low = 0;
  endfunction

  // Build of the running testbench, for monitors bound inside the units
  int     tb_readers = 2;
  int     tb_lanes   = 8;

  // Front-end records are popped once and read by both readers' monitors
  bit [2047:0] fe_recs [$];
  longint      fe_base;
  longint      fe_next [2];
  bit          fe_model_aligned;

  function automatic int fe_record(input int reader, output bit [2047:0] rec);
    bit [2047:0] fresh;
    int          rc;
    longint      low;
    rec = '0;
    while (fe_base + fe_recs.size() <= fe_next[reader]) begin
      rc = kkp_model_exp_stream(model, STREAM_FE, fresh);
      if (rc <= 0) return rc;
      if (!fe_model_aligned) begin
        if (!fresh[1+tb_readers*tb_lanes*11]) continue;
        fe_model_aligned = 1'b1;
      end
      fe_recs.push_back(fresh);
    end
    rec = fe_recs[fe_next[reader]-fe_base];
    fe_next[reader]++;
    low = fe_next[0];
    if (tb_readers > 1 && fe_next[1] < low) low = fe_next[1];
    while (fe_recs.size() != 0 && fe_base < low) begin
      void'(fe_recs.pop_front());
      fe_base++;
    end
    return 1;
  endfunction

  function automatic void fe_flush();
    fe_recs.delete();
    fe_model_aligned = 1'b0;
    fe_base    = 0;
    fe_next[0] = 0;
    fe_next[1] = 0;
  endfunction

  // Lanes at or above a partial group's count carry no baud, so they are
  // cleared on both sides before a record is compared. Field positions follow
  // the signal order of the Kokopu-RDC Microarchitecture, section 2.
  function automatic bit [2047:0] lane_mask(input int stream, input bit [2047:0] rec);
    bit [2047:0] r;
    int          lanes;
    int          readers;
    int          count;
    r       = rec;
    lanes   = tb_lanes;
    readers = tb_readers;
    case (stream)
      STREAM_BD, STREAM_EQ, STREAM_LD: count = int'(rec[3:0]);
      STREAM_PK, STREAM_SD:            count = int'(rec[4:1]);
      default:                         return r;
    endcase
    if (count > lanes) count = lanes;
    for (int l = count; l < lanes; l++) begin
      case (stream)
        STREAM_BD: begin
          for (int k = 0; k < readers; k++)
            for (int b = 0; b < 10; b++) r[4+(k*lanes+l)*10+b] = 1'b0;
          r[4+readers*lanes*10+l] = 1'b0;
        end
        STREAM_EQ: begin
          for (int b = 0; b < 8; b++) r[4+l*8+b] = 1'b0;
          r[4+lanes*8+l] = 1'b0;
        end
        STREAM_LD: begin
          for (int b = 0; b < 8; b++) r[4+l*8+b] = 1'b0;
          r[4+lanes*8+l] = 1'b0;
          for (int b = 0; b < 8; b++) r[4+lanes*9+l*8+b] = 1'b0;
          for (int b = 0; b < 48; b++) r[4+lanes*17+l*48+b] = 1'b0;
          r[4+lanes*65+l] = 1'b0;
        end
        STREAM_PK: begin
          for (int b = 0; b < 8; b++) r[5+l*8+b] = 1'b0;
          r[5+lanes*8+l] = 1'b0;
          r[5+lanes*9+l] = 1'b0;
        end
        default: begin
          for (int b = 0; b < 6; b++) r[5+l*6+b] = 1'b0;
        end
      endcase
    end
    return r;
  endfunction

  function automatic void stream_mismatch(input int stream, input longint record);
    if (stream_errors[stream] == 0) begin
      stream_first[stream]   = record;
      stream_first_t[stream] = $time;
    end
    stream_last[stream] = record;
    stream_errors[stream]++;
  endfunction

  function automatic string stream_name(input int stream);
    case (stream)
      STREAM_FE: return "fe";
      STREAM_BD: return "bd";
      STREAM_EQ: return "eq";
      STREAM_LD: return "ld";
      STREAM_PK: return "pk";
      STREAM_SM: return "sm";
      default:   return "sd";
    endcase
  endfunction

  localparam int KKP_F_FORCED_BIT  = 2;
  localparam int KKP_F_OVERRUN_BIT = 3;
  localparam int KKP_F_SYNCFAIL_BIT = 4;
  localparam int KKP_F_ILLEGAL_BIT = 6;
  localparam int KKP_F_ABORTED_BIT = 7;
  localparam int KKP_BEATS_N       = 512;

  // ==========================================================================
  // Random source
  // ==========================================================================
  // Backpressure and gaps come from a fixed-seed xorshift, so a test draws the
  // same sequence in every simulator.
  class kkp_rand;
    bit [31:0] state;

    function new(input int seed);
      state = 32'h9E37_79B9 ^ seed;
      if (state == 0) state = 32'h1;
    endfunction

    function bit [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int below(input int limit);
      if (limit <= 1) return 0;
      return int'(next() % limit);
    endfunction

    function bit chance(input int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Command and status fields
  // ==========================================================================
  function automatic int cmd_op(input bit [63:0] word);
    return int'(word[63:60]);
  endfunction

  function automatic int cmd_words(input bit [63:0] first);
    return (first[63:60] == 4'h1 || first[63:60] == 4'h2) ? 2 : 1;
  endfunction

  function automatic int cmd_count(input bit [63:0] first);
    return int'(first[53:45]);
  endfunction

  function automatic string stat_text(input bit [63:0] word);
    return $sformatf("kind=%0d ok=%0d flags=0x%03h iter=%0d unsat=%0d lba=%0d", word[63:60],
                     word[59], word[57:48], word[47:44], word[43:32], word[31:0]);
  endfunction

  function automatic string tuser_text(input bit [7:0] tuser);
    return $sformatf("reads=%0d%s%s%s%s", tuser[3:0], tuser[4] ? " used" : "",
                     tuser[5] ? " updated" : "", tuser[6] ? " full" : "", tuser[7] ? " busy" : "");
  endfunction

  // ==========================================================================
  // CRC-32 of a sector's user data
  // ==========================================================================
  // Written from the sector layout of the Kokopu-RDC Interface Specification,
  // section 5.2, and shared by the scoreboard and the bound checker. It never
  // calls the reference model.
  function automatic bit [31:0] crc_beat(input bit [31:0] crc, input bit [63:0] beat);
    bit [31:0] r;
    bit        feedback;
    r = crc;
    for (int i = 0; i < 64; i++) begin
      feedback = r[31] ^ beat[i];
      r        = {r[30:0], 1'b0};
      if (feedback) r = r ^ 32'h04C1_1DB7;
    end
    return r;
  endfunction

  function automatic bit [31:0] crc_seed(input bit [31:0] lba);
    return ~lba;
  endfunction

  // ==========================================================================
  // Test case file
  // ==========================================================================
  function automatic string trim(input string line);
    int first;
    int last;
    first = 0;
    last  = line.len() - 1;
    while (first <= last && (line[first] == " " || line[first] == "\t")) first++;
    while (last >= first && (line[last] == " " || line[last] == "\t" || line[last] == 8'd10 ||
                             line[last] == 8'd13))
      last--;
    if (last < first) return "";
    return line.substr(first, last);
  endfunction


  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  class kkp_scoreboard;
    string     name;
    int        errors;
    longint    stat_seen;
    longint    beats_seen;
    longint    servo_seen;
    longint    nrz_seen;
    longint    sectors_ok;
    longint    sectors_failed;
    longint    crc_checked;

    // Observed words that arrived before the model queued their expectation
    bit [71:0] pend_stat  [$];  // {tuser, word}
    bit [64:0] pend_rdata [$];
    bit [64:0] pend_servo [$];  // {tlast, word}
    bit [55:0] pend_nrz   [$];  // {write fragment, pcomp, data}

    // Sector being received, with CRCs of its data and of the model's
    int        sect_beats;
    int        sect_errors;
    bit [31:0] sect_crc;
    bit [31:0] sect_crc_exp;
    bit [31:0] rd_lbas    [$];
    bit [31:0] done_crc   [$];
    bit [31:0] done_crc_exp [$];
    bit        done_known   [$];
    bit        sect_known;
    bit [31:0] sect_lba;
    longint    data_unpredicted;
    longint    stat_unpredicted;
    longint    tuser_seen;
    longint    tuser_errors;

    // Received data against the written data, per completed sector
    bit        writeback;
    int        done_wbits   [$];
    bit        done_wknown  [$];
    int        sect_wbits;
    longint    wb_sectors;
    longint    wb_bits;

    function new(input string name);
      this.name = name;
      errors    = 0;
    endfunction

    function void fail(input string text);
      errors++;
      $error("[%s] %s", name, text);
    endfunction

    // Read LBAs of this episode in command order, for the CRC seed
    function void expect_read(input bit [31:0] lba, input int count);
      for (int k = 0; k < count; k++) rd_lbas.push_back(lba + k);
    endfunction

    // Write data taken by the block, filed by LBA for the read-back CRC
    // ------------------------------------------------------------------------
    // m_rdata
    // ------------------------------------------------------------------------
    function void got_rdata(input bit [63:0] beat, input bit last);
      pend_rdata.push_back({last, beat});
      beats_seen++;
    endfunction

    // Beats wait until their sector's status word gives the global
    // iterations to compare against, so one call takes one sector
    function void match_rdata();
      longint    exp_beat;
      int        exp_last;
      int        exp_known;
      bit [64:0] got;
      bit [31:0] lba;
      while (pend_rdata.size() != 0) begin
        if (kkp_model_exp_rdata(model, exp_beat, exp_last, exp_known) == 0) return;
        got = pend_rdata.pop_front();
        if (sect_beats == 0) begin
          if (rd_lbas.size() <= done_crc.size())
            fail($sformatf("m_rdata sector %0d has no read command", done_crc.size()));
          lba          = rd_lbas.size() > done_crc.size() ? rd_lbas[done_crc.size()] : 32'h0;
          sect_crc     = crc_seed(lba);
          sect_crc_exp = crc_seed(lba);
          sect_errors  = 0;
          sect_known   = 1'b1;
          sect_wbits   = 0;
          sect_lba     = lba;
        end
        if (exp_known == 0) begin
          sect_known = 1'b0;
          exp_beat   = got[63:0];
        end
        if (got[63:0] !== exp_beat[63:0] || got[64] !== exp_last[0]) begin
          if (sect_errors < 4)
            fail($sformatf("m_rdata sector %0d beat %0d: expected %h last=%0d, seen %h last=%0d",
                           done_crc.size(), sect_beats, exp_beat, exp_last, got[63:0], got[64]));
          sect_errors++;
        end
        if (written_data.exists(sect_lba) && sect_beats < written_data[sect_lba].size())
          sect_wbits += $countones(got[63:0] ^ written_data[sect_lba][sect_beats]);
        sect_crc     = crc_beat(sect_crc, got[63:0]);
        sect_crc_exp = crc_beat(sect_crc_exp, exp_beat);
        sect_beats++;
        if (got[64]) begin
          if (sect_errors > 4)
            fail($sformatf("m_rdata sector %0d: %0d beats differ in all", done_crc.size(),
                           sect_errors));
          if (!sect_known) data_unpredicted++;
          done_crc.push_back(sect_crc);
          done_crc_exp.push_back(sect_crc_exp);
          done_known.push_back(sect_known);
          done_wbits.push_back(sect_wbits);
          done_wknown.push_back(written_data.exists(sect_lba));
          sect_beats = 0;
          return;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // m_stat
    // ------------------------------------------------------------------------
    int read_stat_index;

    function void got_stat(input bit [63:0] word, input bit [7:0] tuser);
      pend_stat.push_back({tuser, word});
      stat_seen++;
      match_stat();
    endfunction

    function void match_stat();
      longint    exp_word;
      longint    exp_mask;
      bit [63:0] got;
      bit [7:0]  got_user;
      int        exp_user;
      longint    sector;
      int        budget;
      int        passes;
      int        rc;
      while (pend_stat.size() != 0) begin
        got = pend_stat[0][63:0];
        if (got[63:60] == 4'h1) begin
          if (kkp_model_exp_read_info(model, sector, budget, passes) == 0) return;
          rc = kkp_model_exp_choose(model, int'(got[47:44]), int'(got[48+KKP_F_FORCED_BIT]));
          if (rc < 0)
            fail($sformatf("LBA %0d reports %0d global iterations%s, the model's unforced run ends after %0d (budget %0d)",
                           got[31:0], got[47:44], got[48+KKP_F_FORCED_BIT] ? " with the forced flag" : "",
                           passes, budget));
          check_iter_rules(got, sector, budget, passes);
          match_rdata();
        end
        if (kkp_model_exp_tuser(model, exp_user) == 0) return;
        if (kkp_model_exp_stat(model, exp_word, exp_mask) == 0) return;
        {got_user, got} = pend_stat.pop_front();
        tuser_seen++;
        if (got_user !== exp_user[7:0]) begin
          tuser_errors++;
          fail($sformatf("m_stat_tuser of LBA %0d: expected 0x%02h (%s), seen 0x%02h (%s)",
                         got[31:0], exp_user[7:0], tuser_text(exp_user[7:0]), got_user,
                         tuser_text(got_user)));
        end
        if (exp_mask != -1) stat_unpredicted++;
        if ((got & exp_mask) !== (exp_word & exp_mask)) begin
          fail($sformatf("m_stat word %0d: expected %s (mask %h), seen %s",
                         stat_seen - 1 - pend_stat.size(), stat_text(exp_word), exp_mask,
                         stat_text(got)));
        end
        check_stat_rules(got);
      end
    endfunction

    // Global iterations against the model's unforced run: the budget is used
    // unless the sector converged earlier, and fewer passes come only with
    // the forced flag
    function void check_iter_rules(input bit [63:0] word, input longint sector, input int budget,
                                   input int passes);
      int count;
      bit forced;
      int passes_it;
      int frags;
      count  = int'(word[47:44]);
      forced = word[48+KKP_F_FORCED_BIT];
      it_passes_hist[count]++;
      if (forced) it_forced++;
      if (sector >= 0) it_released[sector] = 1'b1;
      if (passes == 0) begin
        if (forced || count != 0)
          fail($sformatf("LBA %0d has no decoder pass in the model, but reports %0d iterations, forced %0d",
                         word[31:0], count, forced));
        return;
      end
      if (count > 1 && kkp_model_it_info(model, sector, passes_it, frags) == 1)
        it_frags_needed += longint'(count - 1) * frags;
      if (count > budget)
        fail($sformatf("LBA %0d used %0d global iterations of a budget of %0d", word[31:0], count,
                       budget));
      if (!forced && count != passes)
        fail($sformatf("LBA %0d released after %0d global iterations without the forced flag, the unforced run %s after %0d",
                       word[31:0], count, passes < budget ? "converges" : "uses its budget", passes));
      if (forced && count >= passes)
        fail($sformatf("LBA %0d forced after %0d global iterations, but the unforced run ends after %0d",
                       word[31:0], count, passes));
    endfunction

    // Rules that hold whatever the schedule was
    function void check_stat_rules(input bit [63:0] word);
      bit [31:0] lba;
      if (word[63:60] == 4'h1) begin
        if (word[59]) sectors_ok++;
        else sectors_failed++;
        if (!word[59]) $display("[%s] failed sector: %s", name, stat_text(word));
        if (read_stat_index >= done_crc.size()) begin
          fail($sformatf("read status for LBA %0d before its last data beat", word[31:0]));
        end else begin
          lba = rd_lbas[read_stat_index];
          if (word[31:0] !== lba)
            fail($sformatf("read status LBA %0d, command order gives %0d", word[31:0], lba));
          if (word[59]) begin
            crc_checked++;
            if (done_known[read_stat_index] &&
                done_crc[read_stat_index] !== done_crc_exp[read_stat_index])
              fail($sformatf("LBA %0d reported ok, CRC of its data %h, of the model's data %h",
                             lba, done_crc[read_stat_index], done_crc_exp[read_stat_index]));
            if (!written_crc.exists(lba))
              fail($sformatf("LBA %0d reported ok, but its written data is not known", lba));
            else if (done_crc[read_stat_index] !== written_crc[lba])
              fail($sformatf("LBA %0d reported ok, CRC of its data %h, of the written data %h",
                             lba, done_crc[read_stat_index], written_crc[lba]));
          end
          // High SNR: every legal sector comes back good with every bit
          if (writeback && !word[48+KKP_F_ILLEGAL_BIT] && !word[48+KKP_F_ABORTED_BIT]) begin
            wb_sectors++;
            wb_bits += done_wbits[read_stat_index];
            if (!word[59] || !done_wknown[read_stat_index] || done_wbits[read_stat_index] != 0)
              fail($sformatf("LBA %0d written and read back at high SNR: ok=%0d, %0d of %0d bits differ%s",
                             lba, word[59], done_wbits[read_stat_index], KKP_BEATS_N * 64,
                             done_wknown[read_stat_index] ? "" : ", written data not known"));
          end
        end
        read_stat_index++;
        if (word[59] && word[47:44] == 4'd0)
          fail($sformatf("LBA %0d ok with no global iteration", word[31:0]));
        if (word[59] && word[57:48] & 10'h0F8)
          fail($sformatf("LBA %0d ok with failure flags 0x%03h", word[31:0], word[57:48]));
        if (!word[59] && word[47:44] != 4'd0 && word[43:32] == 12'd0 && !word[48+5])
          fail($sformatf("LBA %0d failed after decoding with no unsatisfied check and no miscorrection flag",
                         word[31:0]));
        if (!word[59] && word[57:48] & 10'h0D8 && word[47:44] != 4'd0)
          fail($sformatf("LBA %0d failed without decoding but reports %0d iterations",
                         word[31:0], word[47:44]));
      end else if (word[63:60] != 4'h2) begin
        fail($sformatf("m_stat word of unknown kind %0d", word[63:60]));
      end
    endfunction

    // ------------------------------------------------------------------------
    // m_servo and m_nrz
    // ------------------------------------------------------------------------
    function void got_servo(input bit [63:0] word, input bit last);
      pend_servo.push_back({last, word});
      servo_seen++;
      match_servo();
    endfunction

    function void match_servo();
      longint    exp_word;
      longint    exp_mask;
      int        exp_last;
      bit [64:0] got;
      while (pend_servo.size() != 0) begin
        if (kkp_model_exp_servo_last(model, exp_word, exp_mask, exp_last) == 0) return;
        got = pend_servo.pop_front();
        if (servo_late_word.exists(servo_seen - 1 - pend_servo.size()))
          exp_mask = exp_mask & 64'hFFFF_0000_0000_0000;
        if ((got[63:0] & exp_mask) !== (exp_word & exp_mask) || got[64] !== exp_last[0])
          fail($sformatf("m_servo: expected %h mask %h tlast %0d, seen %h tlast %0d", exp_word,
                         exp_mask, exp_last, got[63:0], got[64]));
      end
    endfunction

    // Each word carries the write fragment it was taken in, so a fragment
    // that faulted may end early without shifting the words after it
    longint    nrz_cut_words;
    int        nrz_short_frag;

    function void got_nrz(input int frag, input bit [7:0] data, input bit [15:0] pcomp);
      pend_nrz.push_back({32'(frag), pcomp, data});
      nrz_seen++;
      match_nrz();
    endfunction

    function void match_nrz();
      int        exp_data;
      int        exp_pcomp;
      int        exp_frag;
      int        exp_cut;
      bit [55:0] got;
      nrz_short_frag = -1;
      while (pend_nrz.size() != 0) begin
        if (kkp_model_exp_nrz_frag(model, exp_frag, exp_cut) == 0) return;
        got = pend_nrz[0];
        if (exp_frag < int'(got[55:24])) begin
          void'(kkp_model_exp_nrz(model, exp_data, exp_pcomp));
          if (exp_cut) nrz_cut_words++;
          else if (exp_frag != nrz_short_frag) begin
            fail($sformatf("m_nrz write fragment %0d ended early, before a word of fragment %0d",
                           exp_frag, got[55:24]));
            nrz_short_frag = exp_frag;
          end
          continue;
        end
        got = pend_nrz.pop_front();
        if (exp_frag > int'(got[55:24])) begin
          fail($sformatf("m_nrz word %0d in write fragment %0d, where the model expects no more words",
                         nrz_seen - 1 - pend_nrz.size(), got[55:24]));
          continue;
        end
        void'(kkp_model_exp_nrz(model, exp_data, exp_pcomp));
        if (got[7:0] !== exp_data[7:0] || got[23:8] !== exp_pcomp[15:0])
          fail($sformatf("m_nrz word %0d (write fragment %0d): expected %02h/%04h, seen %02h/%04h",
                         nrz_seen - 1 - pend_nrz.size(), got[55:24], exp_data[7:0],
                         exp_pcomp[15:0], got[7:0], got[23:8]));
      end
    endfunction

    function void match_all();
      match_stat();
      match_servo();
      match_nrz();
    endfunction

    function bit idle();
      return pend_stat.size() == 0 && pend_rdata.size() == 0 && pend_servo.size() == 0 &&
             pend_nrz.size() == 0;
    endfunction

    // ------------------------------------------------------------------------
    // End of an episode
    // ------------------------------------------------------------------------
    // Anything the block sent that the model never predicted, and anything the
    // model predicted that never came, is an error. A cut episode (reset of
    // clk) only checks what came.
    function void close(input bit cut);
      longint word;
      longint mask;
      int     last;
      int     data;
      int     pcomp;
      int     missing;
      match_all();
      if (pend_stat.size() != 0) fail($sformatf("%0d m_stat words not predicted", pend_stat.size()));
      // Beats of a sector whose status word a reset of clk cut off cannot
      // be compared, because the model fixes a sector's beats by its status
      if (pend_rdata.size() != 0 && cut && pend_stat.size() == 0)
        $display("[%s] %0d m_rdata beats of a sector cut by the reset, not compared", name,
                 pend_rdata.size());
      else if (pend_rdata.size() != 0)
        fail($sformatf("%0d m_rdata beats not predicted", pend_rdata.size()));
      if (pend_servo.size() != 0)
        fail($sformatf("%0d m_servo words not predicted", pend_servo.size()));
      if (pend_nrz.size() != 0) fail($sformatf("%0d m_nrz words not predicted", pend_nrz.size()));
      if (cut) return;
      missing = 0;
      while (kkp_model_exp_stat(model, word, mask) != 0) begin
        if (missing < 8) fail($sformatf("m_stat word never came: %s", stat_text(word)));
        missing++;
      end
      missing = 0;
      while (kkp_model_exp_rdata(model, word, last, data) != 0) missing++;
      if (missing != 0) fail($sformatf("%0d predicted m_rdata beats never came", missing));
      missing = 0;
      while (kkp_model_exp_servo(model, word, mask) != 0) missing++;
      if (missing != 0) fail($sformatf("%0d predicted m_servo words never came", missing));
      missing = 0;
      while (kkp_model_exp_nrz_frag(model, data, pcomp) != 0) begin
        if (pcomp != 0) nrz_cut_words++;
        else missing++;
        void'(kkp_model_exp_nrz(model, data, pcomp));
      end
      if (missing != 0) fail($sformatf("%0d predicted m_nrz words never came", missing));
    endfunction

    // A sector the model does not fully predict has not been compared, so
    // it fails the test rather than passing unchecked
    function void report();
      $display("[%s] status %0d (ok %0d, failed %0d), beats %0d, servo %0d, nrz %0d, ok CRCs %0d, errors %0d",
               name, stat_seen, sectors_ok, sectors_failed, beats_seen, servo_seen, nrz_seen,
               crc_checked, errors);
      $display("[%s] m_stat_tuser: %0d compared with the model, %0d mismatches", name, tuser_seen,
               tuser_errors);
      if (nrz_cut_words != 0)
        $display("[%s] %0d NRZ words of faulted write fragments not driven", name, nrz_cut_words);
      if (writeback)
        $display("[%s] write-back: %0d legal sectors compared with the written data, %0d bits differ",
                 name, wb_sectors, wb_bits);
      if (stat_unpredicted != 0)
        fail($sformatf("%0d status words only partly predicted by the model, not fully compared",
                       stat_unpredicted));
      if (data_unpredicted != 0)
        fail($sformatf("%0d read sectors with data not predicted by the model, not compared",
                       data_unpredicted));
    endfunction
  endclass

endpackage
