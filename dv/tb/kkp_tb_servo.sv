// ============================================================================
// kkp_tb_servo.sv : servo words, framing, timing and backpressure
// ============================================================================

`timescale 1ps / 1ps

module kkp_tb_servo (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        servo_gate,
    input  wire        frag_gate,
    input  wire        s_cmd_tvalid,
    input  wire        s_cmd_tready,
    input  wire [63:0] s_cmd_tdata,
    input  wire        m_servo_tvalid,
    input  wire [63:0] m_servo_tdata,
    input  wire        m_servo_tlast,
    input  wire        pclk,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire        pready,
    input  wire        pslverr,
    output reg         m_servo_tready
);

  import kkp_tb_pkg::*;

`include "kkp_tb_servo_lat.svh"

  import "DPI-C" function int kkp_model_servo_wedge(input chandle m, output int found,
                                                    output longint named_cycle,
                                                    output longint due_cycle, output int wedge,
                                                    output int track, output real pos);

  localparam int        PES_ONE      = 4096;
  localparam bit [11:0] SV_RRO_ADDR  = 12'h090;
  localparam bit [31:0] SV_RRO_RESET = 32'h04B0_0C00;

  // ==========================================================================
  // Settings
  // ==========================================================================
  int  bp_servo;       // percent of cycles with m_servo_tready high
  int  pes_limit;      // cycles from the last burst sample to the word
  int  servo_min;      // words the case must produce
  real pes_error_max;  // largest PES error accepted, tracks, 0 for none
  int  rst_wedge;      // clk reset this many cycles into the first wedge
  int  take_limit;     // cycles a servo command may wait on s_cmd, 0 for none
  int  between_min;    // servo gates the case must place between fragments
  int  low_min;        // words with the low-confidence flag the case must give
  int  sure_min;       // words with the mark and a confident track ID
  int  missing_min;    // words with the mark missing
  int  hold_gates;     // m_servo_tready low until this many servo gates have risen
  int  late_min;       // servo gates that must find two results held
  int  seed;

  // RRO fields
  int  one_gap;        // one word at a time, then up to about this many cycles held
  int  rro_min [4];    // RRO words of each outcome the case must give
  int  rro_parity_min; // RRO words with each parity flag
  int  rro_low_min;    // RRO words with the low-confidence flag
  bit  rro_exact;      // decoded values must be the recorded ones
  bit  rro_extremes;   // the case records the extremes of the field length
  int  rro_after_min;  // decoded wedges right after a missing mark or a gate fall
  int  rro_full_min;   // servo gates with both words of the last wedge held
  int  rro_gap;        // gap of a wedge the clk reset must fall in, -1 for none
  int  rro_phases;     // SV_RRO writes must land in every phase of a wedge
  int  pes_only_min;   // wedges with the fields off and their word timed

  kkp_rand rnd_servo;

  initial begin
    if (!$value$plusargs("bp_servo=%d", bp_servo)) bp_servo = 100;
    if (!$value$plusargs("pes_limit=%d", pes_limit)) pes_limit = SV_LAT_LIMIT;
    if (!$value$plusargs("servo_min=%d", servo_min)) servo_min = 0;
    if (!$value$plusargs("pes_error=%f", pes_error_max)) pes_error_max = 0.0;
    if (!$value$plusargs("rst_clk_wedge=%d", rst_wedge)) rst_wedge = -1;
    if (!$value$plusargs("servo_take=%d", take_limit)) take_limit = 0;
    if (!$value$plusargs("servo_inside=%d", between_min)) between_min = 0;
    if (!$value$plusargs("servo_low=%d", low_min)) low_min = 0;
    if (!$value$plusargs("servo_sure=%d", sure_min)) sure_min = 0;
    if (!$value$plusargs("servo_missing=%d", missing_min)) missing_min = 0;
    if (!$value$plusargs("servo_hold=%d", hold_gates)) hold_gates = 0;
    if (!$value$plusargs("servo_late=%d", late_min)) late_min = 0;
    if (!$value$plusargs("tbseed=%d", seed)) seed = 1;
    if (!$value$plusargs("servo_one=%d", one_gap)) one_gap = 0;
    if (!$value$plusargs("rro_decoded=%d", rro_min[RRO_DECODED])) rro_min[RRO_DECODED] = 0;
    if (!$value$plusargs("rro_nomark=%d", rro_min[RRO_NO_MARK])) rro_min[RRO_NO_MARK] = 0;
    if (!$value$plusargs("rro_gate=%d", rro_min[RRO_GATE])) rro_min[RRO_GATE] = 0;
    if (!$value$plusargs("rro_missing=%d", rro_min[RRO_MISSING])) rro_min[RRO_MISSING] = 0;
    if (!$value$plusargs("rro_parity=%d", rro_parity_min)) rro_parity_min = 0;
    if (!$value$plusargs("rro_low=%d", rro_low_min)) rro_low_min = 0;
    if (!$value$plusargs("rro_after=%d", rro_after_min)) rro_after_min = 0;
    if (!$value$plusargs("rro_full=%d", rro_full_min)) rro_full_min = 0;
    if (!$value$plusargs("rro_gap=%d", rro_gap)) rro_gap = -1;
    if (!$value$plusargs("pes_only=%d", pes_only_min)) pes_only_min = 0;
    rro_exact    = $test$plusargs("rro_exact");
    rro_extremes = $test$plusargs("rro_extremes");
    rro_phases   = $test$plusargs("rro_phases");
    rnd_servo = new(seed * 11 + 4);
    m_servo_tready = 1'b1;
  end

  // ==========================================================================
  // Wedges played by the model and words seen at the port
  // ==========================================================================
  typedef struct {
    bit     found;
    longint named;    // port cycle of burst D's last sample, or of WE
    longint due;      // port cycle the word is due
    int     wedge;
    int     track;
    real    pos;
  } wedge_t;

  typedef struct {
    int     outcome;
    longint named;    // port cycle of the RRO word's named sample
    longint due;      // as the model puts it
    int     wedge;
    int     recorded;
    int     rro_read;
    int     rro_write;
  } rro_t;

  typedef struct {
    longint    first;  // port cycle the word was first offered
    longint    free;   // port cycle the port was free for it
    longint    after;  // cycle after its wedge's PES word was taken
    int        seq;    // wedge in the episode, from 0
    bit        enable; // its wedge's latched SV_RRO.ENABLE
    bit [63:0] data;
  } word_t;

  // A servo command from its acceptance to its last word. take is the port
  // cycle in which the demodulator took it, -1 before its gate.
  typedef struct {
    int     wedge;
    int     seq;
    longint take;
    bit     enable;
    int     words;
    int     seen;
  } frame_t;

  wedge_t  played      [$];
  rro_t    played_rro  [$];
  word_t   offered     [$];
  word_t   offered_rro [$];
  frame_t  frames      [$];
  int      episode_seen;
  longint  port_cycle;
  longint  free_since;
  bit      head_seen;
  bit      gate_before;
  bit      in_reset;

  // Figures of the whole run
  int      words;
  int      timed;
  int      latency_worst;
  int      errors;
  int      positioned;
  int      lost;
  int      low;
  int      sure;
  int      missing;
  real     error_worst;
  real     error_square;
  longint  first_gate;
  bit      reset_request;
  int      gates;
  int      taken;
  int      between;
  int      outside;
  int      take_wait;
  int      take_worst;
  bit      frag_seen;
  bit      frag_before;
  int      late;

  // Figures of the RRO words
  int      rro_words;
  int      rro_outcomes [4];
  int      rro_parity_read;
  int      rro_parity_write;
  int      rro_low;
  int      rro_after;
  int      rro_full;
  int      rro_gaps [3];
  int      first_after_reset;   // PES words first after a clk reset
  int      model_due_off;       // RRO words the model times otherwise than the table
  longint  pes_due [int];       // the model's PES due cycle by wedge number
  int      pes_rro_worst;       // PES latency with the fields on
  int      pes_rro_timed;
  int      pes_only;            // words timed with the fields off
  int      rro_worst [4];
  int      rro_timed [4];
  bit      read_min;
  bit      read_max;
  bit      write_min;
  bit      write_max;
  int      taken_count;            // wedges taken in the episode
  bit      after_odd;           // the last wedge had no mark or a gate fall
  bit      pes_first_due;       // a clk reset has passed and no word since

  longint  last_ready = -1;     // cycle the demodulator is ready after the last wedge
  longint  ready_margin = -1;   // fewest cycles from that ready cycle to a take
  int      model_seq;           // wedges the model has given in the episode
  longint  pes_taken;           // cycle the last PES word was taken
  bit      cmd_second_word;
  bit      traffic_seen;        // a command has been taken since power-up

  // Per wedge of the episode, for the phases of SV_RRO writes
  longint  seq_take      [int];
  bit      seq_enable    [int];
  longint  seq_burst     [int];
  longint  seq_pes_first [int];
  longint  seq_pes_taken [int];
  longint  seq_rro_first [int];

  // The formatter may hold every word until a given servo gate has passed,
  // and a further 400 cycles, so that a command finds two results held and is
  // taken after its wedge has passed
  bit     holding;
  longint hold_end;

  initial begin
    port_cycle    = 0;
    free_since    = 0;
    first_gate    = -1;
    latency_worst = -1;
  end

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic string signed_text(input real value);
    return $sformatf("%s%.4f", value < 0.0 ? "-" : "+", magnitude(value));
  endfunction

  function automatic void servo_fail(input string text);
    errors++;
    chk_errors++;
    $error("[servo] %s", text);
  endfunction

  // ==========================================================================
  // SV_RRO writes at the APB port
  // ==========================================================================
  // A write lands on the clk side somewhere between its setup phase and
  // pready, so each is kept as that span of port cycles. A command takes the
  // value of every write that ended before it and of none that started
  // after it.
  typedef struct {
    longint    start;
    longint    finish;
    bit [31:0] value;
    bit [31:0] prior;
    int        episode;
  } write_t;

  write_t    rro_writes [$];
  longint    write_start;
  bit [31:0] rro_value;

  always @(posedge pclk) begin
    if (psel === 1'b1 && penable !== 1'b1 && pwrite === 1'b1 && paddr == SV_RRO_ADDR)
      write_start = port_cycle;
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
        paddr == SV_RRO_ADDR && pslverr !== 1'b1) begin
      rro_writes.push_back('{start: write_start, finish: port_cycle + 1, value: pwdata,
                             prior: rro_value, episode: episode});
      rro_value = pwdata;
    end
  end

  function automatic bit latched_enable(input longint take, input int wedge);
    bit enable;
    enable = SV_RRO_RESET[0];
    foreach (rro_writes[k]) begin
      if (rro_writes[k].episode != episode) continue;
      if (rro_writes[k].finish < take) enable = rro_writes[k].value[0];
      else if (rro_writes[k].start <= take && rro_writes[k].value[0] != rro_writes[k].prior[0])
        servo_fail($sformatf("SV_RRO write in port cycles %0d to %0d meets the take of wedge %0d in cycle %0d, so its enable is open",
                             rro_writes[k].start, rro_writes[k].finish, wedge, take));
    end
    return enable;
  endfunction

  // ==========================================================================
  // Consumer
  // ==========================================================================
  // With servo_one set the consumer takes one word and then holds the next
  // for a random time, but never holds a wedge's words once a newer wedge
  // has been taken, so that every gate finds at most one earlier wedge with
  // words held.
  int one_wait;

  function automatic bit older_held();
    int held;
    held = 0;
    foreach (frames[k]) if (frames[k].take >= 0 && frames[k].seen < frames[k].words) held++;
    return held >= 2 || (held == 1 && frames.size() != 0 && frames[0].take >= 0 &&
                         frames.size() > 1 && frames[1].take >= 0);
  endfunction

  always @(posedge clk) begin
    holding = hold_gates != 0 && (gates < hold_gates || port_cycle < hold_end);
    if (one_gap > 0) begin
      if (m_servo_tvalid === 1'b1 && m_servo_tready)
        one_wait = older_held() ? 1 : one_gap / 2 + rnd_servo.below(one_gap);
      else if (one_wait > 0) one_wait--;
      if (older_held() && one_wait > 1) one_wait = 1;
      m_servo_tready <= one_wait == 0;
    end else begin
      m_servo_tready <= rnd_servo.chance(bp_servo) && !holding;
    end
  end

  // ==========================================================================
  // Model wedges
  // ==========================================================================
  // Takes the model's wedges as they finish, with the model cycle of each
  // mapped to the port cycle, which is one to one while the model steps.
  function automatic void take_wedges(input longint model_now);
    int     found;
    longint named;
    longint due;
    int     wedge;
    int     track;
    real    pos;
    wedge_t w;
    int     outcome;
    int     recorded;
    int     rro_read;
    int     rro_write;
    wedge_t fresh [$];
    rro_t   r;
    rro_t   fresh_rro [$];
    while (kkp_model_servo_wedge(model, found, named, due, wedge, track, pos) != 0) begin
      w.found = found != 0;
      w.named = port_cycle - (model_now - named);
      w.due   = port_cycle - (model_now - due);
      w.wedge = wedge;
      w.track = track;
      w.pos   = pos;
      played.push_back(w);
      fresh.push_back(w);
      pes_due[wedge] = w.due;
    end
    while (kkp_model_servo_rro(model, outcome, named, due, wedge, recorded, rro_read, rro_write) != 0) begin
      r = '{outcome: outcome, named: port_cycle - (model_now - named),
            due: port_cycle - (model_now - due), wedge: wedge, recorded: recorded,
            rro_read: rro_read, rro_write: rro_write};
      played_rro.push_back(r);
      fresh_rro.push_back(r);
    end

    // The demodulator's ready cycle after each wedge, from its named samples
    foreach (fresh[k]) begin
      r = '{outcome: RRO_MISSING, named: 0, due: 0, wedge: 0, recorded: 0, rro_read: 0,
            rro_write: 0};
      foreach (fresh_rro[j]) if (fresh_rro[j].wedge == fresh[k].wedge) r = fresh_rro[j];
      last_ready = ready_after(fresh[k], seq_enable.exists(model_seq) && seq_enable[model_seq], r);
      model_seq++;
    end
  endfunction

  // Cycle in which the demodulator is ready again after a wedge, from its
  // named samples
  function automatic longint ready_after(input wedge_t w, input bit enable, input rro_t r);
    longint ready;
    ready = w.named + (w.found ? SV_RDY_AFTER_PES : SV_RDY_AFTER_WE);
    if (enable && r.outcome != RRO_MISSING && r.named + SV_RDY_AFTER_RRO > ready)
      ready = r.named + SV_RDY_AFTER_RRO;
    return ready;
  endfunction

  function automatic void judge(input wedge_t w, input word_t o);
    int     latency;
    int     track;
    int     pes_code;
    real    pes;
    real    truth;
    real    error;
    string  timing;
    track    = int'(o.data[47:32]);
    pes_code = $signed(o.data[31:16]);
    pes      = real'(pes_code) / real'(PES_ONE);
    truth    = real'(w.track) + w.pos - real'(track);
    error    = pes - truth;
    words++;
    latency = int'(o.first - w.named);
    if (o.seq >= 0) seq_burst[o.seq] = w.named;

    // A command taken late starts its wedge when it is taken, so the model's
    // timing and position do not apply. Its word carries the command's wedge,
    // and a missing mark leaves track, PES and confidence zero.
    if (servo_late_word.exists(words - 1)) begin
      if (o.data[0] && o.data[47:8] != 40'h0)
        servo_fail($sformatf("wedge %0d taken late: mark missing, but track, PES or confidence not zero (%h)",
                             w.wedge, o.data));
      $display("[servo] wedge %0d taken late: word %h, %0d cycles after its gate's named sample",
               w.wedge, o.data, latency);
      return;
    end
    if (w.found) begin
      timed++;
      if (latency > latency_worst && o.free <= w.due) latency_worst = latency;
      if (o.enable && o.free <= w.due) begin
        pes_rro_timed++;
        if (latency > pes_rro_worst) pes_rro_worst = latency;
      end
      if (!o.enable && o.free <= w.due && o.first == w.due) pes_only++;
      timing = $sformatf("PES latency %0d cycles", latency);
      if (latency > pes_limit && o.free <= w.due)
        servo_fail($sformatf("wedge %0d: word %0d cycles after the last burst sample (limit %0d)",
                             w.wedge, latency, pes_limit));
    end else begin
      timing = $sformatf("mark missing, %0d cycles after sample WE", latency);
    end

    // A word held behind an earlier one is late by that wait alone. The
    // model's due cycle is checked against the latency table.
    if (w.due != w.named + (w.found ? SV_LAT_PES_FOUND : SV_LAT_PES_MISSING))
      servo_fail($sformatf("wedge %0d: the model puts the word %0d cycles after its named sample, the table %0d",
                           w.wedge, w.due - w.named, w.found ? SV_LAT_PES_FOUND : SV_LAT_PES_MISSING));
    if (o.free <= w.due && o.first != w.due)
      servo_fail($sformatf("wedge %0d: word offered %0d cycles after its named sample, due after %0d",
                           w.wedge, latency, int'(w.due - w.named)));
    else if (o.first < w.due)
      servo_fail($sformatf("wedge %0d: word offered %0d cycles before it was due", w.wedge,
                           int'(w.due - o.first)));
    if (o.data[0]) missing++;
    else if (o.data[1]) low++;
    else sure++;

    // A track ID away from the recorded track and its neighbours gives no
    // position error
    if (!o.data[0] && magnitude(truth) > 1.0) begin
      lost++;
    end else if (!o.data[0]) begin
      positioned++;
      if (magnitude(error) > error_worst) error_worst = magnitude(error);
      error_square += error * error;
      if (pes_error_max > 0.0 && magnitude(error) > pes_error_max)
        servo_fail($sformatf("wedge %0d: PES error %.4f track, limit %.4f", w.wedge, error,
                             pes_error_max));
    end
    if (o.data[0])
      $display("[servo] wedge %0d: recorded track %0d, flags 0x%02h, %s", w.wedge, w.track,
               o.data[7:0], timing);
    else
      $display("[servo] wedge %0d: track %0d (recorded %0d), pes %s (true %s, error %s), confidence %0d, flags 0x%02h, %s",
               w.wedge, track, w.track, signed_text(pes), signed_text(truth), signed_text(error),
               o.data[15:8], o.data[7:0], timing);
  endfunction

  // The RRO word against its outcome's named sample and the latency table.
  // It follows its PES word by at least a cycle.
  function automatic void judge_rro(input rro_t r, input word_t o);
    longint due;
    longint table_due;
    int     latency;
    string  kind;
    logic signed [15:0] read_value;
    logic signed [15:0] write_value;
    rro_words++;
    rro_outcomes[r.outcome]++;
    read_value  = o.data[47:32];
    write_value = o.data[31:16];
    seq_rro_first[o.seq] = o.first;
    case (r.outcome)
      RRO_DECODED: begin
        due  = r.named + SV_LAT_RRO_FIELD;
        kind = "field decoded";
      end
      RRO_NO_MARK: begin
        due  = r.named + SV_LAT_RRO_NOCROSS;
        kind = "no RRO crossing";
      end
      RRO_GATE: begin
        due  = r.named + SV_LAT_RRO_GATE;
        kind = "gate fall";
      end
      default: begin
        due  = o.after;
        kind = "servo mark missing";
      end
    endcase
    latency = int'(o.first - r.named);

    // The model times the word behind a PES word taken when it was offered
    if (pes_due.exists(r.wedge)) begin
      table_due = r.outcome == RRO_MISSING || due <= pes_due[r.wedge] ? pes_due[r.wedge] + 1 : due;
      if (r.due != table_due && model_due_off++ == 0)
        $display("[servo] note: wedge %0d: the model puts the RRO word (%s) in cycle %0d, the latency table in %0d",
                 r.wedge, kind, r.due, table_due);
    end
    if (due < o.after) due = o.after;
    if (o.free <= due && o.first != due)
      servo_fail($sformatf("wedge %0d: RRO word (%s) offered %0d cycles after its named sample, due after %0d",
                           r.wedge, kind, latency, int'(due - r.named)));
    else if (o.first < due)
      servo_fail($sformatf("wedge %0d: RRO word offered %0d cycles before it was due", r.wedge,
                           int'(due - o.first)));
    if (r.outcome != RRO_MISSING && o.free <= due && due > o.after) begin
      rro_timed[r.outcome]++;
      if (latency > rro_worst[r.outcome]) rro_worst[r.outcome] = latency;
      if (latency > SV_LAT_LIMIT)
        servo_fail($sformatf("wedge %0d: RRO word %0d cycles after its named sample (limit %0d)",
                             r.wedge, latency, SV_LAT_LIMIT));
    end
    if (r.outcome == RRO_DECODED) begin
      if (o.data[2]) rro_parity_read++;
      if (o.data[3]) rro_parity_write++;
      if (o.data[1]) rro_low++;
      if (after_odd) rro_after++;
      if (rro_exact && (read_value != r.rro_read || write_value != r.rro_write ||
                        o.data[2] !== ((r.recorded & RRO_REC_PAR_RD) != 0) ||
                        o.data[3] !== ((r.recorded & RRO_REC_PAR_WR) != 0)))
        servo_fail($sformatf("wedge %0d: RRO word %h, recorded values %0d and %0d with flags 0x%0h",
                             r.wedge, o.data, r.rro_read, r.rro_write, r.recorded));
      if (read_value == -16'sd2048) read_min = 1'b1;
      if (read_value == 16'sd2047) read_max = 1'b1;
      if (write_value == -16'sd2048) write_min = 1'b1;
      if (write_value == 16'sd2047) write_max = 1'b1;
    end
    after_odd = r.outcome == RRO_MISSING || r.outcome == RRO_GATE;
    $display("[servo] wedge %0d: RRO word %h, %s, %0d cycles after its named sample%s", r.wedge,
             o.data, kind, latency, r.outcome == RRO_MISSING ? " (after its PES word)" : "");
  endfunction

  // ==========================================================================
  // Framing
  // ==========================================================================
  // Every word carries its type in bit 7, and tlast marks the last word of
  // the wedge, by the enable the command latched. A wedge may end without
  // tlast only across a reset of clk, and the first word after one is a PES
  // word.
  function automatic void frame_word(input bit [63:0] data, input bit last);
    int index;
    if (pes_first_due) begin
      if (data[7] !== 1'b0) servo_fail($sformatf("first word after the clk reset is an RRO word: %h", data));
      else first_after_reset++;
      pes_first_due = 1'b0;
    end
    if (frames.size() == 0 || frames[0].take < 0) begin
      servo_fail($sformatf("servo word %h with no servo command taken", data));
      return;
    end
    index = frames[0].seen;
    if (data[7] !== (index == 1))
      servo_fail($sformatf("wedge %0d word %0d of %0d: type bit %b (%h)", frames[0].wedge, index,
                           frames[0].words, data[7], data));
    if (last !== (index == frames[0].words - 1))
      servo_fail($sformatf("wedge %0d word %0d of %0d: tlast %b", frames[0].wedge, index,
                           frames[0].words, last));
    if (data[63:48] != 16'(frames[0].wedge))
      servo_fail($sformatf("word %h of wedge %0d, the command order gives wedge %0d", data,
                           data[63:48], frames[0].wedge));
    if (!data[7] && data[6:2] != 5'h0) servo_fail($sformatf("PES word %h: bits 6:2 not zero", data));
    if (data[7] && data[6:4] != 3'h0) servo_fail($sformatf("RRO word %h: bits 6:4 not zero", data));
    frames[0].seen++;
    if (frames[0].seen >= frames[0].words) void'(frames.pop_front());
  endfunction

  // A clk reset: the gap of the newest wedge that it falls in, 0 before the
  // PES word, 1 between the words, 2 after the RRO word
  int last_done_words;

  function automatic void reset_gap();
    int gap;
    gap = -1;
    foreach (frames[k]) begin
      if (frames[k].take >= 0 && frames[k].enable && frames[k].seen == 0) gap = 0;
      if (frames[k].take >= 0 && frames[k].enable && frames[k].seen == 1) gap = 1;
    end
    if (gap < 0 && last_done_words == 2 && (frames.size() == 0 || frames[0].take < 0)) gap = 2;
    if (gap >= 0) rro_gaps[gap]++;
    $display("[servo] clk reset in port cycle %0d: gap %0d of the newest wedge", port_cycle, gap);
  endfunction

  // ==========================================================================
  // Port
  // ==========================================================================
  always @(negedge clk) begin
    longint model_now;
    int     held;
    int     index;
    if (rst_n !== 1'b1 && !in_reset && traffic_seen) begin
      reset_gap();
      pes_first_due = 1'b1;
    end
    in_reset = rst_n !== 1'b1;

    // A wedge cut by a reset of clk never gives a word, and the next episode
    // has a fresh model
    if (episode != episode_seen || rst_n !== 1'b1) begin
      episode_seen = episode;
      played.delete();
      played_rro.delete();
      offered.delete();
      offered_rro.delete();
      frames.delete();
      servo_late_word.delete();
      head_seen     = 1'b0;
      gate_before   = 1'b0;
      first_gate    = -1;
      gates         = 0;
      taken         = 0;
      outside       = 0;
      frag_seen     = 1'b0;
      take_wait     = 0;
      reset_request = 1'b0;
      taken_count      = 0;
      after_odd     = 1'b0;
      last_done_words = 0;
      rro_value     = SV_RRO_RESET;
      last_ready    = -1;
      model_seq     = 0;
      cmd_second_word = 1'b0;
      seq_take.delete();
      pes_due.delete();
      seq_enable.delete();
      seq_burst.delete();
      seq_pes_first.delete();
      seq_pes_taken.delete();
      seq_rro_first.delete();
    end
    port_cycle++;
    if (rst_n !== 1'b1) begin
      head_seen  = 1'b0;
      free_since = port_cycle;
    end else if (model != null) begin
      model_now = kkp_model_cycle(model);
      take_wedges(model_now);

      // Servo commands in order, each waiting for its gate
      if (s_cmd_tvalid === 1'b1 && s_cmd_tready === 1'b1) traffic_seen = 1'b1;
      if (s_cmd_tvalid === 1'b1 && s_cmd_tready === 1'b1 && s_cmd_tdata[63:60] == 4'h3 &&
          !cmd_second_word)
        frames.push_back('{wedge: int'(s_cmd_tdata[59:44]), seq: -1, take: -1, enable: 1'b0,
                           words: 1, seen: 0});
      if (s_cmd_tvalid === 1'b1 && s_cmd_tready === 1'b1)
        cmd_second_word = !cmd_second_word && (s_cmd_tdata[63:60] == 4'h1 ||
                                               s_cmd_tdata[63:60] == 4'h2);

      // The model starts every wedge at its gate, which holds while the
      // demodulator is ready there: no earlier wedge's samples are being
      // taken, the ready cycle after the last wedge has come, and at most
      // one earlier wedge holds words
      if (servo_gate && !gate_before) begin
        if (first_gate < 0) first_gate = port_cycle;
        held  = 0;
        index = -1;
        foreach (frames[k]) begin
          if (frames[k].take >= 0 && frames[k].seen < frames[k].words) held++;
          if (frames[k].take < 0 && index < 0) index = k;
        end
        if (held >= 2 && late_min != 0) begin
          late++;
          servo_late_word[gates] = 1'b1;
          $display("[servo] servo gate %0d rose with %0d wedges holding words, its command cannot start there",
                   gates, held);
        end else if (held >= 2) begin
          servo_fail($sformatf("servo gate %0d rose with %0d wedges holding words, so the wedge start is open",
                               gates, held));
        end
        if (index >= 0 && last_ready >= 0 &&
            (ready_margin < 0 || port_cycle + 1 - last_ready < ready_margin))
          ready_margin = port_cycle + 1 - last_ready;
        if (index >= 0 && last_ready >= 0 && port_cycle + 1 < last_ready)
          servo_fail($sformatf("servo gate %0d: its command is offered in port cycle %0d, the demodulator is ready from %0d",
                               gates, port_cycle + 1, last_ready));

        // The wedge before holds both its words: four words then wait or
        // are reserved in the queue
        if (held == 1 && frames[0].take >= 0 && frames[0].words == 2 && frames[0].seen == 0)
          foreach (played_rro[k])
            if (played_rro[k].wedge == frames[0].wedge &&
                played_rro[k].named + SV_LAT_RRO_FIELD < port_cycle) begin
              rro_full++;
              $display("[servo] servo gate %0d rose with both words of wedge %0d held", gates,
                       frames[0].wedge);
            end
        if (index >= 0) begin
          frames[index].take   = port_cycle + 1;
          frames[index].enable = latched_enable(port_cycle + 1, frames[index].wedge);
          frames[index].words  = frames[index].enable ? 2 : 1;
          frames[index].seq    = taken_count;
          seq_take[taken_count]   = port_cycle + 1;
          seq_enable[taken_count] = frames[index].enable;
          taken_count++;
        end
        gates++;
        if (gates == hold_gates) hold_end = port_cycle + 400;
        outside++;
      end
      gate_before = servo_gate;

      // Servo gates between two read or write fragments
      if (frag_gate && !frag_before) begin
        between += frag_seen ? outside : 0;
        outside   = 0;
        frag_seen = 1'b1;
      end
      frag_before = frag_gate;

      // Servo commands are taken at once within the queue limits
      if (s_cmd_tvalid === 1'b1 && s_cmd_tdata[63:60] == 4'h3) begin
        take_wait++;
        if (s_cmd_tready === 1'b1) begin
          if (take_wait > take_worst) take_worst = take_wait;
          if (take_limit > 0 && take_wait > take_limit)
            servo_fail($sformatf("servo command of wedge %0d waited %0d cycles on s_cmd (limit %0d)",
                                 s_cmd_tdata[59:44], take_wait, take_limit));
          take_wait = 0;
        end
      end
      if (rst_wedge >= 0 && first_gate >= 0 && port_cycle - first_gate >= rst_wedge)
        reset_request = 1'b1;

      // Words offered and taken
      if (m_servo_tvalid === 1'b1 && !head_seen) begin
        head_seen = 1'b1;
        if (frames.size() != 0 && frames[0].take >= 0) begin
          if (m_servo_tdata[7]) begin
            offered_rro.push_back('{first: port_cycle, free: free_since, after: pes_taken + 1,
                                    seq: frames[0].seq, enable: 1'b1, data: m_servo_tdata});
            seq_rro_first[frames[0].seq] = port_cycle;
          end else begin
            offered.push_back('{first: port_cycle, free: free_since, after: 0,
                                seq: frames[0].seq, enable: frames[0].enable,
                                data: m_servo_tdata});
            seq_pes_first[frames[0].seq] = port_cycle;
          end
        end
      end
      if (m_servo_tvalid === 1'b1 && m_servo_tready) begin
        taken++;
        head_seen  = 1'b0;
        free_since = port_cycle + 1;
        if (!m_servo_tdata[7]) begin
          pes_taken = port_cycle;
          if (frames.size() != 0 && frames[0].take >= 0) seq_pes_taken[frames[0].seq] = port_cycle;
        end
        if (frames.size() != 0 && frames[0].seen + 1 == frames[0].words)
          last_done_words = frames[0].words;
        frame_word(m_servo_tdata, m_servo_tlast);
      end else if (m_servo_tvalid !== 1'b1) begin
        free_since = port_cycle + 1;
      end
      while (played.size() != 0 && offered.size() != 0) judge(played.pop_front(), offered.pop_front());
      while (played_rro.size() != 0 && offered_rro.size() != 0)
        judge_rro(played_rro.pop_front(), offered_rro.pop_front());
    end
  end

  // ==========================================================================
  // Reset between burst D and the word
  // ==========================================================================
  // The model gives a wedge only at the end of its play, which in the small
  // build comes after the word is due. At a clk reset the model is therefore
  // stepped on alone, its samples going nowhere, until it gives the wedge that
  // the reset cut. The model has stepped once since the last port count, so
  // its cycles map to port cycles one lower. burst_cut() then tells whether
  // the reset fell after that wedge's burst D and before its word was due.
  int burst_cuts;

  function automatic bit burst_cut(input int accepted);
    bit [127:0] adc;
    int         gate_word;
    longint     model_now;
    bit         cut;
    model_now = kkp_model_cycle(model) - 1;
    for (int step = 0; step < 1000 && gates > words + offered.size() + played.size(); step++) begin
      void'(kkp_model_step(model, accepted, adc, gate_word));
      take_wedges(model_now);
      model_now++;
    end
    cut = 1'b0;
    foreach (played[k]) begin
      $display("[servo] clk reset %0d cycles after the first gate: wedge %0d with burst D at %0d and its word due at %0d",
               int'(port_cycle - first_gate), played[k].wedge, int'(played[k].named - first_gate),
               int'(played[k].due - first_gate));
      if (played[k].found && played[k].named < port_cycle && port_cycle < played[k].due &&
          !cut) begin
        burst_cuts++;
        cut = 1'b1;
      end
    end
    return cut;
  endfunction

  // ==========================================================================
  // Phases of the SV_RRO writes
  // ==========================================================================
  // Each write is placed against the wedge whose take or words it lies
  // among: 0 before the take, 1 in the PES part (to burst D), 2 in the RRO
  // field before the PES word, 3 after the PES word and before the RRO word
  // (or the next take, with the fields off). ENABLE writes are counted by the
  // value written, BITS writes on enabled wedges.
  int enable_phase [2] [4];

  // Samples from burst D's end to the end of a nominal RRO field of 12 bits,
  // which bound phase 3 of a wedge with the fields off
  localparam int RRO_SPAN = 496;
  int bits_phase   [4];

  function automatic int write_phase(input write_t w, output int seq);
    longint next_take;
    seq = -1;
    foreach (seq_take[k]) begin
      next_take = seq_take.exists(k + 1) ? seq_take[k + 1] : 64'h7FFF_FFFF_FFFF_FFFF;
      if (!seq_pes_taken.exists(k) || !seq_burst.exists(k)) continue;
      seq = k;
      if (w.finish < seq_take[k] && (k == 0 || !seq_pes_taken.exists(k - 1) ||
                                     w.start > seq_pes_taken[k - 1] + 1 &&
                                     (!seq_rro_first.exists(k - 1) || w.start > seq_rro_first[k - 1])))
        return 0;
      if (w.start > seq_take[k] && w.finish <= seq_burst[k]) return 1;
      if (w.start > seq_burst[k] && w.finish < seq_pes_first[k]) return 2;
      if (w.start > seq_pes_taken[k] && seq_enable[k] && seq_rro_first.exists(k) &&
          w.finish < seq_rro_first[k])
        return 3;
      if (w.start > seq_pes_taken[k] && !seq_enable[k] &&
          w.finish < seq_burst[k] + RRO_SPAN / tb_lanes + SV_LAT_RRO_FIELD)
        return 3;
    end
    seq = -1;
    return -1;
  endfunction

  function automatic int phases_missed();
    int phase;
    int seq;
    int missed;
    missed = 0;
    foreach (rro_writes[k]) begin
      if (rro_writes[k].episode != episode) continue;
      phase = write_phase(rro_writes[k], seq);
      if (rro_phases)
        $display("[servo] SV_RRO write 0x%08h (was 0x%08h) in port cycles %0d to %0d: phase %0d of wedge %0d",
                 rro_writes[k].value, rro_writes[k].prior, rro_writes[k].start,
                 rro_writes[k].finish, phase, seq);
      if (phase < 0) continue;
      if (rro_writes[k].value[0] != rro_writes[k].prior[0])
        enable_phase[rro_writes[k].value[0]][phase]++;
      if (rro_writes[k].value[12:8] != rro_writes[k].prior[12:8] && seq_enable[seq])
        bits_phase[phase]++;
    end
    if (!rro_phases) return 0;
    foreach (seq_take[k])
      $display("[servo] wedge %0d of the episode: taken %0d, burst D %0d, PES word %0d to %0d, RRO word %0d, enable %0d",
               k, seq_take[k], seq_burst.exists(k) ? seq_burst[k] : -1,
               seq_pes_first.exists(k) ? seq_pes_first[k] : -1,
               seq_pes_taken.exists(k) ? seq_pes_taken[k] : -1,
               seq_rro_first.exists(k) ? seq_rro_first[k] : -1, seq_enable[k]);
    for (int p = 0; p < 4; p++) begin
      $display("[servo] case reached: phase %0d: ENABLE cleared %0d times, set %0d times, BITS changed on an enabled wedge %0d times",
               p, enable_phase[0][p], enable_phase[1][p], bits_phase[p]);
      if (enable_phase[1][p] == 0 || enable_phase[0][p] == 0 || bits_phase[p] == 0) begin
        servo_fail($sformatf("phase %0d of a wedge was not reached by every kind of SV_RRO write", p));
        missed++;
      end
    end
    return missed;
  endfunction

  // ==========================================================================
  // Summary, called before the closing line
  // ==========================================================================
  function automatic void need(input string what, input int seen, input int count);
    if (count == 0) return;
    $display("[servo] case reached: %s %0d times, the test needs %0d", what, seen, count);
    if (seen < count) servo_fail($sformatf("%s reached %0d times, the test needs %0d", what, seen, count));
  endfunction

  function automatic int report();
    if (words != 0 || servo_min != 0)
      $display("[servo] %0d words, %0d timed, worst PES latency %0d cycles (limit %0d)", words, timed,
               latency_worst, pes_limit);
    if (positioned != 0)
      $display("[servo] PES error over %0d wedges: worst %.4f track, rms %.4f track", positioned,
               error_worst, $sqrt(error_square / positioned));
    if (words != 0)
      $display("[servo] %0d confident, %0d low confidence, %0d mark missing, %0d track IDs off by more than one track",
               sure, low, missing, lost);
    if (low < low_min)
      servo_fail($sformatf("%0d low-confidence words, the case needs %0d", low, low_min));
    if (sure < sure_min)
      servo_fail($sformatf("%0d confident words, the case needs %0d", sure, sure_min));
    if (missing < missing_min)
      servo_fail($sformatf("%0d mark-missing words, the case needs %0d", missing, missing_min));
    if (take_worst != 0)
      $display("[servo] servo commands waited at most %0d cycles on s_cmd", take_worst);
    if (between_min != 0 || between != 0)
      $display("[servo] %0d servo gates between read or write fragments", between);
    if (between < between_min)
      servo_fail($sformatf("%0d servo gates between read or write fragments, the case needs %0d", between,
                           between_min));
    if (late_min != 0)
      $display("[servo] %0d servo gates found two results held (the case needs %0d)", late, late_min);
    if (late < late_min)
      servo_fail($sformatf("%0d servo gates found two results held, the case needs %0d", late, late_min));
    if (words < servo_min) servo_fail($sformatf("%0d servo words judged, the case needs %0d", words,
                                                servo_min));
    if (frames.size() != 0 && frames[0].take >= 0)
      servo_fail($sformatf("wedge %0d ended with %0d of its %0d words", frames[0].wedge,
                           frames[0].seen, frames[0].words));

    // RRO words
    if (rro_words != 0) begin
      $display("[servo] %0d RRO words: %0d decoded, %0d without an RRO crossing, %0d after a gate fall, %0d after a missing servo mark",
               rro_words, rro_outcomes[RRO_DECODED], rro_outcomes[RRO_NO_MARK],
               rro_outcomes[RRO_GATE], rro_outcomes[RRO_MISSING]);
      $display("[servo] PES latency with the fields on: worst %0d cycles over %0d words (table %0d, limit %0d)",
               pes_rro_worst, pes_rro_timed, SV_LAT_PES_FOUND, SV_LAT_LIMIT);
      $display("[servo] RRO word latency from the field's last sample: worst %0d cycles over %0d words (table %0d, limit %0d)",
               rro_worst[RRO_DECODED], rro_timed[RRO_DECODED], SV_LAT_RRO_FIELD, SV_LAT_LIMIT);
      if (rro_timed[RRO_NO_MARK] + rro_timed[RRO_GATE] != 0)
        $display("[servo] RRO word latency from sample p + RE: worst %0d over %0d words (table %0d), from the gate's fall: worst %0d over %0d words (table %0d)",
                 rro_worst[RRO_NO_MARK], rro_timed[RRO_NO_MARK], SV_LAT_RRO_NOCROSS,
                 rro_worst[RRO_GATE], rro_timed[RRO_GATE], SV_LAT_RRO_GATE);
      $display("[servo] RRO flags: %0d read parity, %0d write parity, %0d low confidence",
               rro_parity_read, rro_parity_write, rro_low);
      if (ready_margin >= 0)
        $display("[servo] closest wedge start %0d cycles after the demodulator was ready again",
                 ready_margin);
      if (model_due_off != 0)
        $display("[servo] note: %0d RRO words timed otherwise by the model than by the latency table, which is checked",
                 model_due_off);
    end
    need("an RRO word with the values decided", rro_outcomes[RRO_DECODED], rro_min[RRO_DECODED]);
    need("an RRO word without an RRO crossing", rro_outcomes[RRO_NO_MARK], rro_min[RRO_NO_MARK]);
    need("an RRO word after a gate fall", rro_outcomes[RRO_GATE], rro_min[RRO_GATE]);
    need("an RRO word after a missing servo mark", rro_outcomes[RRO_MISSING], rro_min[RRO_MISSING]);
    need("a read value parity error", rro_parity_read, rro_parity_min);
    need("a write value parity error", rro_parity_write, rro_parity_min);
    need("an RRO word with the low-confidence flag", rro_low, rro_low_min);
    need("a decoded RRO word right after a missing mark or a gate fall", rro_after, rro_after_min);
    need("a servo gate with both words of the wedge before held", rro_full, rro_full_min);
    need("a PES word with the fields off, timed", pes_only, pes_only_min);
    if (rro_gap >= 0)
      $display("[servo] clk resets by gap of the newest wedge: %0d before the PES word, %0d between the words, %0d after the RRO word",
               rro_gaps[0], rro_gaps[1], rro_gaps[2]);
    if (rro_gap >= 0) begin
      need($sformatf("a clk reset in gap %0d of a wedge with the fields on", rro_gap),
           rro_gaps[rro_gap], 1);
      need("a PES word first after the clk reset", first_after_reset, 1);
    end
    if (rro_extremes && !(read_min && read_max && write_min && write_max))
      servo_fail($sformatf("extreme values decided: read %0d and %0d, write %0d and %0d",
                           read_min, read_max, write_min, write_max));
    void'(phases_missed());
    return errors;
  endfunction

endmodule
