// ============================================================================
// tb_kkp_sbuf_store.sv : averaging store, staging and combine testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_kkp_sbuf_store;

  localparam int COLS = 96;
  localparam int ROWS = 384;
  localparam int LLR_W = 6;
  localparam int SUM_W = 9;
  localparam int COL_W = ROWS * LLR_W;
  localparam int STORE_W = ROWS * SUM_W;
  localparam int SWEEP_MIN = 2 * COLS;
  localparam int SWEEP_MAX = 200;
  localparam int HANG = 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;

  logic               sg_clr = 1'b0;
  logic               sg_wr = 1'b0;
  logic [        6:0] sg_wr_col = '0;
  logic [  COL_W-1:0] sg_wr_data = '0;
  wire                sg_rd;
  wire  [        6:0] sg_rd_col;
  wire  [  COL_W-1:0] sg_rd_data;

  logic               ld_rd = 1'b0;
  logic [        6:0] ld_col = '0;
  wire  [STORE_W-1:0] st_rdata;
  logic               sw_start = 1'b0;
  logic [       47:0] sw_lba = '0;
  wire                sw_busy;
  wire                sw_done;
  wire                sw_updated;
  wire                sw_full;
  logic               em_req = 1'b0;
  logic [       47:0] em_lba = '0;
  logic               av_clr = 1'b0;
  logic               av_hold = 1'b0;
  wire  [        3:0] av_reads;
  wire  [       47:0] av_lba;
  wire                av_clr_pend;

  logic               cb_vld = 1'b0;
  logic [        2:0] cb_shift = '0;
  logic               cb_use = 1'b0;
  logic [  COL_W-1:0] cb_slot = '0;
  logic [        6:0] cb_col = '0;
  wire                dl_vld;
  wire  [  COL_W-1:0] dl_data;

  always #1.5 clk = ~clk;

  kkp_sbuf_stage #(
      .COLS(COLS)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .sg_clr    (sg_clr),
      .sg_wr     (sg_wr),
      .sg_wr_col (sg_wr_col),
      .sg_wr_data(sg_wr_data),
      .sg_rd     (sg_rd),
      .sg_rd_col (sg_rd_col),
      .sg_rd_data(sg_rd_data)
  );

  kkp_sbuf_store #(
      .COLS(COLS)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .ld_rd      (ld_rd),
      .ld_col     (ld_col),
      .st_rdata   (st_rdata),
      .sw_start   (sw_start),
      .sw_lba     (sw_lba),
      .sw_busy    (sw_busy),
      .sw_done    (sw_done),
      .sw_updated (sw_updated),
      .sw_full    (sw_full),
      .sg_rd      (sg_rd),
      .sg_rd_col  (sg_rd_col),
      .sg_rd_data (sg_rd_data),
      .em_req     (em_req),
      .em_lba     (em_lba),
      .av_clr     (av_clr),
      .av_hold    (av_hold),
      .av_reads   (av_reads),
      .av_lba     (av_lba),
      .av_clr_pend(av_clr_pend)
  );

  kkp_sbuf_comb u_comb (
      .clk     (clk),
      .rst_n   (rst_n),
      .cb_vld  (cb_vld),
      .cb_shift(cb_shift),
      .cb_use  (cb_use),
      .cb_slot (cb_slot),
      .cb_store(st_rdata),
      .dl_vld  (dl_vld),
      .dl_data (dl_data)
  );

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------
  typedef enum int {
    CV_READS1,
    CV_READS2,
    CV_READS3,
    CV_READS4,
    CV_READS5,
    CV_READS6,
    CV_READS7,
    CV_READS8,
    CV_FULL,
    CV_LBA_CHANGE,
    CV_FRESH_SAME_LBA,
    CV_STAGE_EMPTY,
    CV_STAGE_PARTIAL,
    CV_SUM_MIN,
    CV_SUM_MAX,
    CV_CLR_SWEEP,
    CV_CLR_HOLD,
    CV_CLR_MERGE,
    CV_CLR_START,
    CV_CLR_IDLE,
    CV_EM_HIT,
    CV_EM_MISS,
    CV_EM_EMPTY,
    CV_SHIFT0,
    CV_SHIFT1,
    CV_SHIFT2,
    CV_SHIFT3,
    CV_SHIFT4,
    CV_SAT_HI,
    CV_SAT_LO,
    CV_TIE_POS,
    CV_TIE_NEG,
    CV_LOAD_RUN,
    CV_RESET_SWEEP,
    CV_RESET_LOAD,
    CV_FIRST_START,
    CV_FIRST_LOAD,
    CV_FIRST_WRITE,
    CV_COUNT
  } corner_t;

  int corner_hits[CV_COUNT];
  bit corner_need[CV_COUNT];

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  // Sums and staged LLRs as plain integers, from the combination and sweep
  // rules of the interface specification.
  int ref_sum[COLS][ROWS];
  bit ref_valid;  // store RAM holds ref_sum (false after a reset in mid-sweep)
  int ref_stage[COLS][ROWS];
  bit ref_written[COLS];
  int ref_reads;
  logic [47:0] ref_lba;
  bit ref_pend;
  bit ref_busy;
  bit exp_full;
  bit exp_fresh;
  logic [47:0] exp_lba;
  int step_len;
  int step_next_col;
  int cycle;
  int errors;
  int loads_checked;
  int sweeps_checked;

  typedef struct {
    int due;
    logic [COL_W-1:0] data;
  } load_exp_t;

  load_exp_t load_q[$];
  bit st_chk;
  int st_chk_col;

  function automatic int sext(logic [15:0] value, int width);
    int v;
    v = int'(value) & ((1 << width) - 1);
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  function automatic int floor_div(int x, int d);
    if (x >= 0) return x / d;
    return -((-x + d - 1) / d);
  endfunction

  // Combination of one row, with the corner counts it reaches
  function automatic int ref_combine(int s_val, int l_val, int shift, bit count);
    int v;
    int d;
    int q;
    v = s_val + l_val;
    d = 1 << shift;
    q = floor_div(v + d / 2 * (shift > 0 ? 1 : 0), d);
    if (count && shift > 0 && ((v % d + d) % d) == d / 2) begin
      if (v > 0) corner_hits[CV_TIE_POS]++;
      if (v < 0) corner_hits[CV_TIE_NEG]++;
    end
    if (q > 31) begin
      if (count) corner_hits[CV_SAT_HI]++;
      q = 31;
    end
    if (q < -31) begin
      if (count) corner_hits[CV_SAT_LO]++;
      q = -31;
    end
    return q;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic ref_reset();
    if (ref_busy) ref_valid = 1'b0;
    ref_reads = 0;
    ref_lba   = '0;
    ref_pend  = 1'b0;
    ref_busy  = 1'b0;
    for (int c = 0; c < COLS; c++) ref_written[c] = 1'b0;
    load_q.delete();
    st_chk = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Monitor: checks of cycle k, then the state after its edge
  // ---------------------------------------------------------------------------
  logic last_rst_n = 1'b0;
  bit   first_cycle;
  bit   busy_now;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (last_rst_n) begin
        if (ref_busy) corner_hits[CV_RESET_SWEEP]++;
        if (load_q.size() > 0 || cb_vld) corner_hits[CV_RESET_LOAD]++;
      end
      ref_reset();
      last_rst_n = rst_n;
    end else begin
      first_cycle = !last_rst_n;
      last_rst_n  = rst_n;
      if (first_cycle) begin
        if (sw_start) corner_hits[CV_FIRST_START]++;
        if (ld_rd) corner_hits[CV_FIRST_LOAD]++;
        if (sg_wr) corner_hits[CV_FIRST_WRITE]++;
      end

      // store state
      if (av_reads !== 4'(ref_reads))
        fail($sformatf("reads %0d, expected %0d", av_reads, ref_reads));
      if (av_lba !== ref_lba) fail($sformatf("LBA %h, expected %h", av_lba, ref_lba));
      if (av_clr_pend !== ref_pend)
        fail($sformatf("clear pending %b, expected %b", av_clr_pend, ref_pend));
      if (sw_busy !== ref_busy) fail($sformatf("busy %b, expected %b", sw_busy, ref_busy));
      if (sw_done && !ref_busy) fail("step end outside a step");

      // store column of the last load read
      if (st_chk && ref_valid) begin
        for (int r = 0; r < ROWS; r++) begin
          if (sext(16'(st_rdata[r*SUM_W+:SUM_W]), SUM_W) != ref_sum[st_chk_col][r]) begin
            fail($sformatf(
                 "store column %0d row %0d: %0d, expected %0d",
                 st_chk_col,
                 r,
                 sext(
                     16'(st_rdata[r*SUM_W+:SUM_W]), SUM_W
                 ),
                 ref_sum[st_chk_col][r]
                 ));
            break;
          end
        end
      end
      st_chk = ld_rd;
      st_chk_col = ld_col;

      // load data
      if (dl_vld) begin
        if (load_q.size() == 0) begin
          fail("load data with no load");
        end else begin
          load_exp_t e;
          e = load_q.pop_front();
          if (e.due != cycle) fail($sformatf("load data at cycle %0d, due at %0d", cycle, e.due));
          if (dl_data !== e.data) begin
            for (int r = 0; r < ROWS; r++) begin
              if (dl_data[r*LLR_W+:LLR_W] !== e.data[r*LLR_W+:LLR_W]) begin
                fail($sformatf(
                     "load row %0d: %0d, expected %0d",
                     r,
                     sext(
                         16'(dl_data[r*LLR_W+:LLR_W]), LLR_W
                     ),
                     sext(
                         16'(e.data[r*LLR_W+:LLR_W]), LLR_W
                     )
                     ));
                break;
              end
            end
          end
          loads_checked++;
        end
      end
      if (load_q.size() > 0 && load_q[0].due < cycle) begin
        fail("load data missing");
        void'(load_q.pop_front());
      end

      // combination of a load two cycles on
      if (cb_vld) begin
        load_exp_t e;
        e.due = cycle + 2;
        if (cb_use) begin
          corner_hits[CV_SHIFT0+cb_shift]++;
          if (!ref_valid) fail("testbench: combining load of an unknown store");
          for (int r = 0; r < ROWS; r++) begin
            e.data[r*LLR_W+:LLR_W] =
                6'(ref_combine(ref_sum[cb_col][r], sext(16'(cb_slot[r*LLR_W+:LLR_W]), LLR_W),
                               int'(cb_shift), 1'b1));
          end
        end else begin
          corner_hits[CV_SHIFT0]++;
          e.data = cb_slot;
        end
        load_q.push_back(e);
      end

      // staging region
      if (sg_clr) begin
        for (int c = 0; c < COLS; c++) ref_written[c] = 1'b0;
      end
      if (sg_wr) begin
        ref_written[sg_wr_col] = 1'b1;
        for (int r = 0; r < ROWS; r++)
        ref_stage[sg_wr_col][r] = sext(16'(sg_wr_data[r*LLR_W+:LLR_W]), LLR_W);
      end

      // step in progress: staging reads in column order, none in a full step
      if (ref_busy) begin
        step_len++;
        if (sg_rd) begin
          if (exp_full) fail("staging read in a full-store step");
          if (sg_rd_col != 7'(step_next_col))
            fail($sformatf("sweep read column %0d, expected %0d", sg_rd_col, step_next_col));
          step_next_col++;
        end
        if (!sw_done && step_len >= (exp_full ? 1 : SWEEP_MAX)) fail("step not ended in time");
      end else if (sg_rd) begin
        fail("staging read outside a step");
      end

      // step end
      busy_now = ref_busy;
      if (sw_done && ref_busy) begin
        if (exp_full) begin
          if (!sw_full || sw_updated) fail("full store: expected the full outcome");
          if (step_len != 1) fail($sformatf("full store ended after %0d cycles", step_len));
        end else begin
          int any;
          int all;
          if (sw_full || !sw_updated) fail("sweep: expected the updated outcome");
          if (step_len < SWEEP_MIN || step_len > SWEEP_MAX)
            fail($sformatf("sweep took %0d cycles", step_len));
          if (step_next_col != COLS) fail($sformatf("sweep read %0d columns", step_next_col));
          any = 0;
          all = 1;
          for (int c = 0; c < COLS; c++) begin
            if (ref_written[c]) any = 1;
            else all = 0;
            for (int r = 0; r < ROWS; r++) begin
              ref_sum[c][r] = (exp_fresh ? 0 : ref_sum[c][r]) + (ref_written[c] ? ref_stage[c][r] : 0);
              if (ref_sum[c][r] == -256) corner_hits[CV_SUM_MIN]++;
              if (ref_sum[c][r] == 248) corner_hits[CV_SUM_MAX]++;
            end
          end
          if (!any) corner_hits[CV_STAGE_EMPTY]++;
          if (any && !all) corner_hits[CV_STAGE_PARTIAL]++;
          if (exp_fresh && ref_reads > 0 && ref_lba != exp_lba) corner_hits[CV_LBA_CHANGE]++;
          if (exp_fresh && ref_reads == 0 && ref_lba == exp_lba) corner_hits[CV_FRESH_SAME_LBA]++;
          ref_reads = exp_fresh ? 1 : ref_reads + 1;
          ref_lba   = exp_lba;
          ref_valid = 1'b1;
          corner_hits[CV_READS1+ref_reads-1]++;
          sweeps_checked++;
        end
        ref_busy = 1'b0;
      end

      // clear and empty, which never meet a step end
      begin
        bit apply;
        apply = ref_pend && !busy_now && !av_hold && !sw_start;
        if (em_req) begin
          if (busy_now || sw_start) fail("testbench: empty request in a step");
          if (ref_reads > 0 && em_lba == ref_lba) begin
            corner_hits[CV_EM_HIT]++;
            ref_reads = 0;
          end else if (ref_reads > 0) begin
            corner_hits[CV_EM_MISS]++;
          end else begin
            corner_hits[CV_EM_EMPTY]++;
          end
        end
        if (av_clr) begin
          if (busy_now) corner_hits[CV_CLR_SWEEP]++;
          if (av_hold) corner_hits[CV_CLR_HOLD]++;
          if (ref_pend) corner_hits[CV_CLR_MERGE]++;
        end
        if (ref_pend && sw_start && !busy_now && !av_hold) corner_hits[CV_CLR_START]++;
        if (apply) begin
          if (sw_done) fail("testbench: clear at a step end");
          ref_reads = 0;
          ref_pend  = 1'b0;
        end else if (av_clr) begin
          if (!ref_pend && !busy_now && !av_hold) corner_hits[CV_CLR_IDLE]++;
          ref_pend = 1'b1;
        end
      end

      // step start
      if (sw_start) begin
        if (ref_busy) fail("testbench: step started in a step");
        exp_full      = (ref_reads == 8) && (sw_lba == ref_lba);
        exp_fresh     = (ref_reads == 0) || (sw_lba != ref_lba);
        exp_lba       = sw_lba;
        step_len      = 0;
        step_next_col = 0;
        if (exp_full) corner_hits[CV_FULL]++;
        ref_busy = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // Just after each rising edge the load of the last cycle moves to the
  // combine inputs and the pulses drop. Stimulus is set at the falling edge.
  logic             nx_vld = 1'b0;
  logic             nx_use = 1'b0;
  logic [      2:0] nx_shift = '0;
  logic [COL_W-1:0] nx_slot = '0;
  logic [      6:0] nx_col = '0;

  always @(posedge clk) begin
    #0.2;
    cb_vld   = nx_vld && rst_n;
    cb_use   = nx_use;
    cb_shift = nx_shift;
    cb_slot  = nx_slot;
    cb_col   = nx_col;
    nx_vld   = 1'b0;
    ld_rd    = 1'b0;
    sw_start = 1'b0;
    em_req   = 1'b0;
    av_clr   = 1'b0;
    sg_wr    = 1'b0;
    sg_clr   = 1'b0;
  end

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  // LLR values of a column: 0 random, 1 all -32, 2 all 31, 3 rows by extreme
  // group (first quarter -32, second 31, the rest random), 4 small values
  function automatic logic [COL_W-1:0] llr_column(int kind);
    logic [COL_W-1:0] data;
    int v;
    for (int r = 0; r < ROWS; r++) begin
      case (kind)
        1: v = -32;
        2: v = 31;
        3: v = (r < ROWS / 4) ? -32 : ((r < ROWS / 2) ? 31 : $signed($urandom_range(63)) - 32);
        4: v = $signed($urandom_range(6)) - 3;
        default: v = $signed($urandom_range(63)) - 32;
      endcase
      data[r*LLR_W+:LLR_W] = 6'(v);
    end
    return data;
  endfunction

  // A new owner: flags cleared, then the listed columns written in random order
  task automatic stage_fill(int kind, int percent);
    int order[$];
    tick();
    sg_clr = 1'b1;
    for (int c = 0; c < COLS; c++) order.push_back(c);
    order.shuffle();
    for (int i = 0; i < COLS; i++) begin
      if ($urandom_range(99) < percent) begin
        tick();
        sg_wr      = 1'b1;
        sg_wr_col  = 7'(order[i]);
        sg_wr_data = llr_column(kind);
      end
    end
  endtask

  // Store step; a clear at clr_at cycles after the start when not negative
  task automatic store_step(logic [47:0] lba, int clr_at, bit random_clears);
    int n;
    tick();
    sw_start = 1'b1;
    sw_lba = lba;
    n = 0;
    do begin
      tick();
      if (n == clr_at) av_clr = 1'b1;
      if (random_clears && $urandom_range(99) == 0) av_clr = 1'b1;
      n++;
      if (n > HANG) begin
        fail("step never ended");
        break;
      end
    end while (sw_busy || ref_busy);
  endtask

  // Shift of n = c + 1 reads, as the scheduler sets it
  function automatic int pass_shift(int reads);
    case (reads)
      0: return 0;
      1: return 1;
      2, 3: return 2;
      4, 5, 6, 7: return 3;
      default: return 4;
    endcase
  endfunction

  // Loads of count columns from first on, with random gaps; combining loads
  // only when the store is known
  task automatic loads(int first, int count, int use_percent, int shift, int slot_kind,
                       int gap_percent);
    for (int i = 0; i < count; i++) begin
      while ($urandom_range(99) < gap_percent) tick();
      tick();
      nx_vld   = 1'b1;
      nx_col   = 7'((first + i) % COLS);
      nx_use   = ref_valid && ($urandom_range(99) < use_percent);
      nx_shift = nx_use ? 3'((shift > 0) ? shift : $urandom_range(4, 1)) : 3'd0;
      nx_slot  = llr_column(slot_kind);
      ld_rd    = nx_use;
      ld_col   = nx_col;
      if (i > 0 && gap_percent == 0) corner_hits[CV_LOAD_RUN]++;
    end
    ticks(4);
  endtask

  // Every column read back through the load path, then combined as a pass would
  task automatic read_back();
    loads(0, COLS, 100, pass_shift(ref_reads), 0, 0);
  endtask

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    rst_n  = 1'b0;
    nx_vld = 1'b0;
    ticks(cycles);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequence
  // ---------------------------------------------------------------------------
  task automatic run_directed();
    logic [47:0] lba_a;
    logic [47:0] lba_b;
    lba_a = {$urandom, $urandom} & 48'hffff_ffff_ffff;
    lba_b = lba_a ^ 48'h8000_0000_0001;

    // one to eight reads of one LBA, with extreme rows
    stage_fill(3, 100);
    store_step(lba_a, -1, 0);
    read_back();
    loads(0, COLS, 0, 0, 0, 10);
    for (int s = 0; s <= 4; s++) loads(0, COLS, 100, s, 3, 10);
    for (int n = 2; n <= 8; n++) begin
      stage_fill(3, 90);
      store_step(lba_a, -1, 0);
      read_back();
      loads(0, COLS, 100, pass_shift(ref_reads), 3, 0);
      loads(0, COLS, 100, 0, 1, 20);
      loads(0, COLS, 100, 0, 2, 20);
    end
    for (int s = 1; s <= 4; s++) begin
      loads(0, COLS, 100, s, 1, 0);
      loads(0, COLS, 100, s, 2, 0);
    end

    // ninth read: full, store unchanged
    stage_fill(0, 100);
    store_step(lba_a, -1, 0);
    read_back();

    // another LBA, then an empty staging region
    stage_fill(0, 50);
    store_step(lba_b, -1, 0);
    read_back();
    stage_fill(0, 0);
    store_step(lba_b, -1, 0);
    read_back();

    // conditional empties: miss, hit, on an empty store
    tick();
    em_req = 1'b1;
    em_lba = lba_a;
    tick();
    em_req = 1'b1;
    em_lba = lba_b;
    tick();
    em_req = 1'b1;
    em_lba = lba_b;
    ticks(2);

    // empty store and the same LBA: a fresh sum
    stage_fill(4, 70);
    store_step(lba_b, -1, 0);
    read_back();

    // clear in mid-sweep, applied at the sweep end
    stage_fill(0, 80);
    store_step(lba_b, 50, 0);
    ticks(3);
    stage_fill(0, 80);
    store_step(lba_b, -1, 0);
    stage_fill(0, 80);
    store_step(lba_b, -1, 0);

    // clear held by an averaged decode, merged with a second one
    tick();
    av_hold = 1'b1;
    av_clr  = 1'b1;
    loads(0, 20, 100, pass_shift(ref_reads), 0, 0);
    tick();
    av_clr = 1'b1;
    ticks(5);
    av_hold = 1'b0;
    ticks(3);

    // pending clear meets a step start: the step goes first
    stage_fill(0, 60);
    store_step(lba_b, -1, 0);
    tick();
    av_hold = 1'b1;
    av_clr  = 1'b1;
    ticks(4);
    stage_fill(0, 60);
    tick();
    av_hold  = 1'b0;
    sw_start = 1'b1;
    sw_lba   = lba_b;
    do tick(); while (sw_busy || ref_busy);
    ticks(3);
    read_back();

    // clear with nothing outstanding
    stage_fill(0, 60);
    store_step(lba_a, -1, 0);
    tick();
    av_clr = 1'b1;
    ticks(3);

    // reset in mid-sweep, then a step in the first cycle after it
    stage_fill(2, 100);
    tick();
    sw_start = 1'b1;
    sw_lba   = lba_a;
    ticks(80);
    reset_pulse(3);
    sw_start = 1'b1;
    sw_lba   = lba_a;
    do tick(); while (sw_busy || ref_busy);
    read_back();

    // reset in a run of loads, then a load in the first cycle after it
    fork
      loads(0, 40, 100, pass_shift(ref_reads), 0, 0);
      begin
        ticks(20);
        reset_pulse(2);
        nx_vld   = 1'b1;
        nx_col   = 7'd5;
        nx_use   = 1'b1;
        nx_shift = 3'd2;
        nx_slot  = llr_column(0);
        ld_rd    = 1'b1;
        ld_col   = 7'd5;
      end
    join
    ticks(4);

    // reset, then a capture write in the first cycle after it
    reset_pulse(2);
    sg_wr      = 1'b1;
    sg_wr_col  = 7'd17;
    sg_wr_data = llr_column(0);
    store_step(lba_b, -1, 0);
    read_back();
  endtask

  // ---------------------------------------------------------------------------
  // Random sequence
  // ---------------------------------------------------------------------------
  task automatic run_random(int ops, int reset_percent);
    logic [47:0] lbas[3];
    for (int i = 0; i < 3; i++) lbas[i] = {$urandom, $urandom} & 48'hffff_ffff_ffff;
    for (int op = 0; op < ops; op++) begin
      int pick;
      int choice;
      pick = $urandom_range(99);
      if (pick < 30) begin
        // no column, every column or a random share
        choice = $urandom_range(9);
        case (choice)
          0: stage_fill($urandom_range(4), 0);
          1, 2: stage_fill($urandom_range(4), 100);
          default: stage_fill($urandom_range(4), $urandom_range(100));
        endcase
        store_step(lbas[($urandom_range(9)<7)?0 : $urandom_range(2, 1)], ($urandom_range(3
                   ) == 0) ? $urandom_range(199) : -1, 1'b1);
        read_back();
      end else if (pick < 55) begin
        int reads;
        reads = ref_reads;
        loads($urandom_range(COLS - 1), $urandom_range(COLS, 1), 80, ($urandom_range(1
              ) == 0) ? pass_shift(reads) : 0, $urandom_range(4), $urandom_range(30));
      end else if (pick < 65) begin
        tick();
        em_req = 1'b1;
        choice = $urandom_range(3);
        case (choice)
          0, 1: em_lba = lbas[0];
          2: em_lba = lbas[$urandom_range(2, 1)];
          default: em_lba = {$urandom, $urandom} & 48'hffff_ffff_ffff;
        endcase
      end else if (pick < 75) begin
        tick();
        av_clr = 1'b1;
      end else if (pick < 90) begin
        tick();
        av_hold = !av_hold;
        ticks($urandom_range(10));
      end else if (pick < 90 + reset_percent) begin
        // a step, or a run of loads that goes on after the reset, so then no
        // step may follow the reset
        bit step_first;
        step_first = ($urandom_range(1) == 0);
        fork
          begin
            if (step_first) begin
              tick();
              sw_start = 1'b1;
              sw_lba   = lbas[0];
            end else begin
              loads(0, 30, 80, 0, 0, 0);
            end
          end
          begin
            ticks($urandom_range(60, 1));
            reset_pulse($urandom_range(3, 1));
            choice = step_first ? $urandom_range(2) : $urandom_range(2, 1);
            case (choice)
              0: begin
                sw_start = 1'b1;
                sw_lba   = lbas[0];
              end
              1: begin
                sg_wr      = 1'b1;
                sg_wr_col  = 7'($urandom_range(COLS - 1));
                sg_wr_data = llr_column(0);
              end
              default: begin
                nx_vld   = 1'b1;
                nx_col   = 7'($urandom_range(COLS - 1));
                nx_use   = ref_valid;
                nx_shift = ref_valid ? 3'($urandom_range(4, 1)) : 3'd0;
                nx_slot  = llr_column(0);
                ld_rd    = nx_use;
                ld_col   = nx_col;
              end
            endcase
          end
        join
        do tick(); while (sw_busy || ref_busy);
      end else begin
        ticks($urandom_range(20));
      end
    end
    av_hold = 1'b0;
    ticks(10);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    string mode;
    int seed;
    int ops;
    int missed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    if (!$value$plusargs("ops=%d", ops)) ops = 200;
    void'($urandom(seed));
    errors = 0;
    ref_valid = 1'b0;
    ref_reset();

    // corners each mode must reach
    for (int i = 0; i < CV_COUNT; i++) corner_need[i] = (mode == "directed");
    if (mode != "directed") begin
      corner_need[CV_READS1]      = 1'b1;
      corner_need[CV_READS2]      = 1'b1;
      corner_need[CV_READS3]      = 1'b1;
      corner_need[CV_LBA_CHANGE]  = 1'b1;
      corner_need[CV_STAGE_EMPTY] = 1'b1;
      corner_need[CV_CLR_SWEEP]   = 1'b1;
      corner_need[CV_CLR_HOLD]    = 1'b1;
      corner_need[CV_EM_HIT]      = 1'b1;
      corner_need[CV_EM_MISS]     = 1'b1;
      corner_need[CV_SHIFT1]      = 1'b1;
      corner_need[CV_SHIFT4]      = 1'b1;
      corner_need[CV_SAT_LO]      = 1'b1;
      corner_need[CV_TIE_NEG]     = 1'b1;
      corner_need[CV_LOAD_RUN]    = 1'b1;
    end
    if (mode == "reset") begin
      corner_need[CV_RESET_SWEEP] = 1'b1;
      corner_need[CV_RESET_LOAD]  = 1'b1;
      corner_need[CV_FIRST_START] = 1'b1;
      corner_need[CV_FIRST_LOAD]  = 1'b1;
      corner_need[CV_FIRST_WRITE] = 1'b1;
    end

    ticks(3);
    rst_n = 1'b1;
    ticks(2);
    case (mode)
      "directed": run_directed();
      "random":   run_random(ops, 0);
      "reset":    run_random(ops, 6);
      default:    fail($sformatf("unknown mode %s", mode));
    endcase
    ticks(10);
    if (load_q.size() != 0) fail($sformatf("%0d loads never returned", load_q.size()));

    missed = 0;
    for (int i = 0; i < CV_COUNT; i++) begin
      corner_t c;
      c = corner_t'(i);
      $display("corner %-20s %8d%s", c.name(), corner_hits[i],
               (corner_need[i] && corner_hits[i] == 0) ? "  NOT REACHED" : "");
      if (corner_need[i] && corner_hits[i] == 0) missed++;
    end
    $display("sweeps checked %0d, loads checked %0d, errors %0d, corners missed %0d",
             sweeps_checked, loads_checked, errors, missed);
    if (errors == 0 && missed == 0 && sweeps_checked > 0 && loads_checked > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
