// ============================================================================
// tb_kkp_sdet.sv : soft-detector testbench against the C reference
// ============================================================================

`timescale 1ns / 1ps

`ifndef KKP_SDET_LANES
`define KKP_SDET_LANES 8
`endif

module tb_kkp_sdet;

  localparam int LANES = `KKP_SDET_LANES;
  localparam int LAT = (LANES == 8) ? 128 : 148;
  localparam int HIST = 256;
  localparam int SNRS = 4;

  // A half of the bauds-after store is written again for window w+16 at
  // least this many cycles after the backward warm-up of window w last read it
  localparam int AFTER_MARGIN = 28;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sdet_seed(int seed);
  import "DPI-C" function int sdet_rand(int range);
  import "DPI-C" function void sdet_frag_new(
    int  n,
    int  tgt,
    real sigma,
    real color,
    int  spans,
    int  priors
  );
  import "DPI-C" function int sdet_bit(int i);
  import "DPI-C" function int sdet_smp(int i);
  import "DPI-C" function int sdet_era(int i);
  import "DPI-C" function int sdet_prior(int i);
  import "DPI-C" function int sdet_llr(int i);
  import "DPI-C" function void sdet_ref_reset();
  import "DPI-C" function void sdet_ref_write(
    int idx,
    int data
  );
  import "DPI-C" function void sdet_ref_run(int tgt);
  import "DPI-C" function void sdet_ref_latch(int tgt);
  import "DPI-C" function void sdet_ref_run_latched();
  import "DPI-C" function int sdet_float_errors(int tgt);
`ifdef KKP_SDET_MODEL
  import "DPI-C" function int sdet_model_compare();
