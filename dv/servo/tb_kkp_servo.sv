// ============================================================================
// tb_kkp_servo.sv : servo demodulator testbench against the C reference
// ============================================================================

module tb_kkp_servo_core #(
    parameter int LANES = 8
);

`include "kkp_tb_servo_lat.svh"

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
  import "DPI-C" function void sv_gen_rro(
    input chandle h,
    input int flags,
    input int pattern,
    input int bits,
    input int rro_read,
    input int rro_write,
    input real scale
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
  import "DPI-C" function int sv_ref_predict_rro(
    input chandle h,
    input longint first,
    input int sam,
    input int win,
    input int fmt,
    input int burst,
    input int rro,
    input int rwin,
    input int rmark,
    input int wedge
  );
  import "DPI-C" function void sv_ref_gate(
    input chandle h,
    input longint cycle,
    input int level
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
  import "DPI-C" function int sv_ref_found(input chandle h);
  import "DPI-C" function int sv_ref_pos(input chandle h);
  import "DPI-C" function longint sv_ref_rro_word(input chandle h);
  import "DPI-C" function int sv_ref_rro_outcome(input chandle h);
  import "DPI-C" function int sv_ref_rro_pos(input chandle h);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int LEAD = 32;
  localparam int PRE_SYMBOLS = 36;
  localparam logic [15:0] PATTERN = 16'h46F8;
  localparam logic [7:0] RRO_PATTERN = 8'hE4;
  localparam int RRO_THR = 1200;

  // RRO word outcomes of the reference
  localparam int RRO_DECODED = 0;
  localparam int RRO_NO_CROSS = 1;
  localparam int RRO_GATE = 2;
  localparam int RRO_SERVO_MISS = 3;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic [LANES*8-1:0] adc_smp0 = '0;
  logic               cmd_vld = 1'b0;
  wire                cmd_rdy;
  logic [       15:0] cmd_wedge = '0;
  logic               sv_gate = 1'b0;
  logic [       31:0] cfg_sv_sam;
  logic [       31:0] cfg_sv_win;
  logic [       31:0] cfg_sv_fmt;
  logic [       31:0] cfg_sv_burst;
  logic [       31:0] cfg_sv_rro = 32'h04B0_0C00;
  logic [       31:0] cfg_sv_rwin = 32'h02A0_0280;
  logic [       31:0] cfg_sv_rmark = 32'h0000_00E4;
  wire                m_servo_tvalid;
  logic               m_servo_tready = 1'b1;
  wire  [       63:0] m_servo_tdata;
  wire                m_servo_tlast;

  kkp_servo #(
      .LANES(LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_smp0        (adc_smp0),
      .ctl_sv_level    (sv_gate),
      .ctl_sv_cmd_vld  (cmd_vld),
      .ctl_sv_cmd_rdy  (cmd_rdy),
      .ctl_sv_cmd_wedge(cmd_wedge),
      .cfg_sv_sam      (cfg_sv_sam),
      .cfg_sv_win      (cfg_sv_win),
      .cfg_sv_fmt      (cfg_sv_fmt),
      .cfg_sv_burst    (cfg_sv_burst),
      .cfg_sv_rro      (cfg_sv_rro),
      .cfg_sv_rwin     (cfg_sv_rwin),
      .cfg_sv_rmark    (cfg_sv_rmark),
      .m_servo_tvalid  (m_servo_tvalid),
      .m_servo_tready  (m_servo_tready),
      .m_servo_tdata   (m_servo_tdata),
      .m_servo_tlast   (m_servo_tlast)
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
    SC_RRO,
    SC_RRO_PARITY,
    SC_RRO_NOMARK,
    SC_RRO_SERVO_MISS,
    SC_RRO_GATE,
    SC_RRO_LOWCONF,
    SC_RRO_LOWSNR,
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

  // RRO field as recorded, and where the gate falls. gate_mode 0 leaves the
  // gate high to the end of the wedge, 1 drops it at a random cycle of the
  // RRO field, 2 at gate_offset cycles after the estimated cycle of its last
  // sample, 3 early in the RRO window.
  typedef struct {
    bit  mark;
    int  read_value;
    int  write_value;
    int  bad_parity;
    real scale;
    int  gate_mode;
    int  gate_offset;
  } rro_wedge_t;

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

  // The RRO window follows the burst format: the mark's last sample lies 16
  // samples after RS, and the window is one mark wide.
  function automatic int rro_start(input format_t f);
    return f.boff + 3 * f.bsp + f.blen + 63;
  endfunction

  // A longer RRO window lets the word of a field without a crossing leave
  // after its PES word, so that its own latency shows
  int rwin_extra = 0;

  function automatic void set_registers(input format_t f);
    int period_code;
    int rs;
    period_code  = (f.period == 8) ? 0 : (f.period == 16) ? 1 : 2;
    rs           = rro_start(f);
    cfg_sv_sam   = {f.thr[15:0], PATTERN};
    cfg_sv_win   = {4'd0, f.we[11:0], 4'd0, f.ws[11:0]};
    cfg_sv_fmt   = {f.gain[7:0], f.conf_thr[7:0], 6'd0, period_code[1:0], 3'd0, f.gray_bits[4:0]};
    cfg_sv_burst = {3'd0, f.bsp[8:0], f.blen[7:0], f.boff[11:0]};
    cfg_sv_rwin  = {4'd0, 12'(rs + 32 + rwin_extra), 4'd0, 12'(rs)};
  endfunction

  function automatic void set_rro(input bit enable, input int bits);
    cfg_sv_rro = {16'(RRO_THR), 3'd0, 5'(bits), 7'd0, enable};
  endfunction

  function automatic int bits_of(input logic [31:0] rro);
    int b;
    b = int'(rro[12:8]);
    return b == 0 ? 1 : (b > 16 ? 16 : b);
  endfunction

  function automatic int value_min(input int bits);
    return -(1 << (bits - 1));
  endfunction

  function automatic int value_max(input int bits);
    return (1 << (bits - 1)) - 1;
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

  // Returns at the edge that samples cycle label, so that a nonblocking
  // assignment made then holds from the next cycle
  task automatic to_edge_of(input longint label);
    do @(posedge clk); while (cycle < label - 1);
  endtask

  function automatic rro_wedge_t plain_rro(input int bits);
    rro_wedge_t r;
    r.mark        = 1'b1;
    r.read_value  = value_min(bits) + sv_gen_rand(gen, 1 << bits);
    r.write_value = value_min(bits) + sv_gen_rand(gen, 1 << bits);
    r.bad_parity  = 0;
    r.scale       = 1.0;
    r.gate_mode   = 0;
    r.gate_offset = 0;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected words
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      first;
    logic [31:0] sam, win, fmt, burst, rro, rwin, rmark;
    int          wedge;
    int          scenario;
    int          track;
    real         offset;
    rro_wedge_t  written;
    bit          rro_on;
    int          words;
    int          got;
    longint      cut;          // first low gate cycle after the start, from first
    bit          ready;
    longint      word;
    longint      due;
    longint      t_pes;        // cycle of the PES word's named sample
    int          kind;
    longint      rro_word;
    longint      rro_due;      // from the RRO word's own named sample
    longint      t_rro;        // cycle of that sample, or of the gate's fall
    int          p;
    int          q;            // RRO mark position, -1 when no crossing was found
    longint      pes_offered;
    longint      pes_taken;
    longint      rro_offered;
    logic [63:0] pes_seen;
    logic [63:0] rro_seen;
    bit          exact;        // offered with no backpressure, so timed exactly
  } expect_t;

  int         cur_scenario = SC_NOMINAL;
  int         cur_track = 0;
  real        cur_offset = 0.0;
  rro_wedge_t cur_rro;
  int         wedge_no = 0;

  expect_t    expq                      [$];
  int         errors = 0;
  int         checks = 0;
  int         latency_checks = 0;
  int         held_checks = 0;
  int         outcome                   [SC_COUNT] [3];
  bit         check_latency = 1'b1;
  int         backpressure = 0;
  longint     head_since = -1;
  bit         after_reset = 1'b0;

  // Outcomes of the RRO cases
  int         rro_kinds                 [4];
  int         rro_parity_read;
  int         rro_parity_write;
  int         rro_low;
  int         rro_off_words;
  bit         sweep_min                 [17];
  bit         sweep_max                 [17];
  int         gate_at_end;     // gate low in the cycle of the field's last sample
  int         gate_after_end;  // gate low one cycle later
  int         gate_inside;
  int         gate_window;     // gate low in the window, ahead of the crossing
  int         mix_step = 0;

  // Latencies of words that waited for nothing, worst and count
  int         lat_pes_rro;
  int         lat_rro_field;
  int         lat_rro_nocross;
  int         lat_rro_gate;
  int         lat_pes_count;
  int         lat_rro_count;
  int         lat_rro_kinds             [3];

  // RRO values at low SNR
  int         low_decoded;
  int         low_read_errors;
  int         low_write_errors;
  int         low_silent;      // wrong value with its parity holding
  int         low_flags;
  int         low_rro_low;
  int         low_rro_nomark;
  int         low_servo_miss;

  // Register writes by wedge, and the phases they landed in
  longint     write_at                  [int];
  int         write_kind                [int];  // 0 ENABLE, 1 BITS
  int         phase_seen                [2] [4];
  int         phase_enable              [2] [4];  // ENABLE writes by latched enable

  // Closest spacing
  bit         tight = 1'b0;
  int         poll_wait = 0;
  longint     ready_at = -1;       // cycle in which ready is due after the last wedge
  longint     older_clear = 0;     // cycle from which no older wedge held words
  int         tight_exact;
  int         tight_full;          // both words of the last wedge still held
  int         tight_waited;
  int         tight_count;

  // Resets by gap
  int         reset_gaps                [3];
  int         reset_first_pes;

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  // Reference prediction of both words, once every sample they use is in
  // and the gate is logged up to the RRO word's named sample
  function automatic void predict(input int i);
    int bits;
    if (sv_ref_predict_rro(
            ref_model,
            expq[i].first,
            expq[i].sam,
            expq[i].win,
            expq[i].fmt,
            expq[i].burst,
            expq[i].rro,
            expq[i].rwin,
            expq[i].rmark,
            expq[i].wedge
        ) == 0)
      return;
    expq[i].word  = sv_ref_word(ref_model);
    expq[i].t_pes = expq[i].first + sv_ref_named(ref_model) / LANES;
    expq[i].due   = expq[i].t_pes + (expq[i].word[0] ? SV_LAT_PES_MISSING : SV_LAT_PES_FOUND);
    expq[i].ready = 1'b1;
    if (!expq[i].rro_on) return;
    bits             = bits_of(expq[i].rro);
    expq[i].kind     = sv_ref_rro_outcome(ref_model);
    expq[i].rro_word = sv_ref_rro_word(ref_model);
    expq[i].p        = sv_ref_pos(ref_model);
    expq[i].q        = sv_ref_rro_pos(ref_model);
    case (expq[i].kind)
      RRO_DECODED: begin
        expq[i].t_rro   = expq[i].first + (expq[i].q + 32 * (bits + 1)) / LANES;
        expq[i].rro_due = expq[i].t_rro + SV_LAT_RRO_FIELD;
      end
      RRO_NO_CROSS: begin
        expq[i].t_rro   = expq[i].first + (expq[i].p + int'(expq[i].rwin[27:16])) / LANES;
        expq[i].rro_due = expq[i].t_rro + SV_LAT_RRO_NOCROSS;
      end
      RRO_GATE: begin
        if (expq[i].cut < 0)
          fail($sformatf("wedge %0d: the reference gives a gate fall, the testbench saw none",
                         expq[i].wedge));
        expq[i].t_rro   = expq[i].first + expq[i].cut;
        expq[i].rro_due = expq[i].t_rro + SV_LAT_RRO_GATE;
      end
      default: begin
        expq[i].t_rro   = expq[i].t_pes;
        expq[i].rro_due = 0;
      end
    endcase
  endfunction

  // One word taken at the port in cycle now. It belongs to the oldest
  // command still owed words, and is judged once that command's prediction
  // is made, which for a gate fall may come after the word.
  function automatic void take_word(input longint now);
    int k;
    int index;
    k = -1;
    foreach (expq[i]) if (k < 0 && expq[i].got < expq[i].words) k = i;
    if (k < 0) begin
      fail($sformatf("result word %h with no command", m_servo_tdata));
      return;
    end
    index = expq[k].got;
    if (m_servo_tlast !== (index == expq[k].words - 1))
      fail($sformatf("wedge %0d word %0d of %0d: tlast %b", expq[k].wedge, index, expq[k].words,
                     m_servo_tlast));
    if (after_reset) begin
      if (m_servo_tdata[7] !== 1'b0)
        fail($sformatf("first word after the reset is not a PES word: %h", m_servo_tdata));
      else reset_first_pes++;
      after_reset = 1'b0;
    end
    if (index == 0) begin
      expq[k].pes_offered = head_since;
      expq[k].pes_taken   = now;
      expq[k].pes_seen    = m_servo_tdata;
      expq[k].exact       = backpressure == 0;
    end else begin
      expq[k].rro_offered = head_since;
      expq[k].rro_seen    = m_servo_tdata;
    end
    expq[k].got++;
  endfunction

  // Every word of the oldest command against its prediction
  function automatic void judge(input expect_t e);
    longint due;
    for (int index = 0; index < e.words; index++) begin
      logic [63:0] seen;
      longint      offered;
      logic [63:0] expected;
      seen     = index == 0 ? e.pes_seen : e.rro_seen;
      offered  = index == 0 ? e.pes_offered : e.rro_offered;
      expected = index == 0 ? e.word : e.rro_word;
      if (index == 0) due = e.due;
      else due = e.rro_due > e.pes_taken + 1 ? e.rro_due : e.pes_taken + 1;
      checks++;
      if (seen[7] !== (index == 1))
        fail($sformatf("wedge %0d word %0d: type bit %b", e.wedge, index, seen[7]));
      if (seen !== expected)
        fail($sformatf("wedge %0d (scenario %0d, first %0d) word %0d: %h, expected %h", e.wedge,
                       e.scenario, e.first, index, seen, expected));
      if (check_latency && e.exact && offered != due)
        fail($sformatf("wedge %0d word %0d: valid at cycle %0d, expected %0d", e.wedge, index,
                       offered, due));
      else if (offered < due)
        fail($sformatf("wedge %0d word %0d: valid at cycle %0d, before its cycle %0d", e.wedge,
                       index, offered, due));
      else if (check_latency && e.exact)
        latency_checks++;
    end
  endfunction

  function automatic void settle();
    expect_t e;
    while (expq.size() != 0 && expq[0].ready && expq[0].got == expq[0].words) begin
      e = expq.pop_front();
      judge(e);
      finish(e);
    end
  endfunction

  always @(posedge clk) begin
    longint now;
    now = cycle + 1;
    if (rst_n) begin
      if (tight && cmd_vld && cmd_rdy) spacing_check(now);

      // Result words
      if (m_servo_tvalid && head_since < 0) head_since = now;
      if (m_servo_tvalid && m_servo_tready) begin
        take_word(now);
        head_since = -1;
      end

      // Commands. Sample 0 is lane 0 of the cycle before the handshake.
      if (cmd_vld && cmd_rdy) begin
        expect_t e;
        e          = '{default: 0};
        e.first    = cycle;
        e.sam      = cfg_sv_sam;
        e.win      = cfg_sv_win;
        e.fmt      = cfg_sv_fmt;
        e.burst    = cfg_sv_burst;
        e.rro      = cfg_sv_rro;
        e.rwin     = cfg_sv_rwin;
        e.rmark    = cfg_sv_rmark;
        e.rro_on   = cfg_sv_rro[0];
        e.words    = cfg_sv_rro[0] ? 2 : 1;
        e.wedge    = cmd_wedge;
        e.scenario = cur_scenario;
        e.track    = cur_track;
        e.offset   = cur_offset;
        e.written  = cur_rro;
        e.cut      = -1;
        e.ready    = 1'b0;
        expq.push_back(e);
      end

      // The gate sampled here is the block's gate one cycle earlier
      foreach (expq[i])
        if (!expq[i].ready && expq[i].cut < 0 && sv_gate === 1'b0 && cycle > expq[i].first + 1)
          expq[i].cut = cycle - expq[i].first;
      foreach (expq[i]) if (!expq[i].ready && cycle > expq[i].first + 8) predict(i);
      settle();
    end
    sv_ref_gate(ref_model, cycle, sv_gate);
  end

  // ---------------------------------------------------------------------------
  // Outcomes against the written wedge
  // ---------------------------------------------------------------------------

  function automatic int sign_extend(input int value, input int bits);
    int v;
    v = value & ((1 << bits) - 1);
    return v >= (1 << (bits - 1)) ? v - (1 << bits) : v;
  endfunction

  function automatic void finish(input expect_t e);
    int kind;
    int bits;
    longint fall;
    longint field_end;
    logic signed [15:0] read_value;
    logic signed [15:0] write_value;
    score(e, e.pes_seen);
    done_wedge[e.wedge] = e;
    if (!e.rro_on) begin
      if (e.scenario >= SC_RRO) rro_off_words++;
      return;
    end
    kind = e.kind;
    bits = bits_of(e.rro);
    rro_kinds[kind]++;
    read_value  = e.rro_seen[47:32];
    write_value = e.rro_seen[31:16];
    if (kind == RRO_DECODED && e.rro_seen[2]) rro_parity_read++;
    if (kind == RRO_DECODED && e.rro_seen[3]) rro_parity_write++;
    if (kind == RRO_DECODED && e.rro_seen[1]) rro_low++;

    // Latencies of words that waited for nothing
    if (e.exact && !e.pes_seen[0]) begin
      lat_pes_count++;
      if (e.pes_offered - e.t_pes > lat_pes_rro) lat_pes_rro = int'(e.pes_offered - e.t_pes);
      if (e.pes_offered - e.t_pes > SV_LAT_LIMIT)
        fail($sformatf("wedge %0d: PES word %0d cycles after burst D with the fields on (limit %0d)",
                       e.wedge, e.pes_offered - e.t_pes, SV_LAT_LIMIT));
    end
    if (e.exact && e.rro_offered > e.pes_taken + 1 && kind != RRO_SERVO_MISS) begin
      lat_rro_count++;
      lat_rro_kinds[kind]++;
      case (kind)
        RRO_DECODED:  if (e.rro_offered - e.t_rro > lat_rro_field) lat_rro_field = int'(e.rro_offered - e.t_rro);
        RRO_NO_CROSS: if (e.rro_offered - e.t_rro > lat_rro_nocross) lat_rro_nocross = int'(e.rro_offered - e.t_rro);
        default:      if (e.rro_offered - e.t_rro > lat_rro_gate) lat_rro_gate = int'(e.rro_offered - e.t_rro);
      endcase
      if (e.rro_offered - e.t_rro > SV_LAT_LIMIT)
        fail($sformatf("wedge %0d: RRO word %0d cycles after its named sample (limit %0d)", e.wedge,
                       e.rro_offered - e.t_rro, SV_LAT_LIMIT));
    end

    // Where the gate fell, against the field as it would have ended
    if (e.cut >= 0 && e.q >= 0 && kind != RRO_SERVO_MISS) begin
      fall      = e.first + e.cut;
      field_end = e.first + (e.q + 32 * (bits + 1)) / LANES;
      if (fall == field_end) gate_at_end++;
      if (fall == field_end + 1) gate_after_end++;
      if (fall < field_end && fall > e.first + e.q / LANES) gate_inside++;
      if (fall <= e.first + (e.q - 8) / LANES && fall > e.t_pes) gate_window++;
      if (fall <= field_end && kind != RRO_GATE)
        fail($sformatf("wedge %0d: gate low in cycle %0d, no later than the field's end %0d, outcome %0d",
                       e.wedge, fall, field_end, kind));
    end

    // High-SNR wedges decide what was written
    if (e.scenario inside {SC_RRO, SC_RRO_PARITY, SC_RRO_GATE} && !e.pes_seen[0]) begin
      if (e.written.gate_mode == 0 && kind != RRO_DECODED)
        fail($sformatf("wedge %0d: RRO field recorded but its word is of kind %0d (p %0d, q %0d, B %0d, offset %f)", e.wedge, kind, e.p, e.q, bits, e.offset));
      if (kind == RRO_DECODED) begin
        if (read_value != sign_extend(e.written.read_value, bits) ||
            write_value != sign_extend(e.written.write_value, bits))
          fail($sformatf("wedge %0d: RRO values %0d and %0d, recorded %0d and %0d (B %0d)", e.wedge,
                         read_value, write_value, sign_extend(e.written.read_value, bits),
                         sign_extend(e.written.write_value, bits), bits));
        if (e.rro_seen[2] !== e.written.bad_parity[0] || e.rro_seen[3] !== e.written.bad_parity[1])
          fail($sformatf("wedge %0d: parity flags %b%b, recorded with parity errors %b", e.wedge,
                         e.rro_seen[3], e.rro_seen[2], e.written.bad_parity[1:0]));
        if (read_value == value_min(bits) && write_value == value_max(bits)) sweep_min[bits] = 1'b1;
        if (read_value == value_max(bits) && write_value == value_min(bits)) sweep_max[bits] = 1'b1;
      end
    end
    if (e.scenario == SC_RRO_NOMARK && !e.pes_seen[0] && kind == RRO_DECODED)
      fail($sformatf("wedge %0d: RRO mark not recorded, but decoded", e.wedge));
    if (e.scenario == SC_RRO_SERVO_MISS && kind != RRO_SERVO_MISS)
      fail($sformatf("wedge %0d: servo mark not recorded, RRO word of kind %0d", e.wedge, kind));
    if (kind != RRO_DECODED && e.rro_seen[47:0] !== 48'h81)
      fail($sformatf("wedge %0d: RRO word %h is not the mark-missing word", e.wedge, e.rro_seen));

    // Values decided at low SNR against the recorded ones
    if (e.scenario == SC_RRO_LOWSNR) begin
      if (e.pes_seen[0]) low_servo_miss++;
      else if (kind != RRO_DECODED) low_rro_nomark++;
      else begin
        low_decoded++;
        if (read_value != sign_extend(e.written.read_value, bits)) low_read_errors++;
        if (write_value != sign_extend(e.written.write_value, bits)) low_write_errors++;
        if ((read_value != sign_extend(e.written.read_value, bits) && !e.rro_seen[2]) ||
            (write_value != sign_extend(e.written.write_value, bits) && !e.rro_seen[3]))
          low_silent++;
        if (e.rro_seen[2] || e.rro_seen[3]) low_flags++;
        if (e.rro_seen[1]) low_rro_low++;
      end
    end
  endfunction

  function automatic void score(input expect_t e, input logic [63:0] word);
    logic signed [15:0] pes;
    int kind;
    pes  = word[31:16];
    kind = word[0] ? 1 : (word[1] ? 2 : 0);
    outcome[e.scenario][kind]++;
    if ((e.scenario == SC_NOMINAL || e.scenario == SC_RRO) && !word[0] && !word[1] &&
        (e.offset < 0.35) && (e.offset > -0.35)) begin
      if (word[47:32] != 16'(e.track)) begin
        fail($sformatf("wedge %0d: track %0d, written %0d", e.wedge, word[47:32], e.track));
      end
      if ((real'(pes) / 4096.0 - e.offset > 0.08) || (e.offset - real'(pes) / 4096.0 > 0.08)) begin
        fail($sformatf("wedge %0d: PES %0d, written offset %f", e.wedge, pes, e.offset));
      end
    end
    if ((e.scenario == SC_MISSING || e.scenario == SC_RRO_SERVO_MISS) && !word[0]) begin
      fail($sformatf("wedge %0d: written without a mark but found one", e.wedge));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Records the wedge in the generator, its RRO field by the registers as
  // they stand, and returns its length in samples
  function automatic int record_wedge(input int scenario, input format_t f);
    int  mark;
    real gray_scale;
    real amp;
    real sigma;
    real dc;
    real phase;
    cur_scenario = scenario;
    cur_track = sv_gen_rand(gen, 65536);
    cur_offset = (sv_gen_rand(gen, 900) - 450) / 1000.0;
    if (scenario >= SC_RRO && scenario != SC_RRO_LOWSNR)
      cur_offset = (sv_gen_rand(gen, 400) - 200) / 1000.0;
    mark = (scenario == SC_MISSING || scenario == SC_RRO_SERVO_MISS) ? 0 : 1;
    gray_scale = (scenario == SC_LOWCONF) ? 0.05 + sv_gen_rand(gen, 10) / 100.0 : 1.0;
    amp = 80.0 + sv_gen_rand(gen, 40);
    sigma = 1.0 + sv_gen_rand(gen, 40) / 10.0;
    dc = (scenario == SC_FORMAT) ? sv_gen_rand(gen, 61) - 30.0 : sv_gen_rand(gen, 9) - 4.0;
    // Near the nominal amplitude, so that no sidelobe of the servo mark
    // reaches the threshold and the RRO window lies on the RRO mark
    if (scenario >= SC_RRO) amp = 68.0 + sv_gen_rand(gen, 12);
    if (scenario == SC_LOWSNR || scenario == SC_RRO_LOWSNR) begin
      amp   = 65.0 + sv_gen_rand(gen, 15);
      sigma = 50.0;
      dc    = 0.0;
    end
    phase = sv_gen_rand(gen, 1000) / 1000.0;
    sv_gen_rro(gen, {cur_rro.bad_parity[1:0], !cur_rro.mark, scenario >= SC_RRO || cfg_sv_rro[0]},
               int'(cfg_sv_rmark[7:0]), bits_of(cfg_sv_rro), cur_rro.read_value,
               cur_rro.write_value, cur_rro.scale);
    return sv_gen_wedge(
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
  endfunction

  // Write a wedge whose gate rises at the port in cycle gate_cycle, and offer
  // its command in the next cycle as the control unit does, with the gate.
  task automatic play(input int scenario, input format_t f, input int take_late);
    int length;
    longint gate_cycle;
    set_registers(f);
    @(negedge clk);
    gate_cycle = cycle + 2;
    length = record_wedge(scenario, f);
    gen_origin = gate_cycle;
    @(posedge clk);
    wait (cycle == gate_cycle);
    @(posedge clk);
    cmd_vld   <= 1'b1;
    sv_gate   <= 1'b1;
    cmd_wedge <= 16'(wedge_no);
    wedge_no++;
    do @(posedge clk); while (!(cmd_vld && cmd_rdy) && rst_n);
    cmd_vld <= 1'b0;
    if (cur_rro.gate_mode != 0) begin
      fork
        gate_fall(cycle, f, cur_rro);
      join_none
    end
    if (!take_late) begin
      wait_cycles(length / LANES + 8);
      sv_gate <= 1'b0;
    end
  endtask

  // Drops the gate inside the RRO field of the wedge taken after cycle
  // first. The field's end is estimated from the servo mark, because the
  // RRO mark lies a fixed distance behind it.
  task automatic gate_fall(input longint first, input format_t f, input rro_wedge_t r);
    int     p;
    int     q;
    longint field_end;
    longint mark_start;
    longint fall;
    while (sv_ref_predict(ref_model, first, cfg_sv_sam, cfg_sv_win, cfg_sv_fmt, cfg_sv_burst, 0) == 0)
      @(posedge clk);
    if (sv_ref_found(ref_model) == 0) return;
    p          = sv_ref_pos(ref_model);
    q          = p + rro_start(f) + 16;
    field_end  = first + (q + 32 * (bits_of(cfg_sv_rro) + 1)) / LANES;
    mark_start = first + (q - 63) / LANES;
    case (r.gate_mode)
      1:       fall = mark_start + 10 + sv_gen_rand(gen, int'(field_end - mark_start) - 10);
      2:       fall = field_end + r.gate_offset;
      default: fall = first + (p + rro_start(f)) / LANES + sv_gen_rand(gen, 3);
    endcase
    to_edge_of(fall);
    sv_gate <= 1'b0;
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
      fail("command taken while two result words waited");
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
        low_errors++;
        fail($sformatf(
             "low SNR wedge %0d: mark at sample %0d, largest correlation after the first crossing at %0d (noiseless peak %0d)",
             wedge_no - 1, mark_seen, want, clean));
      end
      wait_cycles(10 + sv_gen_rand(gen, 20));
    end
  endtask

  // ---------------------------------------------------------------------------
  // RRO wedges of every kind
  // ---------------------------------------------------------------------------
  // Cycles through the recorded cases: values at random, parity errors in
  // each value, no RRO mark, no servo mark, the gate falling inside the field
  // (at random, in the cycle of its last sample or the cycle after it, and
  // early in the window), weak dibits, other RRO marks, another wedge format
  // and the fields disabled. The cases take turns, so each is followed by
  // ordinary wedges.

  task automatic play_rro_mix();
    int      bits;
    int      pick;
    format_t f;
    f    = nominal_format();
    pick = mix_step % 12;
    mix_step++;
    set_rro(pick != 11, sv_gen_rand(gen, 4) == 0 ? 1 + sv_gen_rand(gen, 16) : 12);
    bits    = bits_of(cfg_sv_rro);
    cur_rro = plain_rro(bits);
    case (pick)
      0: play(SC_RRO, f, 0);
      6: begin
        // Marks of the nominal one's sidelobes: reversed, inverted, or both
        case (sv_gen_rand(gen, 3))
          0:       cfg_sv_rmark = 32'h27;
          1:       cfg_sv_rmark = 32'h1B;
          default: cfg_sv_rmark = 32'hD8;
        endcase
        play(SC_RRO, f, 0);
        cfg_sv_rmark = {24'd0, RRO_PATTERN};
      end
      1: begin
        cur_rro.bad_parity = 1 + sv_gen_rand(gen, 3);
        play(SC_RRO_PARITY, f, 0);
      end
      2: begin
        cur_rro.mark = 1'b0;
        rwin_extra   = sv_gen_rand(gen, 2) * 160;
        play(SC_RRO_NOMARK, f, 0);
        rwin_extra = 0;
      end
      3: play(SC_RRO_SERVO_MISS, f, 0);
      4, 5, 7, 8: begin
        cur_rro.gate_mode   = pick == 4 ? 1 : (pick == 8 ? 3 : 2);
        cur_rro.gate_offset = pick == 7 ? sv_gen_rand(gen, 2) : 0;
        play(SC_RRO_GATE, f, 0);
      end
      9: begin
        cur_rro.scale = 0.05 + sv_gen_rand(gen, 10) / 100.0;
        play(SC_RRO_LOWCONF, f, 0);
      end
      10: play(SC_FORMAT, random_format(), 0);
      default: play(SC_RRO, f, 0);
    endcase
    cur_rro = plain_rro(12);
  endtask

  // Extreme values of every field length, and lengths 0 and 20, which are
  // taken as 1 and 16
  task automatic play_rro_sweep();
    int lengths[18];
    for (int k = 0; k < 16; k++) lengths[k] = k + 1;
    lengths[16] = 0;
    lengths[17] = 20;
    foreach (lengths[k]) begin
      for (int side = 0; side < 2; side++) begin
        set_rro(1'b1, lengths[k]);
        cur_rro             = plain_rro(bits_of(cfg_sv_rro));
        cur_rro.read_value  = side == 0 ? value_min(bits_of(cfg_sv_rro)) : value_max(bits_of(cfg_sv_rro));
        cur_rro.write_value = side == 0 ? value_max(bits_of(cfg_sv_rro)) : value_min(bits_of(cfg_sv_rro));
        play(SC_RRO, nominal_format(), 0);
        wait_cycles(10 + sv_gen_rand(gen, 30));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RRO register writes at each phase of a wedge
  // ---------------------------------------------------------------------------
  // A write is made between edges, so the value holds from the cycle named
  // in write_at. Phases: 0 before the command is taken, 1 in the PES part, 2
  // in the RRO field before the PES word, 3 after the PES word (and before
  // the RRO word when one follows).

  task automatic write_rro_now(input int kind, input int wedge);
    @(negedge clk);
    if (kind == 0) cfg_sv_rro[0] = !cfg_sv_rro[0];
    else cfg_sv_rro[12:8] = cfg_sv_rro[12:8] == 5'd12 ? 5'd5 : 5'd12;
    write_at[wedge]   = cycle + 1;
    write_kind[wedge] = kind;
  endtask

  task automatic rro_writer(input int kind, input int phase, input int wedge, input longint first);
    longint burst_end;
    burst_end = first + (1023 - LANES) / LANES;
    case (phase)
      1: to_edge_of(first + (burst_end - first) / 2);
      2: to_edge_of(burst_end + 80 / LANES + 2);
      default: begin
        do @(posedge clk);
        while (!(m_servo_tvalid && m_servo_tready && m_servo_tdata[63:48] == 16'(wedge) &&
                 !m_servo_tdata[7]));
        @(posedge clk);
      end
    endcase
    write_rro_now(kind, wedge);
  endtask

  task automatic play_regs(input int passes);
    int kind;
    int phase;
    int wedge;
    set_rro(1'b1, 12);
    for (int pass = 0; pass < passes; pass++) begin
      for (int step = 0; step < 14; step++) begin
        kind  = step < 8 ? 0 : (step < 12 ? 1 : -1);
        phase = kind == 0 ? step / 2 : step - 8;
        if (kind == 1 && !cfg_sv_rro[0]) cfg_sv_rro[0] = 1'b1;
        wedge = wedge_no;
        if (kind >= 0 && phase == 0) write_rro_now(kind, wedge);
        cur_rro = plain_rro(bits_of(cfg_sv_rro));
        fork
          begin
            if (kind >= 0 && phase != 0) begin
              do @(posedge clk); while (!(cmd_vld && cmd_rdy));
              rro_writer(kind, phase, wedge, cycle);
            end
          end
        join_none
        play(SC_RRO, nominal_format(), 0);
        wait fork;
        wait_cycles(20 + sv_gen_rand(gen, 30));
      end
    end
  endtask

  expect_t done_wedge [int];

  function automatic void write_phase_count(input expect_t e);
    longint at;
    int     phase;
    at = write_at[e.wedge];
    if (at <= e.first + 1) phase = 0;
    else if (at <= e.t_pes) phase = 1;
    else if (at <= e.pes_taken && at > e.t_pes + 16 / LANES) phase = 2;
    else if (at > e.pes_taken && (!e.rro_on || at < e.rro_offered)) phase = 3;
    else phase = -1;
    $display("[servo] wedge %0d: %s write at cycle %0d, phase %0d, latched enable %0d, %0d words",
             e.wedge, write_kind[e.wedge] == 0 ? "ENABLE" : "BITS", at - e.first, phase, e.rro_on,
             e.words);
    if (phase < 0) return;
    phase_seen[write_kind[e.wedge]][phase]++;
    if (write_kind[e.wedge] == 0) phase_enable[e.rro_on][phase]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Closest wedge spacing with a consumer taking one word at a time
  // ---------------------------------------------------------------------------
  // The command waits on the port, so each is taken as soon as ready rises.
  // Ready must rise in the cycle that the numerics chapter gives after the
  // last wedge's named samples when no older wedge holds words by then, and
  // never while two earlier wedges hold words. The gate falls for one cycle
  // before that cycle, so that every wedge starts with its own gate rise.
  always @(negedge clk) begin
    if (backpressure == 3) begin
      if (poll_wait > 0) begin
        m_servo_tready <= 1'b0;
        poll_wait--;
      end else begin
        m_servo_tready <= 1'b1;
        poll_wait = (sv_gen_rand(gen, 10) == 0 ? 300 : 30 + sv_gen_rand(gen, 60)) * 8 / LANES;
      end
    end
  end

  function automatic void spacing_check(input longint now);
    int held;
    held = 0;
    foreach (expq[i]) if (expq[i].got < expq[i].words) held++;
    tight_count++;
    if (held >= 2)
      fail($sformatf("command taken in cycle %0d while %0d earlier wedges held words", now, held));
    if (expq.size() == 1 && expq[0].rro_on && expq[0].got == 0 && m_servo_tvalid && !m_servo_tready)
      tight_full++;
    if (ready_at < 0) return;
    if (now < ready_at)
      fail($sformatf("command taken in cycle %0d, ready is due from cycle %0d", now, ready_at));
    else if (older_clear >= 0 && older_clear <= ready_at - 4 && now != ready_at)
      fail($sformatf("command taken in cycle %0d with no older wedge held, ready is due in cycle %0d",
                     now, ready_at));
    else if (now == ready_at) tight_exact++;
    else tight_waited++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && tight && expq.size() <= 1 && older_clear < 0) older_clear = cycle + 1;
    if (rst_n && tight && expq.size() > 1) older_clear = -1;
  end

  // Cycle in which ready rises again after a wedge, by its named samples
  function automatic longint ready_cycle(input expect_t e);
    longint after_pes;
    after_pes = e.t_pes + (e.word[0] ? SV_RDY_AFTER_WE : SV_RDY_AFTER_PES);
    if (!e.rro_on || e.kind == RRO_SERVO_MISS) return after_pes;
    return e.t_rro + SV_RDY_AFTER_RRO > after_pes ? e.t_rro + SV_RDY_AFTER_RRO : after_pes;
  endfunction

  task automatic play_tight(input int count);
    format_t f;
    int      pick;
    longint  first;
    f = nominal_format();
    set_registers(f);
    tight        = 1'b1;
    backpressure = 3;
    ready_at     = -1;
    older_clear  = 0;
    set_rro(1'b1, 12);
    cur_rro      = plain_rro(12);
    cur_scenario = SC_RRO;
    @(negedge clk);
    cmd_vld   = 1'b1;
    sv_gate   = 1'b1;
    cmd_wedge = 16'(wedge_no);
    for (int k = 0; k < count; k++) begin
      do @(posedge clk); while (!(cmd_vld && cmd_rdy));
      first = cycle;

      // This wedge's samples start in the cycle after next
      gen_origin = cycle + 2;
      void'(record_wedge(cur_scenario, f));
      wedge_no++;
      cmd_wedge <= 16'(wedge_no);
      if (k == count - 1) cmd_vld <= 1'b0;

      // The command was pushed at this edge, and the recorded wedge is known
      // only now
      @(negedge clk);
      foreach (expq[i]) begin
        if (expq[i].first == first) begin
          expq[i].track  = cur_track;
          expq[i].offset = cur_offset;
        end
      end

      // The next wedge's registers and field, written while this one runs
      pick = sv_gen_rand(gen, 10);
      set_rro(pick != 0, 12);
      cur_rro      = plain_rro(12);
      cur_scenario = pick == 1 ? SC_RRO_SERVO_MISS : SC_RRO;
      fork
        tight_gate(first);
      join_none
    end
    wait (expq.size() == 0);
    tight        = 1'b0;
    backpressure = 0;
    m_servo_tready <= 1'b1;
    wait_cycles(20);
  endtask

  // Waits for the wedge taken after cycle first to be predicted, then drops
  // the gate for the cycle before ready is due
  task automatic tight_gate(input longint first);
    int index;
    index = -1;
    while (index < 0) begin
      @(negedge clk);
      foreach (expq[i]) if (expq[i].first == first && expq[i].ready) index = i;
      if (index < 0 && (expq.size() == 0 || expq[$].first != first)) return;
    end
    ready_at = ready_cycle(expq[index]);
    while (cycle < ready_at - 2) @(negedge clk);
    sv_gate = 1'b0;
    @(negedge clk);
    sv_gate = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Reset of clk in each gap of a wedge
  // ---------------------------------------------------------------------------
  // Gap 0 before the PES word, 1 between the PES and RRO words, 2 after the
  // RRO word. A command is offered from the release, so it is taken at the
  // second edge, and the first word after the reset must be its PES word.

  task automatic reset_with_command();
    int edges;
    @(negedge clk);
    void'(record_wedge(SC_RRO, nominal_format()));
    gen_origin = cycle + 2;
    cmd_vld    = 1'b1;
    sv_gate    = 1'b1;
    cmd_wedge  = 16'(wedge_no);
    wedge_no++;
    rst_n = 1'b1;
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (!(cmd_vld && cmd_rdy));
    if (edges != 2) fail($sformatf("command after reset taken at edge %0d, expected 2", edges));
    cmd_vld <= 1'b0;
  endtask

  task automatic reset_in_gap(input int gap);
    int     seen;
    longint wedge;
    set_rro(1'b1, 12);
    cur_rro = plain_rro(12);
    wedge   = wedge_no;
    fork
      play(SC_RRO, nominal_format(), 1);
    join_none
    case (gap)
      0: begin
        do @(posedge clk); while (!(cmd_vld && cmd_rdy));
        wait_cycles(5 + sv_gen_rand(gen, 1000 / LANES));
      end
      1: begin
        do @(posedge clk);
        while (!(m_servo_tvalid && m_servo_tready && m_servo_tdata[63:48] == 16'(wedge)));
        wait_cycles(1 + sv_gen_rand(gen, 6));
      end
      default: begin
        do @(posedge clk);
        while (!(m_servo_tvalid && m_servo_tready && m_servo_tdata[63:48] == 16'(wedge) &&
                 m_servo_tdata[7]));
        wait_cycles(1 + sv_gen_rand(gen, 6));
      end
    endcase
    @(negedge clk);

    // Gap from what has left the port
    seen = -1;
    if (expq.size() == 1 && expq[0].wedge == wedge && expq[0].got == 0 && !m_servo_tvalid) seen = 0;
    if (expq.size() == 1 && expq[0].wedge == wedge && expq[0].got == 1 && !m_servo_tvalid) seen = 1;
    if (expq.size() == 0 && !m_servo_tvalid) seen = 2;
    if (seen == gap) reset_gaps[gap]++;
    $display("[servo] reset in gap %0d of wedge %0d (aimed at gap %0d)", seen, wedge, gap);

    rst_n = 1'b0;
    disable fork;
    cmd_vld = 1'b0;
    sv_gate = 1'b0;
    expq.delete();
    head_since  = -1;
    after_reset = 1'b1;
    wait_cycles(3);
    if (cmd_rdy || m_servo_tvalid) fail("port active in reset");
    reset_with_command();
    wait_cycles(1700 / LANES + 40);
    sv_gate <= 1'b0;
    wait (expq.size() == 0);
    wait_cycles(20);
  endtask

  // ---------------------------------------------------------------------------
  // RRO values at low SNR
  // ---------------------------------------------------------------------------
  task automatic play_rro_low_snr(input int wedges);
    set_rro(1'b1, 12);
    for (int w = 0; w < wedges; w++) begin
      cur_rro = plain_rro(12);
      play(SC_RRO_LOWSNR, nominal_format(), 0);
      wait_cycles(10 + sv_gen_rand(gen, 20));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Closing checks
  // ---------------------------------------------------------------------------
  function automatic void need(input string what, input int seen, input int count);
    $display("[servo] case reached: %s %0d times, the test needs %0d", what, seen, count);
    if (seen < count) fail($sformatf("%s reached %0d times, the test needs %0d", what, seen, count));
  endfunction

  task automatic close(input string name);
    m_servo_tready <= 1'b1;
    backpressure = 0;
    wait_cycles(400);
    if (expq.size() != 0) fail($sformatf("%0d commands without all their words", expq.size()));
    $display("servo L%0d %s: %0d words checked, %0d timed exactly", LANES, name, checks,
             latency_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  task automatic rro_latency_report();
    $display("[servo] latency with the fields on: PES worst %0d over %0d words (table %0d, limit %0d)",
             lat_pes_rro, lat_pes_count, SV_LAT_PES_FOUND, SV_LAT_LIMIT);
    $display("[servo] RRO word latency, worst over %0d words: field decoded %0d (table %0d), no crossing %0d (table %0d), gate fall %0d (table %0d), limit %0d",
             lat_rro_count, lat_rro_field, SV_LAT_RRO_FIELD, lat_rro_nocross, SV_LAT_RRO_NOCROSS,
             lat_rro_gate, SV_LAT_RRO_GATE, SV_LAT_LIMIT);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int    total;
    int    seed;
    int    low_snr;
    string rro_mode;
    if (!$value$plusargs("wedges=%d", total)) total = 60;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lowsnr=%d", low_snr)) low_snr = 0;
    if (!$value$plusargs("rro=%s", rro_mode)) rro_mode = "";
    gen       = sv_gen_new(seed + LANES);
    ref_model = sv_ref_new(LANES);
    cur_rro   = '{mark: 1'b1, read_value: 0, write_value: 0, bad_parity: 0, scale: 1.0,
                  gate_mode: 0, gate_offset: 0};
    for (int s = 0; s < SC_COUNT; s++) for (int k = 0; k < 3; k++) outcome[s][k] = 0;
    set_registers(nominal_format());

    // Reset, with a command waiting from the first cycle after it
    wait_cycles(4);
    cur_scenario = SC_RESET;
    cur_track    = sv_gen_rand(gen, 65536);
    cur_offset   = 0.1;
    @(negedge clk);
    sv_gen_rro(gen, 0, RRO_PATTERN, 12, 0, 0, 1.0);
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
    sv_gate    = 1'b1;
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
        fail($sformatf("command after reset taken at edge %0d, expected 2", edges));
      end
    end
    cmd_vld <= 1'b0;
    wait_cycles(200);
    sv_gate <= 1'b0;

    // Low SNR only: mark positions
    if (low_snr > 0) begin
      play_low_snr(low_snr);
      wait_cycles(400);
      if (expq.size() != 0) begin
        fail($sformatf("%0d commands without a result word", expq.size()));
      end
      if (low_found < low_snr / 2) begin
        fail($sformatf("only %0d of %0d low-SNR marks found", low_found, low_snr));
      end
      if (low_reached == 0) begin
        fail("no wedge had its first local maximum away from the window's largest value, case not reached");
      end
      $display(
          "servo L%0d low SNR: %0d words checked, %0d marks found, %0d misplaced, %0d with the first local maximum elsewhere, %0d more than a sample from the noiseless peak",
          LANES, checks, low_found, low_errors, low_reached, low_far);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    // RRO fields: every recorded case, with and without backpressure
    if (rro_mode == "cases") begin
      play_rro_sweep();
      for (int w = 0; w < total; w++) begin
        play_rro_mix();
        wait_cycles(10 + sv_gen_rand(gen, 40));
      end
      wait (expq.size() == 0);
      backpressure = 1;
      for (int w = 0; w < total; w++) begin
        play_rro_mix();
        wait_cycles(sv_gen_rand(gen, 30));
      end
      backpressure = 0;
      wait_cycles(400);
      rro_latency_report();
      $display("[servo] RRO words: %0d decoded, %0d without a crossing, %0d cut by the gate, %0d after a missing servo mark, %0d wedges with the fields off",
               rro_kinds[RRO_DECODED], rro_kinds[RRO_NO_CROSS], rro_kinds[RRO_GATE],
               rro_kinds[RRO_SERVO_MISS], rro_off_words);
      for (int b = 1; b <= 16; b++)
        if (!sweep_min[b] || !sweep_max[b])
          fail($sformatf("B = %0d: extreme values not both decoded (%0d, %0d)", b, sweep_min[b],
                         sweep_max[b]));
      need("a read value parity error", rro_parity_read, 2);
      need("a write value parity error", rro_parity_write, 2);
      need("an RRO word with the low-confidence flag", rro_low, 2);
      need("an RRO word without an RRO crossing", rro_kinds[RRO_NO_CROSS], 4);
      need("an RRO word after a missing servo mark", rro_kinds[RRO_SERVO_MISS], 4);
      need("an RRO word cut by the gate", rro_kinds[RRO_GATE], 8);
      need("the gate low in the cycle of the field's last sample", gate_at_end, 1);
      need("the gate low one cycle after the field's last sample", gate_after_end, 1);
      need("the gate low inside the field", gate_inside, 2);
      need("the gate low in the window ahead of the RRO crossing", gate_window, 1);
      need("a wedge with the fields off", rro_off_words, 4);
      need("a PES word timed with the fields on", lat_pes_count, 20);
      need("a decoded RRO word timed after its own named sample", lat_rro_kinds[RRO_DECODED], 10);
      need("an RRO word without a crossing timed after its own named sample",
           lat_rro_kinds[RRO_NO_CROSS], 2);
      need("an RRO word of a gate fall timed after its own named sample", lat_rro_kinds[RRO_GATE], 2);
      close("RRO cases");
    end

    // RRO register writes at each phase of a wedge
    if (rro_mode == "regs") begin
      play_regs(2);
      wait (expq.size() == 0);
      foreach (write_at[w]) begin
        if (done_wedge.exists(w)) write_phase_count(done_wedge[w]);
        else fail($sformatf("wedge %0d: written in mid-wedge, but its words never came", w));
      end
      for (int k = 0; k < 2; k++)
        for (int p = 0; p < 4; p++)
          need($sformatf("a %s write in phase %0d", k == 0 ? "ENABLE" : "BITS", p), phase_seen[k][p], 1);
      need("an ENABLE clear after the PES word of an enabled wedge", phase_enable[1][3], 1);
      need("an ENABLE set after the PES word of a disabled wedge", phase_enable[0][3], 1);
      close("RRO register writes");
    end

    // Closest wedge spacing, one word taken at a time
    if (rro_mode == "spacing") begin
      play_tight(total);
      $display("[servo] %0d commands with one waiting: %0d taken in the cycle ready is due, %0d waited for an older wedge, %0d with both words of the last wedge held",
               tight_count, tight_exact, tight_waited, tight_full);
      need("a command taken at the closest spacing", tight_exact, total / 4);
      need("a command taken with both words of the last wedge held", tight_full, 3);
      need("a command that waited for an older wedge's words", tight_waited, 2);
      close("RRO spacing");
    end

    // Reset of clk in each gap of a wedge
    if (rro_mode == "reset") begin
      for (int k = 0; k < 6; k++) begin
        reset_in_gap(k % 3);
        set_rro(1'b1, 12);
        play(SC_RRO, nominal_format(), 0);
        wait_cycles(20);
      end
      need("a clk reset before the PES word", reset_gaps[0], 2);
      need("a clk reset between the PES and RRO words", reset_gaps[1], 2);
      need("a clk reset after the RRO word", reset_gaps[2], 2);
      need("a PES word first after the reset", reset_first_pes, 6);
      close("RRO reset");
    end

    // RRO values at the low-SNR noise
    if (rro_mode == "lowsnr") begin
      play_rro_low_snr(total);
      wait (expq.size() == 0);
      $display("[servo] RRO at 50 LSB rms noise: %0d wedges, %0d servo marks missed, %0d RRO marks missed, %0d fields decoded",
               total, low_servo_miss, low_rro_nomark, low_decoded);
      $display("[servo] RRO value errors at low SNR: read %0d, write %0d of %0d fields, %0d with a parity flag, %0d wrong with parity holding, %0d low confidence",
               low_read_errors, low_write_errors, low_decoded, low_flags, low_silent, low_rro_low);
      need("an RRO field decoded at low SNR", low_decoded, total / 4);
      need("an RRO word with the low-confidence flag at low SNR", low_rro_low, 1);
      close("RRO low SNR");
    end
    if (rro_mode != "") begin
      fail($sformatf("unknown +rro=%s", rro_mode));
      close("RRO");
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
      sv_gate = 1'b0;
      expq.delete();
      head_since = -1;
      wait_cycles(3);
      if (cmd_rdy || m_servo_tvalid) begin
        fail("port active in reset");
      end
      @(negedge clk);
      rst_n = 1'b1;
      wait_cycles(300 / LANES + 20);
      if (m_servo_tvalid) begin
        fail("stale result word after reset");
      end
      play(SC_RESET, nominal_format(), 0);
      wait_cycles(200);
    end
    m_servo_tready <= 1'b1;
    wait_cycles(400);

    if (expq.size() != 0) begin
      fail($sformatf("%0d commands without a result word", expq.size()));
    end
    if (outcome[SC_MISSING][1] < 3) begin
      fail($sformatf("too few missing-mark results: %0d", outcome[SC_MISSING][1]));
    end
    if (outcome[SC_LOWCONF][2] < 3) begin
      fail($sformatf("too few low-confidence results: %0d", outcome[SC_LOWCONF][2]));
    end
    if (outcome[SC_NOMINAL][0] < 10) begin
      fail($sformatf("too few nominal results: %0d", outcome[SC_NOMINAL][0]));
    end
    if (outcome[SC_RESET][0] < 3) begin
      fail($sformatf("too few wedges after a reset: %0d", outcome[SC_RESET][0]));
    end
    if (held_checks < 2) begin
      fail($sformatf("too few held-queue checks: %0d", held_checks));
    end
    if (latency_checks < 10) begin
      fail($sformatf("too few latency checks: %0d", latency_checks));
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
    repeat (1000000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

module tb_kkp_servo_large;
  tb_kkp_servo_core #(.LANES(8)) u_tb ();
endmodule

module tb_kkp_servo_small;
  tb_kkp_servo_core #(.LANES(4)) u_tb ();
endmodule
