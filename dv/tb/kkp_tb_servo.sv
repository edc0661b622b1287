// ============================================================================
// kkp_tb_servo.sv : servo result timing, PES error and backpressure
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
    output reg         m_servo_tready
);

  import kkp_tb_pkg::*;

  import "DPI-C" function int kkp_model_servo_wedge(input chandle m, output int found,
                                                    output longint named_cycle,
                                                    output longint due_cycle, output int wedge,
                                                    output int track, output real pos);

  localparam int PES_ONE = 4096;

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

  kkp_rand rnd_servo;

  initial begin
    if (!$value$plusargs("bp_servo=%d", bp_servo)) bp_servo = 100;
    if (!$value$plusargs("pes_limit=%d", pes_limit)) pes_limit = 48;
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
    longint    first;  // port cycle the word was first offered
    longint    free;   // port cycle the port was free for it
    bit [63:0] data;
  } word_t;

  wedge_t  played   [$];
  word_t   offered  [$];
  int      episode_seen;
  longint  port_cycle;
  longint  free_since;
  bit      head_seen;
  bit      gate_before;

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

  // The formatter may hold every word until a given servo gate has passed,
  // and a further 400 cycles, so that a command finds two results held and is
  // taken after its wedge has passed
  bit     holding;
  longint hold_end;

  always @(posedge clk) begin
    holding = hold_gates != 0 && (gates < hold_gates || port_cycle < hold_end);
    m_servo_tready <= rnd_servo.chance(bp_servo) && !holding;
  end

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
    while (kkp_model_servo_wedge(model, found, named, due, wedge, track, pos) != 0) begin
      w.found = found != 0;
      w.named = port_cycle - (model_now - named);
      w.due   = port_cycle - (model_now - due);
      w.wedge = wedge;
      w.track = track;
      w.pos   = pos;
      played.push_back(w);
    end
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
      timing = $sformatf("PES latency %0d cycles", latency);
      if (latency > pes_limit && o.free <= w.due)
        servo_fail($sformatf("wedge %0d: word %0d cycles after the last burst sample (limit %0d)",
                             w.wedge, latency, pes_limit));
    end else begin
      timing = $sformatf("mark missing, %0d cycles after sample WE", latency);
    end

    // A word held behind an earlier one is late by that wait alone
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

  always @(negedge clk) begin
    longint model_now;
    // A wedge cut by a reset of clk never gives a word, and the next episode
    // has a fresh model
    if (episode != episode_seen || rst_n !== 1'b1) begin
      episode_seen = episode;
      played.delete();
      offered.delete();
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
    end
    port_cycle++;
    if (rst_n !== 1'b1) begin
      head_seen  = 1'b0;
      free_since = port_cycle;
    end else if (model != null) begin
      model_now = kkp_model_cycle(model);
      take_wedges(model_now);

      // The model starts every wedge at its gate, which holds while the
      // demodulator is ready there, so never with two results held
      if (servo_gate && !gate_before) begin
        if (first_gate < 0) first_gate = port_cycle;
        if (gates - taken >= 2 && late_min != 0) begin
          late++;
          servo_late_word[gates] = 1'b1;
          $display("[servo] servo gate %0d rose with %0d results not taken, its command cannot start there",
                   gates, gates - taken);
        end else if (gates - taken >= 2) begin
          servo_fail($sformatf("servo gate %0d rose with %0d results not taken, so the wedge start is open",
                               gates, gates - taken));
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

      if (m_servo_tvalid === 1'b1 && !head_seen) begin
        head_seen = 1'b1;
        offered.push_back('{first: port_cycle, free: free_since, data: m_servo_tdata});
      end
      if (m_servo_tvalid === 1'b1 && m_servo_tready) begin
        taken++;
        head_seen  = 1'b0;
        free_since = port_cycle + 1;
      end else if (m_servo_tvalid !== 1'b1) begin
        free_since = port_cycle + 1;
      end
      while (played.size() != 0 && offered.size() != 0) judge(played.pop_front(), offered.pop_front());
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
  // Summary, called before the closing line
  // ==========================================================================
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
    return errors;
  endfunction

endmodule