`endif

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n = 1'b1;
  logic               pk_vld = 1'b0;
  logic [        3:0] pk_cnt = '0;
  logic [LANES*8-1:0] pk_smp = '0;
  logic [  LANES-1:0] pk_era = '0;
  logic               pk_sof = 1'b0;
  logic               pk_eof = 1'b0;
  logic [       23:0] eq_tgt = '0;
  logic [LANES*6-1:0] sd_prior = '0;
  logic               cfg_np_wr = 1'b0;
  logic [       31:0] cfg_np_idx = '0;
  logic [       31:0] cfg_np_data = '0;
  wire                sd_vld;
  wire  [        3:0] sd_cnt;
  wire  [LANES*6-1:0] sd_llr;
  wire                sd_sof;
  wire                sd_eof;

  always #1.5 clk = ~clk;

  kkp_sdet #(
      .LANES(LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pk_vld     (pk_vld),
      .pk_cnt     (pk_cnt),
      .pk_smp     (pk_smp),
      .pk_era     (pk_era),
      .pk_sof     (pk_sof),
      .pk_eof     (pk_eof),
      .eq_tgt     (eq_tgt),
      .sd_prior   (sd_prior),
      .cfg_np_wr  (cfg_np_wr),
      .cfg_np_idx (cfg_np_idx),
      .cfg_np_data(cfg_np_data),
      .sd_vld     (sd_vld),
      .sd_cnt     (sd_cnt),
      .sd_llr     (sd_llr),
      .sd_sof     (sd_sof),
      .sd_eof     (sd_eof)
  );

  // ---------------------------------------------------------------------------
  // Expected groups, by input cycle
  // ---------------------------------------------------------------------------
  // The driver sets the drv_* record with the pins; the monitor files it under
  // the cycle in which the DUT samples it.
  bit                   drv_vld = 0;
  int                   drv_cnt = 0;
  bit                   drv_sof = 0;
  bit                   drv_eof = 0;
  int                   drv_snr = 0;
  logic   [LANES*8-1:0] drv_llr = '0;
  logic   [  LANES-1:0] drv_bit = '0;
  logic   [  LANES-1:0] drv_era = '0;

  bit                   h_vld                 [HIST];
  int                   h_cnt                 [HIST];
  bit                   h_sof                 [HIST];
  bit                   h_eof                 [HIST];
  int                   h_snr                 [HIST];
  int                   h_llr                 [HIST] [LANES];
  bit                   h_bit                 [HIST] [LANES];
  bit                   h_era                 [HIST] [LANES];

  longint               cyc = 0;
  int                   errors = 0;
  longint               llr_checked = 0;
  longint               groups_checked = 0;
  longint               ber_bits              [SNRS];
  longint               ber_errs              [SNRS];
  longint               float_errs            [SNRS];
  longint               nonzero = 0;
  int                   model_frags = 0;
  longint               queue_cycles = 0;

  // Short-fragment runs: the reference latches its set when the DUT samples
  // pk_sof, and table writes reach it when the DUT samples them
  int                   short_mode = 0;
  bit                   short_dense = 0;
  int                   mon_pos = 0;
  int                   win_total = 0;
  longint               win_cyc               [  64];
  longint               sof_in = 0;
  longint               eof_out = 0;
  longint               max_in_flight = 0;
  longint               deep_cycles = 0;
  longint               wrap_reach = 0;
  int                   frags_after_write = 0;
  int                   tgt_changes = 0;
  bit                   wr_since_sof = 0;
  logic   [       23:0] last_tgt = '0;

  // Handover runs: each fragment's set differs from that of every fragment
  // whose window precedes one of its own on an engine. Sets as sampled, by
  // fragment, and the fragment and length of each window number.
  int                   pairs_mode = 0;
  bit     [       31:0] mon_word              [   9];
  bit     [       31:0] frag_word             [  64] [    9];
  int                   frag_tgt              [  64];
  longint               win_frag              [  32];
  int                   win_len               [  32];
  bit                   eng_seen              [   8];
  longint               eng_cyc               [   8];
  longint               eng_frag              [   8];
  int                   eng_len               [   8];
  longint               handovers = 0;
  longint               handover_tails = 0;
  longint               handover_same = 0;
  longint               after_reuse = 0;
  longint               after_margin = 1000;

  initial begin
    for (int i = 0; i < HIST; i++) h_vld[i] = 0;
    for (int e = 0; e < 8; e++) eng_seen[e] = 0;
    for (int s = 0; s < SNRS; s++) begin
      ber_bits[s]   = 0;
      ber_errs[s]   = 0;
      float_errs[s] = 0;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, what);
  endtask

  always @(posedge clk) begin
    int slot;
    int past;
    cyc <= cyc + 1;
    slot = int'(cyc % HIST);
    past = int'((cyc + HIST - LAT) % HIST);

    if (!rst_n) begin
      for (int i = 0; i < HIST; i++) h_vld[i] = 0;
      if (sd_vld) fail("sd_vld during reset");
    end else begin
      // output check against the group that entered LAT cycles ago
      if (sd_vld !== h_vld[past]) begin
        fail($sformatf("sd_vld %0b, expected %0b", sd_vld, h_vld[past]));
      end else if (sd_vld) begin
        groups_checked++;
        if (sd_cnt != h_cnt[past]) fail($sformatf("sd_cnt %0d, expected %0d", sd_cnt, h_cnt[past]));
        if (sd_sof != h_sof[past]) fail($sformatf("sd_sof %0b, expected %0b", sd_sof, h_sof[past]));
        if (sd_eof != h_eof[past]) fail($sformatf("sd_eof %0b, expected %0b", sd_eof, h_eof[past]));
        for (int l = 0; l < LANES; l++) begin
          int got;
          got = $signed(sd_llr[l*6+:6]);
          if (l < h_cnt[past]) begin
            llr_checked++;
            if (got != 0) nonzero++;
            if (got != h_llr[past][l])
              fail($sformatf("lane %0d LLR %0d, expected %0d", l, got, h_llr[past][l]));
            if (!h_era[past][l]) begin
              ber_bits[h_snr[past]]++;
              if ((got > 0) != h_bit[past][l]) ber_errs[h_snr[past]]++;
            end
          end else if (got != 0) begin
            fail($sformatf("lane %0d beyond the count carries LLR %0d", l, got));
          end
        end
      end else if (sd_sof || sd_eof || sd_cnt != 0) begin
        fail("markers without sd_vld");
      end

      h_vld[slot] = drv_vld;
      h_cnt[slot] = drv_cnt;
      h_sof[slot] = drv_sof;
      h_eof[slot] = drv_eof;
      h_snr[slot] = drv_snr;
      for (int l = 0; l < LANES; l++) begin
        h_llr[slot][l] = int'($signed(drv_llr[l*8+:8]));
        h_bit[slot][l] = drv_bit[l];
        h_era[slot][l] = drv_era[l];
      end
      if (short_mode != 0) short_sample(slot);
    end
  end

  // Sampled fragment start, group and table write, in the DUT's own order
  function automatic void short_sample(input int slot);
    if (pk_vld && pk_sof) begin
      if (wr_since_sof) frags_after_write++;
      if (eq_tgt != last_tgt) tgt_changes++;
      wr_since_sof = 0;
      last_tgt = eq_tgt;
      sdet_ref_latch(int'(eq_tgt));
      sdet_ref_run_latched();
      for (int i = 0; i < 9; i++) frag_word[sof_in%64][i] = mon_word[i];
      frag_tgt[sof_in%64] = int'(eq_tgt);
      mon_pos = 0;
      sof_in++;
    end
    if (pk_vld) begin
      if (pk_sof || mon_pos % 32 == 0) begin
        if (win_total >= 32 && cyc - win_cyc[(win_total-32)%64] < LAT) wrap_reach++;
        win_cyc[win_total%64]  = cyc;
        win_frag[win_total%32] = sof_in - 1;
        win_len[win_total%32]  = 0;
        win_total++;
      end
      win_len[(win_total-1)%32] += int'(pk_cnt);
      for (int l = 0; l < LANES; l++) h_llr[slot][l] = (l < pk_cnt) ? sdet_llr(mon_pos + l) : 0;
      mon_pos += int'(pk_cnt);
    end
    if (cfg_np_wr) begin
      sdet_ref_write(int'(cfg_np_idx), int'(cfg_np_data));
      if (cfg_np_idx[3:0] <= 4'd8) mon_word[cfg_np_idx[3:0]] = cfg_np_data;
      wr_since_sof = 1;
    end
    if (sd_vld && sd_eof) eof_out++;
    if (sof_in - eof_out > max_in_flight) max_in_flight = sof_in - eof_out;
    if (sof_in - eof_out > 2) deep_cycles++;
  endfunction

  // Table words as the detector holds them after reset
  function automatic void mon_table_reset();
    mon_word = '{
        32'h19F00A,
        32'h01EA02,
        32'h01ED00,
        32'h07E7FE,
        32'h0BE7FF,
        32'h00ECFF,
        32'h00EA01,
        32'h15EF08,
        32'h000070
    };
  endfunction

  // Patterns, shifts and target of two fragments all differ
  function automatic bit sets_differ(input longint a, input longint b);
    bit table_differs = 0;
    for (int i = 0; i < 8; i++) begin
      if (frag_word[a%64][i][23:0] != frag_word[b%64][i][23:0]) table_differs = 1;
    end
    return table_differs && frag_word[a%64][8][6:4] != frag_word[b%64][8][6:4] &&
        frag_tgt[a%64] != frag_tgt[b%64];
  endfunction

  // Engine start: a window of another fragment 32 cycles after the previous
  // start is a handover. The earlier window's LLRs from baud 24 on are formed
  // after the later window's forward recursion has begun reading.
  function automatic void engine_start(input int e, input int w);
    longint frag = win_frag[w];
    if (eng_seen[e] && cyc - eng_cyc[e] == 32 && frag != eng_frag[e]) begin
      handovers++;
      if (!sets_differ(eng_frag[e], frag)) handover_same++;
      else if (eng_len[e] > 24) handover_tails++;
    end
    eng_seen[e] = 1;
    eng_cyc[e]  = cyc;
    eng_frag[e] = frag;
    eng_len[e]  = win_len[w];
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  int seed = 1;
  int frags = 40;
  int ber_mode = 0;
  int priors = 0;
  int reset_mid = 0;
  int max_cycles = 400000;
  int ber_ctl = -1;
  real snr_db[SNRS] = '{8.0, 10.0, 12.0, 14.0};

  task automatic idle();
    drv_vld   <= 0;
    drv_cnt   <= 0;
    drv_sof   <= 0;
    drv_eof   <= 0;
    pk_vld    <= 1'b0;
    pk_cnt    <= '0;
    pk_sof    <= 1'b0;
    pk_eof    <= 1'b0;
    pk_smp    <= '0;
    pk_era    <= '0;
    sd_prior  <= '0;
    cfg_np_wr <= 1'b0;
  endtask

  task automatic table_write(input int idx, input int data);
    cfg_np_wr   <= 1'b1;
    cfg_np_idx  <= idx;
    cfg_np_data <= data;
    if (short_mode == 0) sdet_ref_write(idx, data);
  endtask

  task automatic random_write();
    if (sdet_rand(6) == 0) table_write(8 + 16 * sdet_rand(3), sdet_rand(8) | (sdet_rand(8) << 4));
    else table_write(sdet_rand(16) | (sdet_rand(4) == 0 ? 32'h100 : 0), random_entry());
  endtask

  function automatic int random_entry();
    int p1 = sdet_rand(97) - 48;
    int p2 = sdet_rand(65) - 32;
    int b = sdet_rand(4) == 0 ? 0 : sdet_rand(256);
    if (sdet_rand(8) == 0) p1 = sdet_rand(2) ? 127 : -128;
    if (sdet_rand(8) == 0) p2 = sdet_rand(2) ? 127 : -128;
    return (b << 16) | ((p2 & 255) << 8) | (p1 & 255) | (sdet_rand(256) << 24);
  endfunction

  // One fragment: data, table updates, groups with random gaps
  task automatic run_fragment(input int n, input int tgt, input real sigma, input real color,
                              input int spans, input int with_priors, input int gaps,
                              input int snr_index, input int writes, input int first_now = 0);
    int pos;
    int since_sof;
    int gap;
    logic [LANES*8-1:0] smp_v;
    logic [LANES-1:0] era_v;
    logic [LANES*6-1:0] prior_v;
    logic [LANES*8-1:0] llr_v;
    logic [LANES-1:0] bit_v;
    logic [LANES-1:0] erab_v;

    // table writes ahead of the fragment
    for (int w = 0; w < writes; w++) begin
      @(posedge clk);
      idle();
      if (sdet_rand(6) == 0) table_write(8 + 16 * sdet_rand(3), sdet_rand(8) | (sdet_rand(8) << 4));
      else table_write(sdet_rand(16) | (sdet_rand(4) == 0 ? 32'h100 : 0), random_entry());
    end

    sdet_frag_new(n, tgt, sigma, color, spans, with_priors);
    if (short_mode == 0) sdet_ref_run(tgt);
`ifdef KKP_SDET_MODEL
    begin
      int diff;
      diff = sdet_model_compare();
      if (diff < 0) fail("chain model comparison asked for a fragment with priors");
      else if (diff > 0)
        fail($sformatf("chain model differs from the reference on %0d of %0d LLRs", diff, n));
      else model_frags++;
    end
