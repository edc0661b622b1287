// ============================================================================
// tb_kkp_servo.sv : servo demodulator testbench against the C reference
// ============================================================================

module tb_kkp_servo_core #(
    parameter int LANES = 8
);

  // ---------------------------------------------------------------------------
  // Generator and reference
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle sv_gen_new(input int seed);
  import "DPI-C" function int sv_gen_rand(
    input chandle h,
    input int range
  );
  import "DPI-C" function int sv_gen_wedge(
    input chandle h,
    input int lead,
    input int pre_symbols,
    input int pattern,
    input int mark,
    input int gray_bits,
    input int boff,
    input int blen,
    input int bsp,
    input int period,
    input int track,
    input real offset,
    input real amp,
    input real gray_scale,
    input real sigma,
    input real dc,
    input real phase,
    input real pw50
  );
  import "DPI-C" function int sv_gen_sample(
    input chandle h,
    input int n
  );
  import "DPI-C" function chandle sv_ref_new(input int lanes);
  import "DPI-C" function void sv_ref_log(
    input chandle h,
    input longint cycle,
    input int lane,
    input int value
  );
  import "DPI-C" function int sv_ref_predict(
    input chandle h,
    input longint first,
    input int sam,
    input int win,
    input int fmt,
    input int burst,
    input int wedge
  );
  import "DPI-C" function int sv_gen_clean_peak(
    input chandle h,
    input int pattern,
    input int ws,
    input int we
  );
  import "DPI-C" function int sv_gen_window_peak(
    input chandle h,
    input int pattern,
    input int thr,
    input int ws,
    input int we
  );
  import "DPI-C" function int sv_gen_first_peak(
    input chandle h,
    input int pattern,
    input int thr,
    input int ws,
    input int we
  );
  import "DPI-C" function longint sv_ref_word(input chandle h);
  import "DPI-C" function int sv_ref_named(input chandle h);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int LAT_FOUND = 33;
  localparam int LAT_MISSING = 26;
  localparam int LEAD = 32;
  localparam int PRE_SYMBOLS = 36;
  localparam logic [15:0] PATTERN = 16'h46F8;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic [LANES*8-1:0] adc_smp0 = '0;
  logic               cmd_vld = 1'b0;
  wire                cmd_rdy;
  logic [       15:0] cmd_wedge = '0;
  logic [       31:0] cfg_sv_sam;
  logic [       31:0] cfg_sv_win;
  logic [       31:0] cfg_sv_fmt;
  logic [       31:0] cfg_sv_burst;
  wire                m_servo_tvalid;
  logic               m_servo_tready = 1'b1;
  wire  [       63:0] m_servo_tdata;

  kkp_servo #(
      .LANES(LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_smp0        (adc_smp0),
      .ctl_sv_cmd_vld  (cmd_vld),
      .ctl_sv_cmd_rdy  (cmd_rdy),
      .ctl_sv_cmd_wedge(cmd_wedge),
      .ctl_sv_level    (1'b1),
      .cfg_sv_sam      (cfg_sv_sam),
      .cfg_sv_win      (cfg_sv_win),
      .cfg_sv_fmt      (cfg_sv_fmt),
      .cfg_sv_burst    (cfg_sv_burst),
      .cfg_sv_rro      (32'd0),
      .cfg_sv_rwin     (32'd0),
      .cfg_sv_rmark    (32'd0),
      .m_servo_tvalid  (m_servo_tvalid),
      .m_servo_tready  (m_servo_tready),
      .m_servo_tdata   (m_servo_tdata),
      .m_servo_tlast   ()
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Wedge settings
  // ---------------------------------------------------------------------------
  typedef enum int {
    SC_NOMINAL,
    SC_MISSING,
    SC_LOWCONF,
    SC_FORMAT,
    SC_LATE,
    SC_RESET,
    SC_HELD,
    SC_LOWSNR,
    SC_COUNT
  } scenario_e;

  typedef struct {
    int gray_bits;
    int period;
    int blen;
    int bsp;
    int boff;
    int gain;
    int conf_thr;
    int ws;
    int we;
    int thr;
  } format_t;

  function automatic format_t nominal_format();
    format_t f;
    f.gray_bits = 16;
    f.period    = 16;
    f.blen      = 64;
    f.bsp       = 80;
    f.boff      = 273;
    f.gain      = 16;
    f.conf_thr  = 4;
    f.ws        = 383;
    f.we        = 511;
    f.thr       = 2400;
    return f;
  endfunction

  function automatic void set_registers(input format_t f);
    int period_code;
    period_code  = (f.period == 8) ? 0 : (f.period == 16) ? 1 : 2;
    cfg_sv_sam   = {f.thr[15:0], PATTERN};
    cfg_sv_win   = {4'd0, f.we[11:0], 4'd0, f.ws[11:0]};
    cfg_sv_fmt   = {f.gain[7:0], f.conf_thr[7:0], 6'd0, period_code[1:0], 3'd0, f.gray_bits[4:0]};
    cfg_sv_burst = {3'd0, f.bsp[8:0], f.blen[7:0], f.boff[11:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Sample drive and log
  // ---------------------------------------------------------------------------
  chandle gen;
  chandle ref_model;
  longint cycle = 0;
  longint gen_origin = -100000;

  // Samples of cycle c are driven after edge c - 1 and sampled at edge c
  always @(negedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      int value;
      value = sv_gen_sample(gen, int'((cycle + 1 - gen_origin) * LANES + lane));
      adc_smp0[lane*8+:8] <= value[7:0];
      sv_ref_log(ref_model, cycle + 1, lane, value);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Expected words
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      first;
    logic [31:0] sam,      win, fmt, burst;
    int          wedge;
    int          scenario;
    int          track;
    real         offset;
    bit          ready;
    longint      word;
    longint      due;
  } expect_t;

  int      cur_scenario = SC_NOMINAL;
  int      cur_track = 0;
  real     cur_offset = 0.0;
  int      wedge_no = 0;

  expect_t expq                      [       $];
  int      errors = 0;
  int      checks = 0;
  int      latency_checks = 0;
  int      held_checks = 0;
  int      outcome                   [SC_COUNT] [3];
  bit      check_latency = 1'b1;
  int      backpressure = 0;
  longint  head_since = -1;

  // At an edge, cycle holds the number of the cycle before the one sampled.
  // Sample 0 is lane 0 of the cycle before the handshake.
  always @(posedge clk) begin
    if (rst_n && cmd_vld && cmd_rdy) begin
      expect_t e;
      e.first    = cycle;
      e.sam      = cfg_sv_sam;
      e.win      = cfg_sv_win;
      e.fmt      = cfg_sv_fmt;
      e.burst    = cfg_sv_burst;
      e.wedge    = cmd_wedge;
      e.scenario = cur_scenario;
      e.track    = cur_track;
      e.offset   = cur_offset;
      e.ready    = 1'b0;
      expq.push_back(e);
    end
  end

  // Predictions once enough samples are logged
  always @(posedge clk) begin
    foreach (expq[i]) begin
      if (!expq[i].ready && cycle > expq[i].first + 8) begin
        if (sv_ref_predict(
                ref_model,
                expq[i].first,
                expq[i].sam,
                expq[i].win,
                expq[i].fmt,
                expq[i].burst,
                expq[i].wedge
            ) != 0) begin
          int named;
          expq[i].ready = 1'b1;
          expq[i].word = sv_ref_word(ref_model);
          named = sv_ref_named(ref_model);
          expq[i].due = expq[i].first + named / LANES +
              ((expq[i].word[0]) ? LAT_MISSING : LAT_FOUND);
        end
      end
    end
  end

  // Result words
  always @(posedge clk) begin
    if (rst_n && m_servo_tvalid && head_since < 0) head_since = cycle + 1;
    if (rst_n && m_servo_tvalid && m_servo_tready) begin
      if (expq.size() == 0) begin
        errors++;
        $error("result word %h with no command", m_servo_tdata);
      end else if (!expq[0].ready) begin
        errors++;
        $error(
            "result word %h before its wedge's samples were all in (first %0d, cycle %0d, queue %0d)",
            m_servo_tdata, expq[0].first, cycle, expq.size());
        void'(expq.pop_front());
      end else begin
        expect_t e;
        e = expq.pop_front();
        checks++;
        if (m_servo_tdata !== e.word) begin
          errors++;
          $error("wedge %0d (scenario %0d, first %0d): word %h, expected %h", e.wedge, e.scenario,
                 e.first, m_servo_tdata, e.word);
        end
        if (check_latency && backpressure == 0 && head_since != e.due) begin
          errors++;
          $error("wedge %0d: word valid at cycle %0d, expected %0d", e.wedge, head_since, e.due);
        end else if (check_latency && backpressure == 0) begin
          latency_checks++;
        end
        score(e, m_servo_tdata);
      end
      head_since = -1;
    end
  end

  // Outcome against the written wedge
  function automatic void score(input expect_t e, input logic [63:0] word);
    logic signed [15:0] pes;
    int kind;
    pes  = word[31:16];
    kind = word[0] ? 1 : (word[1] ? 2 : 0);
    outcome[e.scenario][kind]++;
    if (e.scenario == SC_NOMINAL && !word[0] && !word[1] && (e.offset < 0.35) &&
        (e.offset > -0.35)) begin
      if (word[47:32] != 16'(e.track)) begin
        errors++;
        $error("wedge %0d: track %0d, written %0d", e.wedge, word[47:32], e.track);
      end
      if ((real'(pes) / 4096.0 - e.offset > 0.08) || (e.offset - real'(pes) / 4096.0 > 0.08)) begin
        errors++;
        $error("wedge %0d: PES %0d, written offset %f", e.wedge, pes, e.offset);
      end
    end
    if (e.scenario == SC_MISSING && !word[0]) begin
      errors++;
      $error("wedge %0d: written without a mark but found one", e.wedge);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Write a wedge whose gate rises at the port in cycle gate_cycle, and offer
  // its command in the next cycle as the control unit does.
  task automatic play(input int scenario, input format_t f, input int take_late);
    int mark;
    real gray_scale;
    real amp;
    real sigma;
    real dc;
    real phase;
    int length;
    longint gate_cycle;
    cur_scenario = scenario;
    cur_track = sv_gen_rand(gen, 65536);
    cur_offset = (sv_gen_rand(gen, 900) - 450) / 1000.0;
    mark = (scenario == SC_MISSING) ? 0 : 1;
    gray_scale = (scenario == SC_LOWCONF) ? 0.05 + sv_gen_rand(gen, 10) / 100.0 : 1.0;
    amp = 80.0 + sv_gen_rand(gen, 40);
    sigma = 1.0 + sv_gen_rand(gen, 40) / 10.0;
    dc = (scenario == SC_FORMAT) ? sv_gen_rand(gen, 61) - 30.0 : sv_gen_rand(gen, 9) - 4.0;
    if (scenario == SC_LOWSNR) begin
      amp   = 65.0 + sv_gen_rand(gen, 15);
      sigma = 50.0;
      dc    = 0.0;
    end
    phase = sv_gen_rand(gen, 1000) / 1000.0;
    set_registers(f);
    @(negedge clk);
    gate_cycle = cycle + 2;
    length = sv_gen_wedge(
        gen,
        LEAD,
        PRE_SYMBOLS,
        PATTERN,
        mark,
        f.gray_bits,
        f.boff,
        f.blen,
        f.bsp,
        f.period,
        cur_track,
        cur_offset,
        amp,
        gray_scale,
        sigma,
        dc,
        phase,
        2.5
    );
    gen_origin = gate_cycle;
    @(posedge clk);
    wait (cycle == gate_cycle);
    @(posedge clk);
    cmd_vld   <= 1'b1;
    cmd_wedge <= 16'(wedge_no);
    wedge_no++;
    do @(posedge clk); while (!(cmd_vld && cmd_rdy) && rst_n);
    cmd_vld <= 1'b0;
    if (!take_late) begin
      wait_cycles(length / LANES + 8);
    end
  endtask

  // Two words wait on m_servo, so a third command must wait for a pop
  task automatic hold_queue();
    int taken;
    backpressure = 2;
    m_servo_tready <= 1'b1;
    wait (expq.size() == 0);
    m_servo_tready <= 1'b0;
    play(SC_NOMINAL, nominal_format(), 0);
    play(SC_NOMINAL, nominal_format(), 0);
    wait_cycles(60);
    taken = expq.size();
    fork
      play(SC_HELD, nominal_format(), 0);
    join_none
    wait_cycles(200);
    if (expq.size() != taken) begin
      errors++;
      $error("command taken while two result words waited");
    end
    held_checks++;
    m_servo_tready <= 1'b1;
    wait fork;
    backpressure = 1;
  endtask

  function automatic format_t random_format();
    format_t f;
    f = nominal_format();
    case (sv_gen_rand(
        gen, 3
    ))
      0: f.period = 8;
      1: f.period = 16;
      default: f.period = 32;
    endcase
    f.gray_bits = 1 + sv_gen_rand(gen, 16);
    // Windows of whole periods cancel the DC, so half of them are cut short
    if (sv_gen_rand(gen, 2) == 0) f.blen = f.period * (1 + sv_gen_rand(gen, 4));
    else f.blen = 8 + 2 * sv_gen_rand(gen, 100);
    f.bsp  = f.blen + 8 * (1 + sv_gen_rand(gen, 4));
    f.boff = ((16 * f.gray_bits + 17 < 65) ? 65 : 16 * f.gray_bits + 17) + 2 * sv_gen_rand(gen, 8);
    f.gain = (sv_gen_rand(gen, 4) == 0) ? 48 + sv_gen_rand(gen, 40) : 12 + sv_gen_rand(gen, 12);
    f.ws   = 383 - 8 * sv_gen_rand(gen, 8);
    f.we   = 479 + 8 * sv_gen_rand(gen, 8);
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // Mark position at low SNR
  // ---------------------------------------------------------------------------
  // Every mark must be the largest correlation of the window after the first
  // crossing, as the generator finds it. The case is reached when the first
  // local maximum at or above the threshold lies elsewhere. The command is
  // taken two cycles after the cycle of generator sample 0, so wedge sample n
  // is generator sample n + LANES.
  int mark_seen = -1;
  int low_found = 0;
  int low_reached = 0;
  int low_far = 0;
  int low_errors = 0;

  always @(posedge clk) begin
    if (rst_n && dut.mark_found && dut.state_q == 2'd1) mark_seen = int'(dut.mark_position) + LANES;
  end

  task automatic play_low_snr(input int wedges);
    format_t f;
    int want;
    int first;
    int clean;
    f = nominal_format();
    wait (expq.size() == 0);
    wait_cycles(20);
    for (int w = 0; w < wedges; w++) begin
      mark_seen = -1;
      play(SC_LOWSNR, f, 0);
      want  = sv_gen_window_peak(gen, PATTERN, f.thr, f.ws + LANES, f.we + LANES);
      first = sv_gen_first_peak(gen, PATTERN, f.thr, f.ws + LANES, f.we + LANES);
      clean = sv_gen_clean_peak(gen, PATTERN, f.ws + LANES, f.we + LANES);
      if (first != want) low_reached++;
      if (mark_seen >= 0) low_found++;
      if (want >= 0 && (want < clean - 1 || want > clean + 1)) low_far++;
      if (mark_seen != want) begin
        errors++;
        low_errors++;
        $error(
            "low SNR wedge %0d: mark at sample %0d, largest correlation after the first crossing at %0d (noiseless peak %0d)",
            wedge_no - 1, mark_seen, want, clean);
      end
      wait_cycles(10 + sv_gen_rand(gen, 20));
    end
  endtask

  initial begin
    int total;
    int seed;
    int low_snr;
    if (!$value$plusargs("wedges=%d", total)) total = 60;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lowsnr=%d", low_snr)) low_snr = 0;
    gen       = sv_gen_new(seed + LANES);
    ref_model = sv_ref_new(LANES);
    for (int s = 0; s < SC_COUNT; s++) for (int k = 0; k < 3; k++) outcome[s][k] = 0;
    set_registers(nominal_format());

    // Reset, with a command waiting from the first cycle after it
    wait_cycles(4);
    cur_scenario = SC_RESET;
    cur_track    = sv_gen_rand(gen, 65536);
    cur_offset   = 0.1;
    @(negedge clk);
    void'(sv_gen_wedge(
        gen,
        LEAD,
        PRE_SYMBOLS,
        PATTERN,
        1,
        16,
        273,
        64,
        80,
        16,
        cur_track,
        cur_offset,
        100.0,
        1.0,
        2.0,
        0.0,
        0.25,
        2.5
    ));
    gen_origin = cycle + 2;
    cmd_vld    = 1'b1;
    cmd_wedge  = 16'(wedge_no);
    wedge_no++;
    rst_n = 1'b1;
    begin
      int edges;
      edges = 0;
      do begin
        @(posedge clk);
        edges++;
      end while (!(cmd_vld && cmd_rdy));
      if (edges != 2) begin
        errors++;
        $error("command after reset taken at edge %0d, expected 2", edges);
      end
    end
    cmd_vld <= 1'b0;
    wait_cycles(200);

    // Low SNR only: mark positions
    if (low_snr > 0) begin
      play_low_snr(low_snr);
      wait_cycles(400);
      if (expq.size() != 0) begin
        errors++;
        $error("%0d commands without a result word", expq.size());
      end
      if (low_found < low_snr / 2) begin
        errors++;
        $error("only %0d of %0d low-SNR marks found", low_found, low_snr);
      end
      if (low_reached == 0) begin
        errors++;
        $error(
            "no wedge had its first local maximum away from the window's largest value, case not reached");
      end
      $display(
          "servo L%0d low SNR: %0d words checked, %0d marks found, %0d misplaced, %0d with the first local maximum elsewhere, %0d more than a sample from the noiseless peak",
          LANES, checks, low_found, low_errors, low_reached, low_far);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    // Phase 1: no backpressure, latency checked
    for (int w = 0; w < total; w++) begin
      int sc;
      sc = sv_gen_rand(gen, 4);
      if (sc == SC_FORMAT) play(sc, random_format(), 0);
      else play(sc, nominal_format(), 0);
      wait_cycles(10 + sv_gen_rand(gen, 60));
    end

    // Phase 2: backpressure on m_servo and commands taken late
    backpressure = 1;
    for (int w = 0; w < total; w++) begin
      int sc;
      sc = sv_gen_rand(gen, 5);
      if (sc == SC_LATE) begin
        play(SC_NOMINAL, nominal_format(), 1);
        wait_cycles(20 + sv_gen_rand(gen, 40));
        play(SC_LATE, nominal_format(), 0);
      end else if (sc == SC_FORMAT) begin
        play(sc, random_format(), 0);
      end else begin
        play(sc, nominal_format(), 0);
      end
      wait_cycles(sv_gen_rand(gen, 30));
      if (w % 20 == 10) hold_queue();
    end
    wait_cycles(400);

    // Phase 3: reset in the middle of wedges
    for (int w = 0; w < 6; w++) begin
      fork
        play(SC_RESET, nominal_format(), 1);
      join_none
      wait_cycles(10 + sv_gen_rand(gen, 1100 / LANES + 40));
      @(negedge clk);
      rst_n = 1'b0;
      disable fork;
      cmd_vld = 1'b0;
      expq.delete();
      head_since = -1;
      wait_cycles(3);
      if (cmd_rdy || m_servo_tvalid) begin
        errors++;
        $error("port active in reset");
      end
      @(negedge clk);
      rst_n = 1'b1;
      wait_cycles(300 / LANES + 20);
      if (m_servo_tvalid) begin
        errors++;
        $error("stale result word after reset");
      end
      play(SC_RESET, nominal_format(), 0);
      wait_cycles(200);
    end
    m_servo_tready <= 1'b1;
    wait_cycles(400);

    if (expq.size() != 0) begin
      errors++;
      $error("%0d commands without a result word", expq.size());
    end
    if (outcome[SC_MISSING][1] < 3) begin
      errors++;
      $error("too few missing-mark results: %0d", outcome[SC_MISSING][1]);
    end
    if (outcome[SC_LOWCONF][2] < 3) begin
      errors++;
      $error("too few low-confidence results: %0d", outcome[SC_LOWCONF][2]);
    end
    if (outcome[SC_NOMINAL][0] < 10) begin
      errors++;
      $error("too few nominal results: %0d", outcome[SC_NOMINAL][0]);
    end
    if (outcome[SC_RESET][0] < 3) begin
      errors++;
      $error("too few wedges after a reset: %0d", outcome[SC_RESET][0]);
    end
    if (held_checks < 2) begin
      errors++;
      $error("too few held-queue checks: %0d", held_checks);
    end
    if (latency_checks < 10) begin
      errors++;
      $error("too few latency checks: %0d", latency_checks);
    end
    $display(
        "servo L%0d: %0d words checked, %0d latencies, nominal %0d, missing %0d, low %0d, format %0d, late %0d, reset %0d",
        LANES, checks, latency_checks, outcome[SC_NOMINAL][0], outcome[SC_MISSING][1],
        outcome[SC_LOWCONF][2],
        outcome[SC_FORMAT][0] + outcome[SC_FORMAT][1] + outcome[SC_FORMAT][2],
        outcome[SC_LATE][0] + outcome[SC_LATE][1] + outcome[SC_LATE][2], outcome[SC_RESET][0]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Random backpressure in phase 2
  always @(negedge clk) begin
    if (backpressure == 1) m_servo_tready <= (sv_gen_rand(gen, 3) != 0);
  end

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

module tb_kkp_servo_large;
  tb_kkp_servo_core #(.LANES(8)) u_tb ();
endmodule

module tb_kkp_servo_small;
  tb_kkp_servo_core #(.LANES(4)) u_tb ();
endmodule