`endif

    pos = 0;
    since_sof = 0;
    while (pos < n) begin
      int cnt;
      if (!(first_now != 0 && pos == 0)) @(posedge clk);
      idle();
      cnt = (n - pos < LANES) ? n - pos : LANES;
      pk_vld  <= 1'b1;
      pk_cnt  <= cnt;
      pk_sof  <= (pos == 0);
      pk_eof  <= (pos + cnt == n);
      eq_tgt  <= (pos == 0) ? tgt[23:0] : 24'(sdet_rand(1 << 24));
      drv_vld <= 1;
      drv_cnt <= cnt;
      drv_sof <= (pos == 0);
      drv_eof <= (pos + cnt == n);
      drv_snr <= snr_index;
      for (int l = 0; l < LANES; l++) begin
        if (l < cnt) begin
          smp_v[l*8+:8]   = 8'(sdet_smp(pos + l));
          era_v[l]        = 1'(sdet_era(pos + l));
          prior_v[l*6+:6] = 6'(sdet_prior(pos + l));
          llr_v[l*8+:8]   = 8'(sdet_llr(pos + l));
          bit_v[l]        = 1'(sdet_bit(pos + l));
          erab_v[l]       = 1'(sdet_era(pos + l));
        end else begin
          smp_v[l*8+:8]   = 8'(sdet_rand(256));
          era_v[l]        = 1'(sdet_rand(2));
          prior_v[l*6+:6] = 6'(sdet_rand(64));
          llr_v[l*8+:8]   = 8'd0;
          bit_v[l]        = 0;
          erab_v[l]       = 1;
        end
      end
      pk_smp   <= smp_v;
      pk_era   <= era_v;
      sd_prior <= prior_v;
      drv_llr  <= llr_v;
      drv_bit  <= bit_v;
      drv_era  <= erab_v;
      // a write in the group's cycle, the start cycle included, applies later
      if ((writes > 0 || short_mode != 0) && sdet_rand(short_mode != 0 ? 8 : 40) == 0)
        table_write(sdet_rand(pairs_mode != 0 ? 8 : 9), random_entry());
      pos += cnt;
      since_sof++;
      gap = gaps ? sdet_rand(3) : 0;
      if (pos < n) begin
        repeat (gap) begin
          @(posedge clk);
          idle();
          since_sof++;
        end
      end
    end

    if (pairs_mode != 0) begin
      // the gap and its writes come with the next fragment
    end else if (short_mode != 0) begin
      // next pk_sof four or more cycles after pk_eof, with table writes and
      // target changes in between
      gap = short_dense ? 3 : 3 + ((sdet_rand(4) == 0) ? sdet_rand(40) : sdet_rand(3));
      repeat (gap) begin
        @(posedge clk);
        idle();
        if (sdet_rand(4) == 0) random_write();
        if (sdet_rand(2) == 0) eq_tgt <= 24'(sdet_rand(1 << 24));
      end
    end else begin
      // keep pk_sof groups LAT cycles apart and four cycles after pk_eof
      gap = 4 + sdet_rand(6);
      if (since_sof + gap < LAT) gap = LAT - since_sof;
      repeat (gap) begin
        @(posedge clk);
        idle();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Handover runs
  // ---------------------------------------------------------------------------
  int drv_next_win = 0;
  int drv_win_shift[64];

  // Fragment of n bauds after a gap of three or more cycles, which writes a
  // shift R unlike that of any earlier fragment owning the window eight before
  // one of the new windows, then a new pattern entry
  task automatic handover_fragment(input int n_in, input int idle_cycles);
    int n = n_in;
    int windows;
    bit used[8];
    int free_count;
    int shift;
    int tgt;

    for (int attempt = 0; attempt < 2; attempt++) begin
      windows = (n + 31) / 32;
      for (int r = 0; r < 8; r++) used[r] = 0;
      for (int k = 0; k < windows && k < 8; k++) begin
        if (drv_next_win + k - 8 >= 0) used[drv_win_shift[(drv_next_win+k-8)%64]] = 1;
      end
      free_count = 0;
      for (int r = 0; r < 8; r++) free_count += used[r] ? 0 : 1;
      if (free_count > 0) break;
      n = 1 + sdet_rand(32);
    end
    shift = sdet_rand(8);
    while (used[shift]) shift = (shift + 1) % 8;
    for (int k = 0; k < windows; k++) drv_win_shift[(drv_next_win+k)%64] = shift;
    drv_next_win += windows;

    for (int c = 0; c < idle_cycles; c++) begin
      @(posedge clk);
      idle();
      eq_tgt <= 24'(sdet_rand(1 << 24));
      if (c == 0) table_write(8, (shift << 4) | sdet_rand(2));
      if (c == 1) table_write(sdet_rand(8), random_entry());
    end

    tgt = (((sdet_rand(81) - 40) & 255) << 16) | (((sdet_rand(121) - 40) & 255) << 8) |
        ((sdet_rand(60) + 8) & 255);
    run_fragment(n, tgt, 1.0 + sdet_rand(20), (sdet_rand(3) == 0) ? 0.6 : 0.0, sdet_rand(2),
                 sdet_rand(2), (sdet_rand(4) == 0), 0, 0);
  endtask

  task automatic do_reset(input int cycles);
    #0.4 rst_n = 1'b0;
    sdet_ref_reset();
    idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int  tgt;
    int  n;
    real sigma;
    real energy;

    #0.1 rst_n = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frags=%d", frags));
    void'($value$plusargs("ber=%d", ber_mode));
    void'($value$plusargs("priors=%d", priors));
    void'($value$plusargs("reset_mid=%d", reset_mid));
    void'($value$plusargs("cycles=%d", max_cycles));
    void'($value$plusargs("ber_ctl=%h", ber_ctl));
    void'($value$plusargs("short=%d", short_mode));
    void'($value$plusargs("pairs=%d", pairs_mode));
    if (pairs_mode != 0) short_mode = 1;
    mon_table_reset();
    sdet_seed(seed);
    sdet_ref_reset();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (ber_mode != 0) begin
      // white noise through a fixed target
      tgt = (16 << 16) | (48 << 8) | 32;
      energy = 32.0 * 32.0 + 48.0 * 48.0 + 16.0 * 16.0;
      if (ber_ctl >= 0) begin
        @(posedge clk);
        table_write(8, ber_ctl);
        @(posedge clk);
        idle();
      end
      for (int s = 0; s < SNRS; s++) begin
        sigma = $sqrt(energy / (10.0 ** (snr_db[s] / 10.0)));
        for (int f = 0; f < frags; f++) begin
          run_fragment(4096, tgt, sigma, 0.0, 0, 0, 1, s, 0);
          float_errs[s] += sdet_float_errors(tgt);
        end
      end
    end else if (pairs_mode != 0) begin
      // a long fragment, then either another at once or seven single groups
      // and a last fragment, each four cycles after the previous end, so that
      // windows of both sets run back to back on an engine
      for (int f = 0; f < frags; f++) begin
        int tail;
        int pause;
        int last_kind;
        tail  = (sdet_rand(2) == 0) ? 1 + sdet_rand(LANES) : 25 + sdet_rand(8);
        pause = (sdet_rand(4) == 0) ? sdet_rand(60) : 0;
        handover_fragment(32 * (6 + sdet_rand(25)) + tail, 3 + pause);
        if (sdet_rand(2) == 0) begin
          repeat (7) handover_fragment(1 + sdet_rand(LANES), 3);
        end
        last_kind = sdet_rand(3);
        case (last_kind)
          0: n = 1 + sdet_rand(LANES);
          1: n = 1 + sdet_rand(96);
          default: n = 200 + sdet_rand(800);
        endcase
        handover_fragment(n, 3);
      end
      @(posedge clk);
      idle();
    end else if (short_mode != 0) begin
      // fragments of one to eight groups, half of them with priors, now and
      // then a long one, and in every third run of 40 only single groups four
      // cycles apart
      for (int f = 0; f < frags; f++) begin
        if (f % 40 == 0) short_dense = (sdet_rand(3) == 0);
        tgt = (sdet_rand(4) == 0) ? 32'h10_30_20 : (((sdet_rand(81) - 40) & 255) << 16) |
            (((sdet_rand(121) - 40) & 255) << 8) | ((sdet_rand(60) + 8) & 255);
        if (short_dense) n = 1 + sdet_rand(LANES);
        else n = (sdet_rand(16) == 0) ? 200 + sdet_rand(800) : 1 + sdet_rand(8 * LANES);
        sigma = 1.0 + sdet_rand(20);
        run_fragment(n, tgt, sigma, (sdet_rand(3) == 0) ? 0.6 : 0.0, sdet_rand(2), sdet_rand(2),
                     sdet_rand(2), 0, 0);
      end
    end else begin
      for (int f = 0; f < frags; f++) begin
        // reset in mid-fragment, then a table write or a fragment start in
        // the first cycle after it
        if (reset_mid != 0 && f > 0 && f % 7 == 3) begin
          fork
            begin
              run_fragment(600, 32'h10_30_20, 4.0, 0.0, 1, priors, 1, 0, 0);
            end
            begin
              repeat (40 + sdet_rand(60)) @(posedge clk);
            end
          join_any
          disable fork;
          do_reset(1 + sdet_rand(4));
          if (f % 2 == 0) begin
            table_write(sdet_rand(8), random_entry());
          end else begin
            run_fragment(100 + sdet_rand(300), 32'h10_30_20, 4.0, 0.0, 1, priors, 1, 0, 0, 1);
          end
        end
        tgt = (sdet_rand(2) == 0) ? 32'h10_30_20 : (((sdet_rand(81) - 40) & 255) << 16) |
            (((sdet_rand(121) - 40) & 255) << 8) | ((sdet_rand(60) + 8) & 255);
        if (sdet_rand(12) == 0) tgt = 32'h80_80_80;
        case (sdet_rand(
            8
        ))
          0: n = 1 + sdet_rand(8);
          1: n = 32 * (1 + sdet_rand(4));
          2: n = 64 + sdet_rand(70);
          default: n = 200 + sdet_rand(1800);
        endcase
        sigma = 1.0 + sdet_rand(20);
        if (sdet_rand(10) == 0) sigma = 60.0;
        run_fragment(n, tgt, sigma, (sdet_rand(3) == 0) ? 0.6 : 0.0, sdet_rand(4), priors,
                     sdet_rand(2), 0, sdet_rand(5));
      end
    end

    repeat (LAT + 20) @(posedge clk);

    if (llr_checked == 0) fail("no LLR was checked");
`ifdef KKP_SDET_MODEL
    if (model_frags == 0) fail("no fragment was compared with the chain model");
    $display("sdet: %0d fragments agree with the chain model", model_frags);
`endif
    if (nonzero == 0) fail("every LLR was zero");
    if (short_mode != 0) begin
      $display(
          "sdet: short fragments=%0d in flight max=%0d cycles above two=%0d after a write=%0d new targets=%0d window reuse within LAT=%0d",
          sof_in, max_in_flight, deep_cycles, frags_after_write, tgt_changes, wrap_reach);
      if (deep_cycles == 0) fail("never more than two fragments in flight");
      if (frags_after_write == 0) fail("no fragment followed a table write");
      if (tgt_changes == 0) fail("no fragment changed the target");
      if (pairs_mode == 0 && LANES == 4 && wrap_reach == 0)
        fail("no window number came back within the latency");
      $display(
          "sdet: handovers=%0d with a full tail=%0d with one set=%0d bauds-after reuses=%0d least margin=%0d",
          handovers, handover_tails, handover_same, after_reuse, after_margin);
    end
    if (pairs_mode != 0) begin
      if (handover_tails == 0)
        fail("no window of another set followed a full window on its engine");
      if (handover_same != 0) fail($sformatf("%0d handovers kept one set", handover_same));
      if (after_reuse == 0) fail("no bauds-after entry was written again");
      if (after_margin < AFTER_MARGIN)
        fail($sformatf("bauds-after entry written %0d cycles after its last read", after_margin));
    end
    $display("sdet: LANES=%0d groups=%0d llrs=%0d nonzero=%0d queue=%0d errors=%0d", LANES,
             groups_checked, llr_checked, nonzero, queue_cycles, errors);
    if (ber_mode != 0) begin
      for (int s = 0; s < SNRS; s++) begin
        $display(
            "MEASURED sdet_ber_float_%0ddb_l%0d %e (%0d of %0d bits; floating-point detector over whole fragments)",
            int'(snr_db[s]), LANES, real'(float_errs[s]) / real'(ber_bits[s]), float_errs[s],
            ber_bits[s]);
        $display(
            "MEASURED sdet_ber_%0ddb_l%0d %e (%0d of %0d bits; SNR is mean ideal power over noise power)",
            int'(snr_db[s]), LANES, real'(ber_errs[s]) / real'(ber_bits[s]), ber_errs[s],
            ber_bits[s]);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Coverage of the engine queue
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < 8; e++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n && dut.g_engine[e].u_engine.pend_vld) queue_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine starts and bauds-after reuse
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < 8; e++) begin : g_probe
    longint last_read[2];
    bit     armed    [2] = '{0, 0};

    always @(posedge clk) begin
      if (!rst_n) begin
        armed[0] = 0;
        armed[1] = 0;
      end else if (short_mode != 0) begin
        if (dut.g_engine[e].u_engine.a_act && dut.g_engine[e].u_engine.a_step == 5'd0)
          engine_start(e, int'(dut.g_engine[e].u_engine.a_desc[17:13]));
        for (int h = 0; h < 2; h++) begin
          if (armed[h] && ((dut.g_engine[e].u_engine.next_blk &&
                            dut.g_engine[e].u_engine.win_dn1[3] == h) ||
                           (dut.g_engine[e].u_engine.next_tail &&
                            dut.g_engine[e].u_engine.wr_win[3] == h))) begin
            after_reuse++;
            if (cyc - last_read[h] < after_margin) after_margin = cyc - last_read[h];
            armed[h] = 0;
          end
        end
        if (dut.g_engine[e].u_engine.a_last) begin
          last_read[dut.g_engine[e].u_engine.gen_a] = cyc;
          armed[dut.g_engine[e].u_engine.gen_a] = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cyc > max_cycles) $fatal(1, "watchdog: %0d cycles", cyc);
  end

endmodule
