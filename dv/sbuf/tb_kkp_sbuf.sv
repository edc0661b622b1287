// ============================================================================
// tb_kkp_sbuf.sv : sector buffer and scheduler testbench
// ============================================================================

// Random values are assigned to narrower fields on purpose.
/* verilator lint_off WIDTHTRUNC */  // random fill of narrower fields
/* verilator lint_off WIDTHEXPAND */  // random fill of wider fields

module tb_kkp_sbuf;

`ifdef KKP_SMALL
  localparam int LANES = 4;
  localparam int SLOTS = 2;
`else
  localparam int LANES = 8;
  localparam int SLOTS = 4;
`endif

  localparam int CW = 36864;
  localparam int MAXS = 320;
  localparam int MAXF = 512;
  localparam int SD_LAT = (LANES == 8) ? 128 : 148;  // soft-detector latency
  localparam int DL_LEN = 256;
  localparam int Z = 384;
  localparam int INFO = 86;
  localparam int REL_TIME = 520;
  // pull-in margin below the capturing sector's age limit
  localparam int PULL_MARGIN = 536;
  // slotless sectors that do not merge, two more than the release queue holds
  localparam int CTL_RUNS = 66;
  // lag of the last packed group behind the last sample, allowed in the deadline
  localparam int PATH_LAG = 2 * 192 / LANES + 48 + 48;
  // worst-case pass lengths of the scheduler, from the cycle counts of the
  // decoder and the feed
  localparam int L_DEC_FIXED = 102 + 35 + 11 + 95 * 4 + 3 + 290;
  localparam int L_FIN_FIXED = 102 + 35 + 8 + 85 + 290;
  localparam int L_IT = 19 + (37504 + 384) / LANES + SD_LAT + 9;
  // zone step, a sector time that is not a whole number of 128 cycles
  localparam bit [23:0] STEP = 24'd4600000;
  // second zone step of the age-limit edge
  localparam bit [23:0] STEP_B = 24'd6000000;
  localparam bit [31:0] SM1 = 32'h80F5_B4A3;
  localparam bit [31:0] SM2 = 32'h548C_1BE0;

  // outcomes and kinds
  localparam int OUT_SM1 = 0;
  localparam int OUT_SM2 = 1;
  localparam int OUT_FAIL = 2;
  localparam int K_CAP = 0;
  localparam int K_NOCAP = 1;
  localparam int K_DISC = 2;
  localparam int K_WEV = 3;  // write event, no sector
  localparam int K_CLR = 4;  // firmware clear during a sweep, no sector
  localparam int K_STRAY = 5;  // second fragment with no split pending, no sector
  // arrivals that wait for an event rather than a number of cycles
  localparam int WAIT_IN_IT = -3;
  localparam int WAIT_EMPTY = -4;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic               pk_vld;
  logic [        3:0] pk_cnt;
  logic [LANES*8-1:0] pk_smp;
  logic [  LANES-1:0] pk_era;
  logic               pk_sof;
  logic               pk_eof;
  logic [       23:0] eq_tgt;
  logic               sm_align;
  logic [       15:0] sm_align_idx;
  logic               sm_align_rec;
  logic               sm_fail;
  logic               sd_vld;
  logic [        3:0] sd_cnt;
  logic [LANES*6-1:0] sd_llr;
  logic               sd_sof;
  logic               sd_eof;
  logic               ctl_rd_gate;
  logic               ctl_fd_vld;
  logic               ctl_fd_rdy;
  logic [       79:0] ctl_fd_data;
  logic [       31:0] cfg_dec_cfg;
  logic [      255:0] ctl_zone;
  logic               dj_start;
  logic [        1:0] dj_slot;
  logic [       31:0] dj_lba;
  logic [        3:0] dj_iters;
  logic               dj_final;
  logic [        2:0] dj_shift;
  logic               dj_abort;
  logic               dj_done;
  logic               dj_ok;
  logic               dj_crc_ok;
  logic [       11:0] dj_unsat;
  logic               dl_req;
  logic [        6:0] dl_col;
  logic               dl_own;
  logic               dl_gnt;
  logic               dl_vld;
  logic [     2303:0] dl_data;
  logic               dw_vld;
  logic [        6:0] dw_col;
  logic [      383:0] dw_data;
  logic               dw_rdy;
  logic               dx_vld;
  logic [        6:0] dx_col;
  logic [     2303:0] dx_data;
  logic               dx_rdy;
  logic               m_rdata_tvalid;
  logic               m_rdata_tready;
  logic [       63:0] m_rdata_tdata;
  logic               m_rdata_tlast;
  logic               sb_stat_vld;
  logic               sb_stat_rdy;
  logic [       63:0] sb_stat_data;
  logic [        7:0] sb_stat_user;
  logic               av_clr;
  logic [        3:0] av_reads;
  logic [       47:0] av_lba;
  logic               av_clr_pend;
  logic               it_pk_vld;
  logic [        3:0] it_pk_cnt;
  logic [LANES*8-1:0] it_pk_smp;
  logic [  LANES-1:0] it_pk_era;
  logic               it_pk_sof;
  logic               it_pk_eof;
  logic [       23:0] it_tgt;
  logic [LANES*6-1:0] it_prior;
  logic               it_sd_vld;
  logic [        3:0] it_sd_cnt;
  logic [LANES*6-1:0] it_sd_llr;
  logic               it_sd_sof;
  logic               it_sd_eof;

  kkp_sbuf #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pk_vld        (pk_vld),
      .pk_cnt        (pk_cnt),
      .pk_smp        (pk_smp),
      .pk_era        (pk_era),
      .pk_sof        (pk_sof),
      .pk_eof        (pk_eof),
      .eq_tgt        (eq_tgt),
      .sm_align      (sm_align),
      .sm_align_idx  (sm_align_idx),
      .sm_align_rec  (sm_align_rec),
      .sm_fail       (sm_fail),
      .sd_vld        (sd_vld),
      .sd_cnt        (sd_cnt),
      .sd_llr        (sd_llr),
      .sd_sof        (sd_sof),
      .sd_eof        (sd_eof),
      .ctl_rd_gate   (ctl_rd_gate),
      .ctl_fd_vld    (ctl_fd_vld),
      .ctl_fd_rdy    (ctl_fd_rdy),
      .ctl_fd_data   (ctl_fd_data),
      .ctl_zone      (ctl_zone),
      .cfg_dec_cfg   (cfg_dec_cfg),
      .dj_start      (dj_start),
      .dj_slot       (dj_slot),
      .dj_lba        (dj_lba),
      .dj_iters      (dj_iters),
      .dj_final      (dj_final),
      .dj_shift      (dj_shift),
      .dj_abort      (dj_abort),
      .dj_done       (dj_done),
      .dj_ok         (dj_ok),
      .dj_crc_ok     (dj_crc_ok),
      .dj_unsat      (dj_unsat),
      .dl_req        (dl_req),
      .dl_col        (dl_col),
      .dl_own        (dl_own),
      .dl_gnt        (dl_gnt),
      .dl_vld        (dl_vld),
      .dl_data       (dl_data),
      .dw_vld        (dw_vld),
      .dw_col        (dw_col),
      .dw_data       (dw_data),
      .dw_rdy        (dw_rdy),
      .dx_vld        (dx_vld),
      .dx_col        (dx_col),
      .dx_data       (dx_data),
      .dx_rdy        (dx_rdy),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(m_rdata_tready),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .sb_stat_vld   (sb_stat_vld),
      .sb_stat_rdy   (sb_stat_rdy),
      .sb_stat_data  (sb_stat_data),
      .sb_stat_user  (sb_stat_user),
      .av_clr        (av_clr),
      .av_reads      (av_reads),
      .av_lba        (av_lba),
      .av_clr_pend   (av_clr_pend),
      .it_pk_vld     (it_pk_vld),
      .it_pk_cnt     (it_pk_cnt),
      .it_pk_smp     (it_pk_smp),
      .it_pk_era     (it_pk_era),
      .it_pk_sof     (it_pk_sof),
      .it_pk_eof     (it_pk_eof),
      .it_tgt        (it_tgt),
      .it_prior      (it_prior),
      .it_sd_vld     (it_sd_vld),
      .it_sd_cnt     (it_sd_cnt),
      .it_sd_llr     (it_sd_llr),
      .it_sd_sof     (it_sd_sof),
      .it_sd_eof     (it_sd_eof)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  int unsigned cyc;
  int unsigned errors;
  int unsigned checks;
  string       scenario;
  int unsigned max_cycles;
  int unsigned max_errors;
  bit          verbose;
  bit          force_stat_rdy;
  // sector in each slot, and sectors accepted but not yet allocated
  int          slot_sid      [4];
  int          alloc_q       [$];
  int          rel_beat;
  int          released;
  int          pulls;
  int          forced;
  int          aborts;
  int          it_passes;
  int          overlaps;
  int          it_began;
  int          it_longest;

  // stage of a displaced sector when its slot is reclaimed
  localparam int ST_QUEUED = 0;
  localparam int ST_SAMPLES = 1;
  localparam int ST_LLRS = 2;
  localparam int ST_ENDING = 3;
  localparam int ST_DRDY = 4;
  localparam int ST_LOAD = 5;
  localparam int ST_WRITE_OUT = 6;
  localparam int ST_ITER = 7;
  localparam int ST_OTHER = 8;
  localparam int STAGES = 9;

  int newest;
  int n_reclaims;
  int n_stage         [STAGES];
  int n_over_age;
  int n_over_final;
  int n_over_mark;
  int gate_last;
  int recl_slot;
  int recl_at;
  int n_orphan_abort;
  int n_orphan_done;
  int n_orphan_met;
  int n_orphan_it;
  int orphan_lat;
  int n_stale_rel;
  int n_stale_len;
  int n_handoff_keep;
  int n_handoff_free;
  int chain           [int];
  int chain_max;
  int n_edge_in;
  int n_edge_out;
  int n_pull_free;
  int n_pull_tight;

  // second fragments with no split pending, by the state of the last split
  // sector: its slot held by a capturing or a decoded sector, the split
  // sector overrun, or the split sector still in its own slot
  localparam int SY_CAPT = 0;
  localparam int SY_DECODED = 1;
  localparam int SY_OVERRUN = 2;
  localparam int SY_OWN = 3;
  localparam int SY_CASES = 4;

  int last_split;
  int n_stray         [SY_CASES];

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cyc, msg);
    if (errors > max_errors) $fatal(1, "too many errors");
  endtask

  // sector plan
  typedef struct {
    int        kind;
    bit [31:0] lba;
    bit        illegal;
    bit        aborted;
    bit        split;
    int        sb;
    bit        closed;
    int        lead[2];
    int        outc[2];
    int        cut[2];
    int        gap[2];
    int        tail[2];
    int        pre_wait;
    int        it_lag;
    int        late;
    bit        ahead;
    int        budget;
    int        sectime;
    int        conv_pass;
    bit        dec_crc;
    bit        overrun;
    bit        slotted;
    bit        started;
    // schedule seen on the ports
    int        passes;
    bit        last_ok;
    bit        last_crc;
    int        last_unsat;
    bit        done;
    bit        in_dec;
    bit        in_it;
    bit        it_waiting;
    bit        dec_ended;
    bit        it_ended;
    int        ready_at;
    int        stored[2];
    int        eof_cyc;
    longint    deadline;
    bit        aborted_it;
    // averaging
    bit        keep;
    bit        avg;
    bit [15:0] lba_hi;
    bit        owner;
    bit        busy;
    bit        first_seen;
    bit        used;
    int        reads_at;
    int        shift;
    bit        updated;
    bit        full;
    bit        rel_done;
    int        mirrored;
    int        cap_cols;
    // bauds of a fragment cut in its preamble, one packed group
    int        short_len;
    // slot reclaim: handshake cycles, the displaced sector and stream events
    int        acc_cyc;
    int        gate_cyc;
    int        desc_cyc[2];
    int        reclaims;
    bit        displaced;
    int        disp_cyc;
    bit        marked;
    bit        slow;
    int        pk_first;
    int        pk_last;
    int        sd_first;
    int        sd_last;
    int        out_last;
    int        rel_cyc;
    int        alloc_cyc;
    int        alloc_slot;
  } sector_t;

  sector_t                sect   [MAXS];
  int                     nsect;
  byte                    exp_llr[MAXS] [CW];
  byte                    str_llr[MAXS] [CW];
  bit                     cw     [MAXS] [CW];
  int                     placed [MAXS];
  bit      [LANES*18-1:0] exp_smp[MAXS] [int];

  // fragment table for the LLR model
  typedef struct {
    int sid;
    int owner;
    int f;
    int n;
    int p;
    int a;
    int outc;
    int out_cycle;
  } frag_t;

  frag_t frag[MAXF];
  int    nfrag;

  // ---------------------------------------------------------------------------
  // Hash for decoder data and sample values
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] hash32(input bit [31:0] a, input bit [31:0] b);
    bit [31:0] x;
    x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A_2D39;
    x = x ^ (x >> 15);
    return x;
  endfunction

  function automatic bit [383:0] dec_word(input bit [31:0] lba, input int col);
    bit [383:0] w;
    for (int k = 0; k < 12; k++) w[k*32+:32] = hash32(lba, col * 16 + k);
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario plans
  // ---------------------------------------------------------------------------
  int next_lba;

  function automatic int new_sector(input int kind);
    int s;
    if (nsect == MAXS) $fatal(1, "more than %0d sectors planned", MAXS);
    s                 = nsect++;
    sect[s]           = '{default: 0};
    sect[s].kind      = kind;
    sect[s].lba       = next_lba++;
    sect[s].lead[0]   = $urandom_range(0, 64);
    sect[s].lead[1]   = $urandom_range(0, 64);
    sect[s].gap[0]    = $urandom_range(30, 80);
    sect[s].gap[1]    = $urandom_range(30, 80);
    sect[s].budget    = $urandom_range(1, 4);
    sect[s].sectime   = sector_cycles(STEP);
    sect[s].conv_pass = $urandom_range(0, 4);
    sect[s].dec_crc   = $urandom_range(0, 5) != 0;
    sect[s].deadline  = 64'h7FFF_FFFF_FFFF;
    sect[s].ready_at  = -1;
    sect[s].acc_cyc   = -1;
    sect[s].gate_cyc  = -1;
    sect[s].desc_cyc  = '{-1, -1};
    sect[s].reclaims  = -1;
    sect[s].disp_cyc  = -1;
    sect[s].pk_first  = -1;
    sect[s].pk_last   = -1;
    sect[s].sd_first  = -1;
    sect[s].sd_last   = -1;
    sect[s].out_last  = -1;
    exp_smp[s].delete();
    for (int q = 0; q < CW; q++) begin
      exp_llr[s][q] = 0;
      str_llr[s][q] = 0;
      cw[s][q]      = $urandom_range(0, 1);
    end
    return s;
  endfunction

  function automatic void plan_map();
    int s;
    s = new_sector(K_CAP);
    s = new_sector(K_CAP);
    sect[s].outc[0] = OUT_SM2;
    s = new_sector(K_CAP);
    sect[s].split = 1;
    sect[s].sb = 256;
    s = new_sector(K_CAP);
    sect[s].split = 1;
    sect[s].sb = 4352;
    sect[s].outc[1] = OUT_SM2;
    s = new_sector(K_CAP);
    sect[s].cut[0] = $urandom_range(5000, 30000);
    s = new_sector(K_CAP);
    sect[s].outc[0] = OUT_FAIL;
    s = new_sector(K_CAP);
    sect[s].split = 1;
    sect[s].sb = $urandom_range(257, 4351);
    sect[s].cut[0] = 8 * sect[s].sb - $urandom_range(1, 700);
    s = new_sector(K_CAP);
    sect[s].split = 1;
    sect[s].sb = $urandom_range(256, 4352);
    sect[s].outc[1] = OUT_FAIL;
    s = new_sector(K_CAP);
    sect[s].lead[0] = 61;
    s = new_sector(K_CAP);
    sect[s].split = 1;
    sect[s].sb = 3000;
    sect[s].lead = '{64, 64};
    sect[s].tail = '{400, 250};
    // sync failure reported after the fragment's last LLR group
    s = new_sector(K_CAP);
    sect[s].outc[0] = OUT_FAIL;
    sect[s].late = SD_LAT + 6;
    sect[s].gap[0] = SD_LAT + 40;
    // truncation whose last group crosses into a new column
    s = new_sector(K_CAP);
    sect[s].lead[0] = 1;
    sect[s].cut[0] = 384 * 20 + 2;
  endfunction

  function automatic void plan_ctl();
    int s;
    s = new_sector(K_CAP);
    s = new_sector(K_NOCAP);
    sect[s].aborted = 1;
    s = new_sector(K_NOCAP);
    sect[s].aborted = 1;
    s = new_sector(K_NOCAP);
    sect[s].aborted = 1;
    s = new_sector(K_DISC);
    sect[s].illegal = 1;
    s = new_sector(K_DISC);
    sect[s].illegal = 1;
    sect[s].split = 1;
    sect[s].sb = 1000;
    s = new_sector(K_NOCAP);
    sect[s].illegal = 1;
    s = new_sector(K_CAP);
    sect[s].split = 1;
    sect[s].sb = 2000;
    sect[s].closed = 1;
    s = new_sector(K_CAP);
    sect[s].ahead = 1;
    s = new_sector(K_CAP);
    // slotless sectors that arrive while the run before them is being released
    s = new_sector(K_NOCAP);
    sect[s].aborted = 1;
    s = new_sector(K_NOCAP);
    sect[s].aborted = 1;
    sect[s].pre_wait = -1;
    s = new_sector(K_NOCAP);
    sect[s].aborted = 1;
    sect[s].pre_wait = -2;
    // slotless sectors that do not merge, enough to fill the release queue
    for (int k = 0; k < CTL_RUNS; k++) begin
      s = new_sector(K_NOCAP);
      if (k % 2 == 0) sect[s].aborted = 1;
      else sect[s].illegal = 1;
    end
    for (int k = 0; k < SLOTS + 2; k++) s = new_sector(K_CAP);
    s = new_sector(K_CAP);
  endfunction

  function automatic void plan_rand(input int count);
    int s;
    int r;
    for (int k = 0; k < count; k++) begin
      r = $urandom_range(0, 99);
      if (r < 8) begin
        s = new_sector(K_NOCAP);
        sect[s].aborted = 1;
      end else if (r < 14) begin
        s = new_sector(K_DISC);
        sect[s].illegal = 1;
        sect[s].split = $urandom_range(0, 1);
        sect[s].sb = $urandom_range(256, 4352);
      end else begin
        s = new_sector(K_CAP);
        sect[s].split = $urandom_range(0, 2) == 0;
        sect[s].sb = $urandom_range(256, 4352);
        for (int f = 0; f < 2; f++) begin
          r = $urandom_range(0, 99);
          sect[s].outc[f] = r < 70 ? OUT_SM1 : (r < 88 ? OUT_SM2 : OUT_FAIL);
          if ($urandom_range(0, 9) == 0)
            sect[s].cut[f] = $urandom_range(
                1100,
                (sect[s].split ? (f == 0 ? 8 * sect[s].sb : 36864 - 8 * sect[s].sb) : 36864) - 1
            );
          if ($urandom_range(0, 9) == 0) sect[s].tail[f] = $urandom_range(1, 400);
          sect[s].gap[f] = $urandom_range(1, 200);
        end
        if (k < count - 1 && sect[s].split && $urandom_range(0, 9) == 0) sect[s].closed = 1;
      end
    end
  endfunction

  // back-to-back sectors with full budgets, so that deadlines, preemption and
  // forced termination all happen
  function automatic void plan_sched(input int count);
    int s;
    for (int k = 0; k < count; k++) begin
      s = new_sector(K_CAP);
      sect[s].budget = $urandom_range(2, 4);
      sect[s].conv_pass = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 4);
      sect[s].gap[0] = $urandom_range(1, 40);
      // a pause lets the small build's two slots run global iterations
      if (SLOTS == 2 && $urandom_range(0, 2) == 0) sect[s].gap[0] = $urandom_range(12000, 25000);
      if ($urandom_range(0, 5) == 0) begin
        sect[s].split = 1;
        sect[s].sb = $urandom_range(256, 4352);
      end
    end

    // The small build's two slots pull the older sector's deadline in at
    // every allocation, so back-to-back sectors never leave it a second
    // global iteration beside a younger first pass. This pair does: the
    // younger sector arrives 2,500 cycles into the older one's iterative
    // pass, which leaves the pulled-in deadline room for its final pass, and
    // is cut short so that its own first pass starts about 300 cycles before
    // that iterative pass ends. The older sector is then ready again while
    // the younger pass still loads, and that pass is abandoned.
    if (SLOTS == 2) begin
      s = new_sector(K_CAP);
      hard_sector(s, WAIT_EMPTY);
      sect[s].gap[0] = 40;
      s = new_sector(K_CAP);
      hard_sector(s, WAIT_IN_IT);
      sect[s].cut[0] = 23100;
      sect[s].it_lag = 2500;
    end
  endfunction

  // retries of two LBAs through the averaging store
  function automatic int retry(input int kind, input int base, input bit keep, input bit avg,
                               input int pre_wait);
    int s;
    s = new_sector(kind);
    next_lba--;
    sect[s].keep      = keep;
    sect[s].avg       = avg;
    sect[s].pre_wait  = pre_wait;
    sect[s].budget    = 2;
    sect[s].conv_pass = 0;
    if (base >= 0) begin
      sect[s].lba    = sect[base].lba;
      sect[s].lba_hi = sect[base].lba_hi;
      for (int q = 0; q < CW; q++) cw[s][q] = cw[base][q];
    end
    return s;
  endfunction

  function automatic void plan_avg();
    int x;
    int y;
    int s;
    x = new_sector(K_CAP);
    sect[x].lba_hi    = 16'h0012;
    sect[x].keep      = 1;
    sect[x].budget    = 1;
    sect[x].conv_pass = 0;
    // a keep and avg read right behind waits for the sweep, and finds the
    // staging region busy
    s = retry(K_CAP, x, 1, 1, 0);
    // a keep and avg read combines one read, a lone avg read two
    s = retry(K_CAP, x, 1, 1, WAIT_EMPTY);
    s = retry(K_CAP, x, 0, 1, WAIT_EMPTY);
    // a keep read behind another finds the staging region busy
    s = retry(K_CAP, x, 1, 0, WAIT_EMPTY);
    s = retry(K_CAP, x, 1, 0, 0);
    // the same low LBA bits with other high bits
    s = retry(K_CAP, x, 0, 1, WAIT_EMPTY);
    sect[s].lba_hi = 16'h0013;
    // a write event of the LBA while an avg read runs, and an avg read behind
    s = retry(K_CAP, x, 0, 1, WAIT_EMPTY);
    s = retry(K_WEV, x, 0, 0, 0);
    s = retry(K_CAP, x, 0, 1, 0);
    // eight kept reads of a second LBA, a ninth that finds the store full
    y = new_sector(K_CAP);
    sect[y].lba_hi    = 16'h0001;
    sect[y].keep      = 1;
    sect[y].budget    = 1;
    sect[y].conv_pass = 0;
    sect[y].pre_wait  = WAIT_EMPTY;
    for (int k = 0; k < 8; k++) s = retry(K_CAP, y, 1, 0, WAIT_EMPTY);
    // eight reads in the store, three passes with a shift of four
    s = retry(K_CAP, y, 0, 1, WAIT_EMPTY);
    sect[s].budget = 3;
    // a converging keep read empties the store
    s = retry(K_CAP, y, 1, 0, WAIT_EMPTY);
    sect[s].conv_pass = 1;
    sect[s].dec_crc   = 1;
    s = retry(K_CAP, y, 0, 1, WAIT_EMPTY);
    // split keep read, first fragment aligned only, kept into an empty store
    s = retry(K_CAP, y, 1, 0, WAIT_EMPTY);
    sect[s].split   = 1;
    sect[s].sb      = 2000;
    sect[s].outc[1] = OUT_FAIL;
    s = retry(K_CAP, y, 1, 1, WAIT_EMPTY);
    // a firmware clear held by that sector's sweep
    s = retry(K_CLR, y, 0, 0, 0);
    // a keep read that never aligns is not swept
    s = retry(K_CAP, y, 1, 0, WAIT_EMPTY);
    sect[s].outc[0] = OUT_FAIL;
    s = retry(K_CAP, y, 0, 1, WAIT_EMPTY);
    // a plain read
    s = new_sector(K_CAP);
    sect[s].pre_wait = WAIT_EMPTY;
  endfunction

  // a sector that never converges, using its budget of two
  function automatic void hard_sector(input int s, input int pre_wait);
    sect[s].budget    = 2;
    sect[s].conv_pass = 0;
    sect[s].lead[0]   = 0;
    sect[s].pre_wait  = pre_wait;
  endfunction

  function automatic void plan_reset(input int part);
    int s;
    if (part == 0) begin
      for (int k = 0; k < 4; k++) s = new_sector(K_CAP);
    end else begin
      s = new_sector(K_CAP);
      s = new_sector(K_CAP);
      sect[s].outc[0] = OUT_SM2;
      s = new_sector(K_CAP);
      sect[s].split = 1;
      sect[s].sb = 512;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Release expectation
  // ---------------------------------------------------------------------------
  int rel_order  [$];
  int slots_used;

  function automatic bit [63:0] expect_status(input int s);
    bit [63:0] w;
    bit        pass;
    bit        rec;
    bit        trunc;
    bit        sfail;
    int        nf;
    w = '0;
    w[63:60] = 4'h1;
    w[31:0] = sect[s].lba;
    w[48+6] = sect[s].illegal;
    w[48+7] = sect[s].aborted;
    if (!sect[s].slotted) begin
      w[48+3] = sect[s].overrun;
      if (sect[s].displaced && sect[s].closed) w[48+7] = 1;
      return w;
    end
    nf    = sect[s].split && !sect[s].closed ? 2 : 1;
    rec   = 0;
    trunc = 0;
    sfail = 0;
    for (int f = 0; f < nf; f++) begin
      if (sect[s].outc[f] == OUT_FAIL) sfail = 1;
      else begin
        if (sect[s].outc[f] == OUT_SM2) rec = 1;
        if (sect[s].cut[f] != 0) trunc = 1;
      end
    end
    if (sect[s].closed) w[48+7] = 1;
    pass = !sfail && !sect[s].closed && !sect[s].illegal && !sect[s].aborted;
    w[48+0] = rec;
    w[48+1] = trunc;
    w[48+4] = sfail;
    if (pass) begin
      w[59]    = sect[s].last_ok && sect[s].last_crc;
      w[48+5]  = sect[s].last_ok && !sect[s].last_crc;
      w[48+2]  = !sect[s].last_ok && sect[s].passes < sect[s].budget;
      w[47:44] = sect[s].passes;
      w[43:32] = sect[s].last_unsat;
    end
    return w;
  endfunction


  // ---------------------------------------------------------------------------
  // Averaging store model
  // ---------------------------------------------------------------------------
  // The store is advanced in command order. A sector's step is applied once
  // every older sector is final, which is when a younger avg sector starts
  // its first pass or the sector itself is released.
  int        st_count;
  bit [47:0] st_lba;
  int        st_sum      [CW];
  int        snap_sum    [int] [CW];
  int        model_next;
  int        stage_owner;
  int        comb_cols;
  int        n_used;
  int        n_updated;
  int        n_full;
  int        n_busy;
  int        n_unused_avg;
  int        n_mirror;
  int        n_clr_held;
  // staging region freed by a reclaim, and keep sectors that took it then
  bit        stage_freed;
  int        freed_from;
  int        n_free_reused;
  bit [2303:0] sg_seen   [int] [int];

  function automatic bit [47:0] lba48(input int s);
    return {sect[s].lba_hi, sect[s].lba};
  endfunction

  function automatic int shift_of(input int count);
    if (count == 0) return 0;
    if (count == 1) return 1;
    if (count <= 3) return 2;
    if (count <= 7) return 3;
    return 4;
  endfunction

  function automatic bit aligned(input int s);
    int nf;
    nf = sect[s].split && !sect[s].closed ? 2 : 1;
    for (int f = 0; f < nf; f++) if (sect[s].outc[f] != OUT_FAIL) return 1;
    return 0;
  endfunction

  // store step of a keep sector, and the empty of a write event
  function automatic void apply_step(input int s);
    bit [63:0] st;
    bit        same;
    same = (st_count > 0) && (st_lba == lba48(s));
    if (sect[s].kind == K_WEV) begin
      if (same) st_count = 0;
      return;
    end
    if (sect[s].kind == K_CLR) begin
      st_count = 0;
      return;
    end
    if (!sect[s].slotted || !sect[s].keep) return;
    st = expect_status(s);
    if (st[59]) begin
      if (same) st_count = 0;
    end else if (sect[s].owner && aligned(s)) begin
      if (same && st_count == 8) begin
        sect[s].full = 1;
      end else begin
        if (!same) begin
          st_count = 0;
          for (int q = 0; q < CW; q++) st_sum[q] = 0;
        end
        for (int q = 0; q < CW; q++) st_sum[q] += str_llr[s][q];
        st_count++;
        st_lba = lba48(s);
        sect[s].updated = 1;
      end
    end
  endfunction

  function automatic void advance(input int upto);
    while (model_next < upto) begin
      apply_step(model_next);
      model_next++;
    end
  endfunction

  // the first pass of a sector fixes its use of the store
  task automatic avg_pass_start(input int s);
    if (!sect[s].first_seen) begin
      sect[s].first_seen = 1;
      if (sect[s].avg) begin
        for (int o = 0; o < s; o++)
        if (sect[o].keep && sect[o].slotted && decodable(o) && !sect[o].done && !sect[o].rel_done)
          fail($sformatf("avg sector %0d started before older keep sector %0d was final", s, o));
        advance(s);
        sect[s].used = (st_count > 0) && (st_lba == lba48(s));
        sect[s].reads_at = sect[s].used ? st_count : 0;
        sect[s].shift = shift_of(sect[s].reads_at);
        if (sect[s].used) snap_sum[s] = st_sum;
      end
    end
    if (dj_shift != 3'(sect[s].shift))
      fail($sformatf("sector %0d pass shift %0d, expected %0d", s, dj_shift, sect[s].shift));
  endtask

  function automatic byte combined(input int s, input int q);
    int v;
    int r;
    v = snap_sum[s][q] + exp_llr[s][q];
    r = (v + (1 << (sect[s].shift - 1))) >>> sect[s].shift;
    if (r > 31) r = 31;
    if (r < -31) r = -31;
    return byte'(r);
  endfunction

  function automatic bit [7:0] expect_user(input int s);
    bit [7:0] u;
    u = '0;
    if (!sect[s].slotted || !(sect[s].keep || sect[s].avg)) return u;
    // a pass counts from its start, also when it was abandoned
    if (sect[s].first_seen) u[3:0] = sect[s].used ? 4'(1 + sect[s].reads_at) : 4'd1;
    u[4] = sect[s].used;
    u[5] = sect[s].updated;
    u[6] = sect[s].full;
    u[7] = sect[s].keep && !sect[s].owner;
    return u;
  endfunction

  // staging decision at allocation: free once the last owner was released
  task automatic stage_decide(input int s);
    if (!sect[s].keep) return;
    if (stage_owner >= 0 && !sect[stage_owner].rel_done) begin
      if (sect[stage_owner].done || !decodable(stage_owner))
        fail($sformatf("sector %0d: staging decision not set by the plan", s));
      sect[s].busy = 1;
    end else begin
      sect[s].owner = 1;
      stage_owner   = s;
      if (stage_freed && !sect[freed_from].rel_done) n_free_reused++;
    end
    stage_freed = 0;
  endtask

  function automatic int sectors_before(input int s);
    int n;
    n = 0;
    for (int k = 0; k < s; k++)
    if (sect[k].kind != K_WEV && sect[k].kind != K_CLR && sect[k].kind != K_STRAY) n++;
    return n;
  endfunction

  // Capture column writes belong to the slot's sector, and staging writes are
  // exactly the owner's capture columns, same cycle and data. Called from the
  // scoreboard ahead of its slot updates, so both see one slot map.
  task automatic check_capture_write();
    bit want;
    int o;
    o = dut.lw_en ? slot_sid[dut.lw_slot] : -1;
    if (o >= 0 && sect[o].displaced && dut.al_vld && dut.al_slot == dut.lw_slot)
      fail($sformatf("column %0d of displaced sector %0d written in the allocation cycle",
                     dut.lw_col, o));
    else if (o >= 0 && (sect[o].sd_first < 0 || sect[o].sd_first >= int'(cyc)))
      fail($sformatf("column %0d written to the slot of sector %0d before its LLRs", dut.lw_col,
                     o));
    want = dut.lw_en && stage_owner >= 0 && !sect[stage_owner].rel_done
        && sect[stage_owner].slotted && slot_sid[dut.lw_slot] == stage_owner;
    if (o >= 0) sect[o].cap_cols++;
    if (dut.sg_wr !== want)
      fail($sformatf("staging write %0b, expected %0b (column %0d)", dut.sg_wr, want, dut.lw_col));
    else if (want) begin
      if (dut.sg_wr_col !== dut.lw_col || dut.sg_wr_data !== dut.lw_data)
        fail("staging write differs from the capture write");
      sg_seen[stage_owner][int'(dut.sg_wr_col)] = dut.sg_wr_data;
      sect[stage_owner].mirrored++;
    end
  endtask

  // staging contents of a released owner against its streaming LLRs
  task automatic check_mirror(input int s);
    bit [2303:0] col;
    bit [2303:0] cols[int];
    if (!sect[s].owner) return;
    if (sect[s].mirrored != sect[s].cap_cols)
      fail($sformatf("sector %0d: %0d staging writes for %0d capture columns", s,
                     sect[s].mirrored, sect[s].cap_cols));
    if (sg_seen.exists(s)) cols = sg_seen[s];
    foreach (cols[c]) begin
      col = cols[c];
      for (int r = 0; r < Z; r++) begin
        if (byte'($signed(col[r*6+:6])) != str_llr[s][c*Z+r]) begin
          fail($sformatf("sector %0d staging column %0d row %0d differs", s, c, r));
          return;
        end
      end
    end
    n_mirror++;
    checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Stream drive: packed, LLR and sync events, all set on the falling edge
  // ---------------------------------------------------------------------------
  typedef struct {
    bit               vld;
    bit [3:0]         cnt;
    bit [LANES*6-1:0] llr;
    bit               sof;
    bit               eof;
    int               fid;
    int               b0;
  } sdrec_t;

  sdrec_t dline  [DL_LEN];
  int     sm_at  [     $];
  int     sm_kind[     $];
  int     sm_idx [     $];

  function automatic sdrec_t idle_rec();
    sdrec_t r;
    r = '{default: 0};
    return r;
  endfunction

  // place the LLRs of the record presented in this cycle
  function automatic void model_llr(input sdrec_t r);
    frag_t fr;
    int    d;
    int    q;
    if (!r.vld) return;
    fr = frag[r.fid];
    if (fr.sid < 0) return;
    if (fr.outc == OUT_FAIL || fr.out_cycle < 0 || fr.out_cycle > int'(cyc)) return;
    for (int l = 0; l < r.cnt; l++) begin
      d = r.b0 + l - fr.a;
      q = -1;
      if (d >= 0 && d < 1024) q = fr.p + d;
      else if (d >= 1056 && d < fr.n + 32) q = fr.p + d - 32;
      if (q >= 0) begin
        exp_llr[fr.sid][q] = $signed(r.llr[l*6+:6]);
        str_llr[fr.sid][q] = $signed(r.llr[l*6+:6]);
        placed[fr.sid]++;
      end
    end
  endfunction

  task automatic cycle(input bit vld, input bit [3:0] cnt, input bit [LANES*8-1:0] smp,
                       input bit [LANES-1:0] era, input bit sof, input bit eof, input sdrec_t rec,
                       input bit [23:0] tgt);
    sdrec_t out;
    pk_vld = vld;
    pk_cnt = cnt;
    pk_smp = smp;
    pk_era = era;
    pk_sof = sof;
    pk_eof = eof;
    eq_tgt = tgt;
    dline[cyc%DL_LEN] = rec;
    out = (cyc >= SD_LAT) ? dline[(cyc-SD_LAT)%DL_LEN] : idle_rec();
    sd_vld = out.vld;
    sd_cnt = out.cnt;
    sd_llr = out.llr;
    sd_sof = out.sof;
    sd_eof = out.eof;
    if (out.vld) begin
      int o;
      o = frag[out.fid].owner;
      if (sect[o].sd_first < 0) sect[o].sd_first = cyc;
      if (out.eof && last_frag(o, frag[out.fid].f)) sect[o].sd_last = cyc;
    end
    sm_align = 0;
    sm_fail = 0;
    sm_align_rec = 0;
    sm_align_idx = $urandom;
    if (sm_at.size() > 0 && sm_at[0] == int'(cyc)) begin
      if (sm_kind[0] == OUT_FAIL) sm_fail = 1;
      else begin
        sm_align     = 1;
        sm_align_rec = (sm_kind[0] == OUT_SM2);
        sm_align_idx = sm_idx[0];
      end
      void'(sm_at.pop_front());
      void'(sm_kind.pop_front());
      void'(sm_idx.pop_front());
    end
    model_llr(out);
    @(negedge clk);
  endtask

  function automatic bit last_frag(input int s, input int f);
    return f == 1 || !sect[s].split || sect[s].closed;
  endfunction

  task automatic idle_cycle();
    cycle(0, 0, $urandom, $urandom, 0, 0, idle_rec(), $urandom);
  endtask

  // recorded bit b of fragment f of sector s, and its data position (-1 if none)
  function automatic bit rec_bit(input int s, input int f, input int b, output int q);
    int lead;
    int n;
    int p;
    int k;
    lead = sect[s].lead[f];
    n = !sect[s].split ? CW : (f == 0 ? 8 * sect[s].sb : CW - 8 * sect[s].sb);
    p = (sect[s].split && f == 1) ? 8 * sect[s].sb : 0;
    q = -1;
    if (b < lead) return $urandom_range(0, 1);
    k = b - lead;
    if (k < 128) return (k % 4) < 2;
    k -= 128;
    if (k < 32) return SM1[31-k];
    k -= 32;
    if (k < 1024) begin
      q = p + k;
      return cw[s][q];
    end
    k -= 1024;
    if (k < 32) return SM2[31-k];
    k -= 32;
    if (k < n - 1024) begin
      q = p + 1024 + k;
      return cw[s][q];
    end
    k -= n - 1024;
    return (k % 4) < 2;
  endfunction

  // stream one fragment
  task automatic stream_fragment(input int s, input int f, input bit dropped);
    int                   n;
    int                   len;
    int                   idx;
    int                   fid;
    int                   cnt;
    int                   q;
    int                   out_baud;
    bit                   sched;
    sdrec_t               r;
    bit     [LANES*8-1:0] smp;
    bit     [  LANES-1:0] era;
    bit                   b;
    int                   mag;
    int                   cap;
    int                   base;
    int                   word;
    bit     [LANES*9-1:0] half;

    n   = !sect[s].split ? CW : (f == 0 ? 8 * sect[s].sb : CW - 8 * sect[s].sb);
    len = sect[s].lead[f] + 208 + n;
    if (sect[s].cut[f] != 0)
      len = sect[s].lead[f] + 160 + sect[s].cut[f] + (sect[s].cut[f] > 1024 ? 32 : 0);
    else len += sect[s].tail[f];
    cap = n + 304;
    if (!dropped) sect[s].stored[f] = (len < cap) ? len : cap;
    base                = (f == 0) ? 0 : (8 * sect[s].sb + 304 + 2 * LANES - 1) / (2 * LANES);

    if (nfrag == MAXF) $fatal(1, "more than %0d fragments planned", MAXF);
    fid                 = nfrag++;
    frag[fid].sid       = dropped ? -1 : s;
    frag[fid].owner     = s;
    frag[fid].f         = f;
    frag[fid].n         = n;
    frag[fid].p         = (sect[s].split && f == 1) ? 8 * sect[s].sb : 0;
    frag[fid].a         = sect[s].lead[f] + 160;
    frag[fid].outc      = sect[s].outc[f];
    frag[fid].out_cycle = -1;
    out_baud            = frag[fid].a + (sect[s].outc[f] == OUT_SM2 ? 1056 : 0) + 4;
    sched               = 0;

    idx                 = 0;
    while (idx < len) begin
      if ($urandom_range(0, 99) < 90) begin
        cnt = (len - idx < LANES) ? len - idx : LANES;
        r = '{default: 0};
        r.vld = 1;
        r.cnt = cnt;
        r.sof = (idx == 0);
        r.eof = (idx + cnt == len);
        r.fid = fid;
        r.b0 = idx;
        smp = $urandom;
        era = $urandom;
        for (int l = 0; l < LANES; l++) begin
          smp[l*8+:8] = $urandom;
          if (l < cnt) begin
            b = rec_bit(s, f, idx + l, q);
            mag = $urandom_range(1, 31);
            r.llr[l*6+:6] = b ? 6'(mag) : 6'(-mag);
          end else begin
            r.llr[l*6+:6] = $urandom;
          end
        end
        if (!dropped && idx < cap) begin
          half = '0;
          for (int l = 0; l < cnt; l++) half[l*9+:9] = {era[l], smp[l*8+:8]};
          word = base + idx / (2 * LANES);
          if ((idx / LANES) % 2 == 0) exp_smp[s][word] = {{(LANES * 9) {1'b0}}, half};
          else exp_smp[s][word][LANES*18-1:LANES*9] = half;
        end
        if (sect[s].pk_first < 0) sect[s].pk_first = cyc;
        if (r.eof && last_frag(s, f)) sect[s].pk_last = cyc;
        if (!sched && sect[s].outc[f] != OUT_FAIL && idx + cnt > out_baud) begin
          sched = 1;
          sect[s].out_last = cyc + 2;
          frag[fid].out_cycle = cyc + 2;
          sm_at.push_back(cyc + 2);
          sm_kind.push_back(sect[s].outc[f]);
          sm_idx.push_back(frag[fid].a);
        end
        if (r.eof && !sched) begin
          sched = 1;
          sect[s].out_last = cyc + 2 + sect[s].late;
          frag[fid].out_cycle = cyc + 2 + sect[s].late;
          sm_at.push_back(cyc + 2 + sect[s].late);
          sm_kind.push_back(OUT_FAIL);
          sm_idx.push_back(0);
          frag[fid].outc = OUT_FAIL;
        end
        if (r.eof && !dropped && (f == 1 || !sect[s].split)) begin
          sect[s].eof_cyc = cyc;
          set_deadline(s, longint'(cyc) + 3 + 3 * sect[s].sectime - REL_TIME - PATH_LAG);
        end
        cycle(1, 4'(cnt), smp, era, r.sof, r.eof, r, r.sof ? hash32(sect[s].lba, 77) : $urandom);
        idx += cnt;
      end else begin
        idle_cycle();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor push, with the streams kept running
  // ---------------------------------------------------------------------------
  bit fd_taken;
  int fd_sid   [$];
  int fd_first [$];
  int fd_frag  [$];
  int fd_shown;
  int desc_wait_max;

  function automatic bit [79:0] descriptor(input int s, input int f, input bit nocap);
    bit [79:0] d;
    d = '0;
    d[31:0]  = sect[s].lba;
    d[44:32] = sect[s].sb;
    d[45]    = sect[s].split;
    d[46]    = (f == 1);
    d[47]    = (sect[s].kind == K_DISC);
    d[48]    = nocap;
    d[49]    = sect[s].illegal;
    d[50]    = sect[s].aborted;
    d[54:51] = sect[s].budget;
    d[56]    = sect[s].keep;
    d[57]    = sect[s].avg;
    d[79:64] = sect[s].lba_hi;
    if (sect[s].kind == K_WEV) begin
      d        = '0;
      d[31:0]  = sect[s].lba;
      d[58]    = 1;
      d[79:64] = sect[s].lba_hi;
    end
    return d;
  endfunction

  // A fragment's read gate reaches the sector buffer in the cycle its
  // descriptor is offered, or earlier when descriptors queue. Every gate is
  // shown as a one-cycle rise, at least five cycles after the one before.
  function automatic void raise_gate(input int s, input int f);
    if (gate_last >= 0 && int'(cyc) - gate_last < 5)
      fail($sformatf("plan: gate of sector %0d %0d cycles after the one before", s,
                     cyc - gate_last));
    ctl_rd_gate = 1;
    gate_last   = cyc;
    if (f == 0) sect[s].gate_cyc = cyc;
  endfunction

  always @(posedge clk) #1 ctl_rd_gate = 0;

  function automatic bit has_gate(input int s, input bit nocap);
    return !nocap && sect[s].kind != K_WEV && sect[s].kind != K_CLR;
  endfunction

  task automatic push_desc(input int s, input int f, input bit nocap);
    if (has_gate(s, nocap)) begin
      while (gate_last >= 0 && int'(cyc) - gate_last < 5) idle_cycle();
      raise_gate(s, f);
    end
    ctl_fd_vld  = 1;
    ctl_fd_data = descriptor(s, f, nocap);
    fd_sid.push_back(s);
    fd_first.push_back((f != 0 || sect[s].kind == K_WEV) ? 0 : (nocap ? 2 : 1));
    fd_frag.push_back(f);
    fd_shown = cyc;
    fd_taken = 0;
    do begin
      idle_cycle();
      force_stat_rdy = 0;
    end while (!fd_taken);
    ctl_fd_vld  = 0;
    ctl_fd_data = $urandom;
  endtask

  task automatic run_plan(input int first, input int last);
    bit early;
    early = 0;
    for (int s = first; s < last; s++) begin
      if (sect[s].pre_wait == -2) begin
        // arrive in the cycle in which the sector before hands over its status
        while (!(sb_stat_vld && rel_order.size() > 0 && rel_order[0] == s - 1)) idle_cycle();
        force_stat_rdy = 1;
        sb_stat_rdy = 1;
      end else if (sect[s].pre_wait == WAIT_EMPTY) begin
        // arrive with every earlier sector released
        while (released < sectors_before(s)) idle_cycle();
      end else if (sect[s].pre_wait == WAIT_IN_IT) begin
        // arrive a set time into the iterative pass of the sector before
        while (!sect[s-1].in_it) idle_cycle();
        repeat (sect[s].it_lag) idle_cycle();
      end else if (sect[s].pre_wait < 0) begin
        // arrive while the sector before is in the middle of its release
        while (!(rel_order.size() > 0 && rel_order[0] == s - 1 && rel_beat > 100)) idle_cycle();
      end else begin
        repeat (sect[s].pre_wait) idle_cycle();
      end
      if (sect[s].kind == K_NOCAP) begin
        push_desc(s, 0, 1);
        continue;
      end
      if (sect[s].kind == K_WEV) begin
        push_desc(s, 0, 0);
        continue;
      end
      if (sect[s].kind == K_STRAY) begin
        push_desc(s, 1, 0);
        repeat ($urandom_range(4, 12)) idle_cycle();
        stream_fragment(s, 1, 1'b1);
        repeat (sect[s].gap[1]) idle_cycle();
        continue;
      end
      if (sect[s].kind == K_CLR) begin
        // a clear written while the sweep of the sector before runs
        int waited;
        waited = 0;
        while (!dut.sw_busy && waited < 100000) begin
          idle_cycle();
          waited++;
        end
        if (!dut.sw_busy) fail("no sweep ran for the clear to meet");
        av_clr = 1;
        idle_cycle();
        av_clr = 0;
        if (av_clr_pend === 1'b1) n_clr_held++;
        continue;
      end
      for (int f = 0; f < (sect[s].split && !sect[s].closed ? 2 : 1); f++) begin
        // a descriptor pushed ahead, back to back with the next sector's
        if (!early) push_desc(s, f, 0);
        early = 0;
        if (sect[s].ahead && s + 1 < last) begin
          push_desc(s + 1, 0, 0);
          early = 1;
        end
        repeat ($urandom_range(4, 12)) idle_cycle();
        stream_fragment(s, f, !sect[s].slotted || sect[s].kind == K_DISC);
        repeat (sect[s].gap[f]) idle_cycle();
      end
    end
    // let the LLR stream and the sync events drain
    repeat (SD_LAT + 8) idle_cycle();
    if (sm_at.size() != 0) fail("sync events left undriven");
  endtask

  // ---------------------------------------------------------------------------
  // Schedule rules, from the port events
  // ---------------------------------------------------------------------------
  function automatic void set_deadline(input int s, input longint d);
    if (d < sect[s].deadline) sect[s].deadline = d;
  endfunction

  function automatic bit decodable(input int s);
    return sect[s].slotted && plan_decodable(s);
  endfunction

  function automatic bit plan_decodable(input int s);
    if (sect[s].closed || sect[s].illegal || sect[s].aborted) return 0;
    if (sect[s].kind != K_CAP || sect[s].outc[0] == OUT_FAIL) return 0;
    if (sect[s].split && sect[s].outc[1] == OUT_FAIL) return 0;
    return 1;
  endfunction

  // sector time in cycles: 37,072 bauds at the step's samples per baud
  function automatic int sector_cycles(input bit [23:0] step);
    return int'((longint'(37072) * longint'(step)) >> (22 + $clog2(LANES)));
  endfunction

  function automatic int iters_eff();
    return (cfg_dec_cfg[3:0] == 0) ? 1 : int'(cfg_dec_cfg[3:0]);
  endfunction

  // worst-case length of the sector's next decoder pass
  function automatic int dec_len(input int s);
    return 279 * iters_eff() + ((sect[s].passes + 1 >= sect[s].budget) ? L_FIN_FIXED : L_DEC_FIXED);
  endfunction

  function automatic longint left_of(input int s);
    return sect[s].deadline - longint'(cyc);
  endfunction

  // a sector that can still take a pass, as far as the ports tell
  function automatic bit alive(input int s);
    if (!decodable(s) || sect[s].done) return 0;
    if (sect[s].it_waiting && left_of(s) < L_IT + 3) return 0;
    if (!sect[s].it_waiting && !sect[s].in_it && left_of(s) < dec_len(s) + 3) return 0;
    return 1;
  endfunction

  function automatic bit has_iter(input int s);
    return alive(s) && (sect[s].in_it || sect[s].it_waiting || sect[s].passes + 1 < sect[s].budget);
  endfunction


  // ---------------------------------------------------------------------------
  // Decoder stand-in
  // ---------------------------------------------------------------------------
  int job_sid;
  bit job_on;
  int job_pass;
  bit job_conv;
  bit job_stop;
  bit job_dx;
  // offers held until taken
  bit dl_up;
  bit dx_up;
  bit dw_up;
  int req_col;
  int got_col;
  int req_wo;
  int got_wo;
  int dx_next;
  int dw_next;
  int owed;
  int drop;
  int iter_wait;
  bit wo_seen;
  int done_wait;
  // pass on a reclaimed slot, from its allocation cycle
  bit job_orphan;
  int orphan_at;
  bit orphan_abort;
  // dj_done of one sector's pass held for a set cycle
  bit done_hold;
  bit done_armed;
  int done_sid;

  function automatic int sid_of(input bit [31:0] lba);
    for (int s = 0; s < nsect; s++) if (sect[s].lba == lba) return s;
    return -1;
  endfunction

  function automatic bit [383:0] pass_word(input int s, input int k, input int col);
    return dec_word(sect[s].lba ^ (k << 24), col);
  endfunction

  function automatic bit [2303:0] ext_col(input int s, input int k, input int col);
    return {72{hash32(sect[s].lba ^ (k << 24), 1000 + col)}};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_on = 0;
      job_orphan = 0;
      owed   = 0;
      dl_up  = 0;
      dx_up  = 0;
      dw_up  = 0;
      drop   = 0;
    end else begin
      // column returns, the aborted pass's first
      if (dl_vld) begin
        owed--;
        if (drop > 0) drop--;
        else if (job_on && job_orphan) begin
          // the slot belongs to the new sector by now
        end else if (job_on) begin
          if (got_col < 96) begin
            check_column(job_sid, got_col, dl_data, 1'b0);
            got_col++;
          end else begin
            check_column(job_sid, got_wo, dl_data, 1'b1);
            got_wo++;
          end
        end else fail("column data with no pass");
      end
      if (dl_req && dl_gnt) begin
        dl_up = 0;
        owed++;
        if (req_col < 96) req_col++;
        else req_wo++;
      end
      if (job_orphan && ((dx_vld && dx_rdy) || (dw_vld && dw_rdy)))
        fail($sformatf("column of the orphaned pass of sector %0d taken", job_sid));
      if (dx_vld && dx_rdy) begin
        dx_up = 0;
        dx_next++;
        wo_seen = 1;
        job_dx  = 1;
      end
      if (dw_vld && dw_rdy) begin
        dw_up = 0;
        dw_next++;
        wo_seen = 1;
      end
      orphan_abort = dj_abort && job_on && job_orphan;
      if (dj_abort) begin
        checks++;
        if (!job_on) fail("dj_abort with no pass");
        else if (job_orphan) begin
          n_orphan_abort++;
          if (int'(cyc) - orphan_at > orphan_lat) orphan_lat = cyc - orphan_at;
          $display("%0d: orphaned decoder pass of sector %0d ended (write-out %0b)", cyc, job_sid,
                   wo_seen);
        end else begin
          bit reason;
          reason = left_of(job_sid) <= 2;
          for (int o = 0; o < job_sid; o++)
          if (alive(o) && !sect[o].in_it && !sect[o].it_waiting) reason = 1;
          if (!reason) fail($sformatf("sector %0d aborted with no older sector ready", job_sid));
          if (wo_seen) fail("dj_abort after the write-out started");
          sect[job_sid].in_dec = 0;
          if (left_of(job_sid) <= 2) sect[job_sid].done = 1;
          aborts++;
          $display("%0d: decoder pass %0d of sector %0d abandoned", cyc, job_pass, job_sid);
        end
        job_on = 0;
        drop   = owed;
        dl_up  = 0;
        dx_up  = 0;
        dw_up  = 0;
      end
      if (dj_done) begin
        if (orphan_abort) begin
          // an orphan's dj_done that meets its dj_abort is dropped
          n_orphan_met++;
          $display("%0d: dj_done of the orphaned pass of sector %0d met its dj_abort", cyc,
                   job_sid);
        end else if (!job_on) fail("dj_done with no pass");
        else if (job_sid < 0) job_on = 0;
        else if (job_orphan || (sect[job_sid].displaced && dut.al_vld && dut.al_slot == dj_slot))
        begin
          // an orphan may end with dj_done instead, and its result is dropped
          job_on = 0;
          n_orphan_done++;
          $display("%0d: orphaned decoder pass of sector %0d ended with dj_done", cyc, job_sid);
          if (job_orphan && int'(cyc) - orphan_at > orphan_lat) orphan_lat = cyc - orphan_at;
        end else if (job_sid >= 0) begin
          job_on = 0;
          sect[job_sid].in_dec     = 0;
          sect[job_sid].passes     = job_pass;
          sect[job_sid].last_ok    = dj_ok;
          sect[job_sid].last_crc   = dj_crc_ok;
          sect[job_sid].last_unsat = dj_unsat;
          if (dj_ok || job_pass >= sect[job_sid].budget) sect[job_sid].done = 1;
          else begin
            sect[job_sid].dec_ended = 1;
            sect[job_sid].ready_at  = -1;
          end
        end
      end
      if (dj_start) begin
        if (job_on) fail("dj_start during a pass");
        job_sid = slot_sid[dj_slot];
        dl_up = 0;
        dx_up = 0;
        dw_up = 0;
        job_on = 1;
        req_col = 0;
        got_col = 0;
        req_wo = 0;
        got_wo = 0;
        dx_next = 0;
        dw_next = 0;
        wo_seen = 0;
        job_orphan = 0;
        done_wait = $urandom_range(0, 6);
        iter_wait = ($urandom_range(0, 3) == 0) ? 279 * iters_eff() + 35 :
            $urandom_range(0, 279 * iters_eff());
        // a pass chosen in the reclaim cycle belongs to the displaced sector
        if (dut.al_vld && dut.al_slot == dj_slot && job_sid >= 0 && !sect[job_sid].displaced
            && sect[job_sid].reclaims >= 0)
          job_sid = sect[job_sid].reclaims;
        if (job_sid >= 0 && sect[job_sid].slow) iter_wait = 279 * iters_eff() + 35;
        if (job_sid < 0) fail($sformatf("dj_start for unknown LBA %0h", dj_lba));
        else if (sect[job_sid].displaced) begin
          job_orphan = 1;
          orphan_at  = (dut.al_vld && dut.al_slot == dj_slot) ? cyc : cyc + 1;
          if (dj_lba != sect[job_sid].lba)
            fail($sformatf("orphaned pass dj_lba %0h, displaced sector %0d has %0h", dj_lba,
                           job_sid, sect[job_sid].lba));
        end else if (dj_lba != sect[job_sid].lba) begin
          fail($sformatf("dj_lba %0h for sector %0d of LBA %0h", dj_lba, job_sid, sect[job_sid].lba));
          job_sid = -1;
        end else begin
          checks++;
          if (sect[job_sid].sd_last < 0 || int'(cyc) < sect[job_sid].sd_last + 8)
            fail($sformatf("sector %0d decoded before its capture ended", job_sid));
          avg_pass_start(job_sid);
          job_pass = sect[job_sid].passes + 1;
          job_conv = (job_pass == sect[job_sid].conv_pass);
          // a converging pass either stops, or ends its iterations and makes
          // the full write-out before it reports the syndrome
          job_stop = job_conv && ($urandom_range(0, 1) == 0);
          job_dx   = 0;
          if (!decodable(job_sid)) fail($sformatf("sector %0d should not be decoded", job_sid));
          if (sect[job_sid].done || sect[job_sid].in_it || sect[job_sid].it_waiting
              || sect[job_sid].dec_ended)
            fail($sformatf("sector %0d decoded out of turn", job_sid));
          if (dj_iters != cfg_dec_cfg[3:0]) fail("dj_iters differs from the register");
          if (dj_final != (job_pass >= sect[job_sid].budget))
            fail("dj_final differs from the budget rule");
          if (left_of(job_sid) < dec_len(job_sid))
            fail($sformatf(
                 "sector %0d decoder pass started with %0d cycles left, needs %0d",
                 job_sid,
                 left_of(
                     job_sid
                 ),
                 dec_len(
                     job_sid
                 )
                 ));
          // an older sector back from the detector must be served first
          for (int o = 0; o < job_sid; o++)
          if (alive(o) && sect[o].ready_at >= 0 && int'(cyc) - sect[o].ready_at > 3)
            fail($sformatf("sector %0d decoded while older sector %0d waits", job_sid, o));
          sect[job_sid].in_dec   = 1;
          sect[job_sid].ready_at = -1;
        end
      end
    end
  end

  task automatic check_column(input int s, input int col, input bit [2303:0] data, input bit own);
    byte v;
    byte want;
    for (int r = 0; r < Z; r++) begin
      v    = $signed(data[r*6+:6]);
      want = exp_llr[s][col*Z+r];
      if (!own && sect[s].shift != 0) want = combined(s, col * Z + r);
      if (v != want) begin
        fail($sformatf(
             "sector %0d column %0d row %0d LLR %0d, expected %0d", s, col, r, v, want));
        return;
      end
      if (want != 0 && ((v > 0) != cw[s][col*Z+r])) begin
        fail($sformatf(
             "sector %0d position %0d LLR sign differs from the codeword bit", s, col * Z + r));
        return;
      end
    end
    checks++;
    if (!own && sect[s].shift != 0) comb_cols++;
  endtask

  always @(negedge clk) begin
    dl_req    = 0;
    dl_own    = $urandom;
    dw_vld    = 0;
    dx_vld    = 0;
    dj_done   = 0;
    dj_ok     = $urandom;
    dj_crc_ok = $urandom;
    dj_unsat  = $urandom;
    dl_col    = $urandom;
    dw_col    = $urandom;
    dx_col    = $urandom;
    if (rst_n && job_on && job_sid >= 0) begin
      if (req_col < 96) begin
        if (dl_up || $urandom_range(0, 9) < 8) begin
          dl_req = 1;
          dl_col = 7'(req_col);
          dl_own = 0;
          dl_up  = 1;
        end
      end else if (got_col == 96 && iter_wait > 0) begin
        iter_wait--;
      end else if (got_col == 96 && (dw_next < INFO || (!dj_final && !job_stop && dx_next < 96))) begin
        // write-out: re-read for the extrinsics, dx after each return, dw interleaved
        if (dl_up || (!dj_final && !job_stop && req_wo < 96 && req_wo - dx_next < 16
                      && $urandom_range(
                0, 9
            ) < 7)) begin
          dl_req = 1;
          dl_col = 7'(req_wo);
          dl_own = 1;
          dl_up  = 1;
        end
        if (dx_up || (!dj_final && !job_stop && dx_next < got_wo && $urandom_range(0, 9) < 7)) begin
          dx_vld  = 1;
          dx_col  = 7'(dx_next);
          dx_data = ext_col(job_sid, job_pass, dx_next);
          dx_up   = 1;
        end
        if (dw_up || (dw_next < INFO && $urandom_range(0, 9) < 6)) begin
          dw_vld  = 1;
          dw_col  = 7'(dw_next);
          dw_data = pass_word(job_sid, job_pass, dw_next);
          dw_up   = 1;
        end
      end else if (dw_next == INFO) begin
        if (done_hold && job_sid == done_sid) begin
          if (done_armed && dut.al_vld === 1'b1) begin
            done_armed = 0;
            dj_done   = 1;
            dj_ok     = 0;
            dj_unsat  = 12'($urandom_range(1, 4095));
          end
        end else if (done_wait > 0) done_wait--;
        else begin
          dj_done   = 1;
          dj_ok     = job_conv;
          dj_crc_ok = job_conv ? sect[job_sid].dec_crc : $urandom;
          dj_unsat  = job_conv ? 12'd0 : 12'($urandom_range(1, 4095));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Iterative detector: job checks and a behavioural soft detector
  // ---------------------------------------------------------------------------
  int  it_sid;
  int  it_frag;
  int  it_baud;
  int  it_k;
  byte new_llr [CW];
  typedef struct {
    bit               vld;
    bit [3:0]         cnt;
    bit [LANES*6-1:0] llr;
    bit               sof;
    bit               eof;
  } itrec_t;
  itrec_t it_line      [DL_LEN];
  int     it_frag_next;
  int     it_out_baud;
  bit     it_orphan;
  int     it_orphan_at;

  // codeword position of baud b of fragment f, -1 if none
  function automatic int frag_pos(input int s, input int f, input int b);
    int n;
    int p;
    int d;
    n = !sect[s].split ? CW : (f == 0 ? 8 * sect[s].sb : CW - 8 * sect[s].sb);
    p = (sect[s].split && f == 1) ? 8 * sect[s].sb : 0;
    d = b - (sect[s].lead[f] + 160);
    if (d >= 0 && d < 1024) return p + d;
    if (d >= 1056 && d < n + 32) return p + d - 32;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      it_sid = -1;
      it_orphan = 0;
    end else begin
      if (dut.it_start) begin
        int o;
        checks++;
        if (verbose) $display("%0d: it_start slot %0d", cyc, dut.it_slot);
        it_sid  = slot_sid[dut.it_slot];
        it_frag = 0;
        it_baud = 0;
        it_orphan = 0;
        if (dut.al_vld && dut.al_slot == dut.it_slot && it_sid >= 0 && !sect[it_sid].displaced
            && sect[it_sid].reclaims >= 0)
          it_sid = sect[it_sid].reclaims;
        if (it_sid < 0) fail("iterative pass on an empty slot");
        else if (sect[it_sid].displaced) begin
          it_orphan    = 1;
          it_orphan_at = (dut.al_vld && dut.al_slot == dut.it_slot) ? cyc : cyc + 1;
        end else begin
          // the feed may start on the write-out of a pass that is not the last
          if (sect[it_sid].in_dec) begin
            it_k = job_pass;
            if (job_sid != it_sid || !job_dx || job_pass >= sect[it_sid].budget)
              fail($sformatf("sector %0d iterated before its write-out", it_sid));
            overlaps++;
          end else begin
            it_k = sect[it_sid].passes;
            if (!sect[it_sid].it_waiting)
              fail($sformatf("sector %0d iterated out of turn", it_sid));
          end
          if (left_of(it_sid) < L_IT)
            fail($sformatf(
                 "sector %0d iterative pass started with %0d cycles left (dut %0d) eof %0d dl %0d pulls %0d",
                 it_sid,
                 left_of(
                     it_sid
                 ),
                 dut.u_sched.sl_left[dut.it_slot],
                 sect[it_sid].eof_cyc,
                 sect[it_sid].deadline,
                 pulls
                 ));
          for (o = 0; o < it_sid; o++)
          if (has_iter(o))
            fail($sformatf(
                 "sector %0d iterated while older sector %0d has an iteration left", it_sid, o));
          sect[it_sid].it_waiting = 0;
          sect[it_sid].in_it = 1;
          it_began = cyc;
          for (int q = 0; q < CW; q++) new_llr[q] = 0;
        end
      end
      if (it_orphan && dut.iw_vld === 1'b1 && dut.iw_rdy === 1'b1)
        fail($sformatf("column of the orphaned iterative pass of sector %0d taken", it_sid));
      if (dut.it_abort && it_sid >= 0 && it_orphan) begin
        checks++;
        n_orphan_it++;
        if (int'(cyc) - it_orphan_at > orphan_lat) orphan_lat = cyc - it_orphan_at;
        $display("%0d: orphaned iterative pass of sector %0d ended", cyc, it_sid);
        it_sid = -1;
        it_orphan = 0;
      end else if (dut.it_abort && it_sid >= 0) begin
        checks++;
        if (verbose) $display("%0d: it_abort sector %0d left %0d", cyc, it_sid, left_of(it_sid));
        if (left_of(it_sid) > 2 && !sect[it_sid].last_ok)
          fail($sformatf("sector %0d iterative pass aborted early", it_sid));
        sect[it_sid].in_it = 0;
        sect[it_sid].done = 1;
        it_sid = -1;
      end
      if (dut.it_done && it_sid >= 0 && it_orphan) begin
        n_orphan_it++;
        it_sid = -1;
        it_orphan = 0;
      end else if (dut.it_done && it_sid >= 0) begin
        checks++;
        for (int q = 0; q < CW; q++) exp_llr[it_sid][q] = new_llr[q];
        it_passes++;
        if (int'(cyc) - it_began > it_longest) it_longest = cyc - it_began;
        if (int'(cyc) - it_began > L_IT)
          fail($sformatf("iterative pass of %0d cycles, longer than %0d", cyc - it_began, L_IT));
        sect[it_sid].in_it = 0;
        sect[it_sid].it_ended = 1;
        it_sid = -1;
      end
      // presented groups: samples, priors and target against the slot contents
      if (it_pk_vld && it_sid >= 0 && !it_orphan) begin
        int s;
        s = it_sid;
        if (it_pk_sof) begin
          if (it_baud != 0 || (it_frag > 0 && !sect[s].split)) fail("iterative fragment order");
          it_baud = 0;
        end
        if (it_tgt !== 24'(hash32(sect[s].lba, 77))) fail("iterative target differs");
        for (int l = 0; l < LANES; l++) begin
          if (l < it_pk_cnt) begin
            int q;
            int word;
            int base;
            bit [LANES*18-1:0] w;
            bit [8:0] want;
            bit [2303:0] e;
            byte pv;
            byte wv;
            base = (it_frag == 0) ? 0 : (8 * sect[s].sb + 304 + 2 * LANES - 1) / (2 * LANES);
            word = base + it_baud / (2 * LANES);
            w = exp_smp[s].exists(word) ? exp_smp[s][word] : '0;
            want = w[(it_baud%(2*LANES))*9+:9];
            if ({it_pk_era[l], it_pk_smp[l*8+:8]} !== want) begin
              fail($sformatf("sector %0d fragment %0d baud %0d sample differs", s, it_frag, it_baud
                   ));
            end
            q  = frag_pos(s, it_frag, it_baud);
            pv = $signed(it_prior[l*6+:6]);
            wv = 0;
            if (q >= 0 && it_k > 0) begin
              e  = ext_col(s, it_k, q / Z);
              wv = $signed(e[(q%Z)*6+:6]);
            end
            if (pv != wv)
              fail($sformatf("sector %0d position %0d prior %0d, expected %0d", s, q, pv, wv));
          end else if (it_prior[l*6+:6] !== 6'd0) begin
            fail("prior in an unused lane");
          end
          if (l < it_pk_cnt) it_baud++;
        end
        if (it_pk_eof) begin
          if (it_baud != sect[s].stored[it_frag])
            fail($sformatf(
                 "sector %0d fragment %0d presented %0d bauds, stored %0d",
                 s,
                 it_frag,
                 it_baud,
                 sect[s].stored[it_frag]
                 ));
          else if (sect[s].reclaims >= 0 && stale_events(sect[s].reclaims)) n_stale_len++;
          it_frag++;
          it_baud = 0;
        end
      end
    end
  end

  // A sector is ready for its next decoder pass once both its decoder pass
  // and its iterative pass have ended, in either order.
  always @(negedge clk) begin
    for (int s = 0; s < nsect; s++) begin
      if (sect[s].dec_ended && !sect[s].in_it) begin
        sect[s].dec_ended = 0;
        if (sect[s].it_ended) begin
          sect[s].it_ended = 0;
          sect[s].ready_at = cyc;
        end else begin
          sect[s].it_waiting = 1;
        end
      end
      if (sect[s].it_ended && !sect[s].in_dec && !sect[s].dec_ended) begin
        sect[s].it_ended = 0;
        sect[s].ready_at = cyc;
      end
    end
  end

  // detector model: fixed latency, one LLR per presented baud

  always @(negedge clk) begin
    itrec_t r;
    itrec_t o;
    r = '{default: 0};
    // Every presented group returns, also the closing group of an aborted
    // pass, as the soft detector returns it.
    if (rst_n && it_pk_vld) begin
      r.vld = 1;
      r.cnt = it_pk_cnt;
      r.sof = it_pk_sof;
      r.eof = it_pk_eof;
      if (it_pk_sof && it_out_baud != 0) it_out_baud = 0;
      for (int l = 0; l < LANES; l++) begin
        int q;
        int mag;
        q   = (it_sid >= 0) ? frag_pos(it_sid, it_frag_next, it_out_baud + l) : -1;
        mag = (q >= 0) ? 1 + (hash32(sect[it_sid].lba ^ (it_k << 24), q) % 31) : 0;
        if (l < it_pk_cnt && q >= 0) begin
          r.llr[l*6+:6] = cw[it_sid][q] ? 6'(mag) : 6'(-mag);
          new_llr[q] = cw[it_sid][q] ? byte'(mag) : byte'(-mag);
        end else begin
          r.llr[l*6+:6] = $urandom;
        end
      end
      it_out_baud += it_pk_cnt;
      if (it_pk_eof) begin
        it_frag_next++;
        it_out_baud = 0;
      end
    end
    if (!rst_n || (dut.it_start === 1'b1)) begin
      it_frag_next = 0;
      it_out_baud  = 0;
    end
    if (!rst_n) begin
      for (int k = 0; k < DL_LEN; k++) it_line[k] = '{default: 0};
    end
    it_line[cyc%DL_LEN] = r;
    o = (cyc >= SD_LAT) ? it_line[(cyc-SD_LAT)%DL_LEN] : '{default: 0};
    it_sd_vld = rst_n && o.vld;
    it_sd_cnt = o.cnt;
    it_sd_llr = o.llr;
    it_sd_sof = o.sof;
    it_sd_eof = o.eof;
  end

  // ---------------------------------------------------------------------------
  // Formatter and scoreboard
  // ---------------------------------------------------------------------------
  int rdy_pct;
  bit hold_rdata;
  int rel_sid;

  // ---------------------------------------------------------------------------
  // Slot reclaim
  // ---------------------------------------------------------------------------
  function automatic int age_limit(input int t);
    return t - t / 64;
  endfunction

  function automatic int pull_of(input int t);
    return age_limit(t) - PULL_MARGIN;
  endfunction

  function automatic bit final_known(input int s);
    if (sect[s].done) return 1;
    return sect[s].sd_last >= 0 && int'(cyc) > sect[s].sd_last + 6 && !plan_decodable(s);
  endfunction

  function automatic bit sweep_running(input int s);
    return stage_owner == s && (dut.sw_start === 1'b1 || dut.sw_busy === 1'b1);
  endfunction

  // The age runs from the newest sector's first read gate to the new one's.
  function automatic bit reclaimable(input int n, input int s);
    if (sect[s].gate_cyc < 0 || sect[n].gate_cyc < 0) begin
      fail($sformatf("plan: sector %0d or %0d has no gate", n, s));
      return 0;
    end
    if (sect[s].gate_cyc - sect[n].gate_cyc >= age_limit(sect[n].sectime)) begin
      n_over_age++;
      return 0;
    end
    if (sect[n].keep && final_known(n)) begin
      n_over_final++;
      return 0;
    end
    if (sect[n].marked && !final_known(n)) begin
      n_over_mark++;
      return 0;
    end
    return 1;
  endfunction

  function automatic void displace(input int d, input int s);
    sect[d].displaced = 1;
    sect[d].disp_cyc  = cyc;
    sect[d].slotted   = 0;
    sect[d].overrun   = 1;
    sect[s].reclaims  = d;
    n_reclaims++;
  endfunction

  // a write event marks every held keep or avg sector of its LBA with store
  // work still to come
  function automatic void mark_slots(input int w);
    for (int o = 0; o < w; o++)
    if (sect[o].slotted && !sect[o].rel_done && (sect[o].keep || sect[o].avg)
        && lba48(o) == lba48(w) && !final_known(o))
      sect[o].marked = 1;
  endfunction

  function automatic int stage_of(input int d);
    if (job_on && job_sid == d) return wo_seen ? ST_WRITE_OUT : ST_LOAD;
    if (it_sid == d) return ST_ITER;
    if (sect[d].pk_first < 0) return ST_QUEUED;
    if (sect[d].pk_last < 0) return ST_SAMPLES;
    if (sect[d].sd_last < 0) return ST_LLRS;
    if (int'(cyc) <= sect[d].sd_last + 6) return ST_ENDING;
    if (plan_decodable(d) && !sect[d].done && !sect[d].it_waiting && !sect[d].dec_ended
        && !sect[d].it_ended && !sect[d].in_dec && !sect[d].in_it)
      return ST_DRDY;
    return ST_OTHER;
  endfunction

  function automatic bit stale_events(input int d);
    return sect[d].pk_last > sect[d].disp_cyc || sect[d].sd_last > sect[d].disp_cyc
        || sect[d].out_last > sect[d].disp_cyc;
  endfunction

  // allocation cycle of a reclaim: orphan the passes, hand the staging region on
  task automatic reclaim_slot(input int d, input int c, input int slot);
    int st;
    st = stage_of(d);
    n_stage[st]++;
    $display("%0d: sector %0d takes slot %0d of sector %0d (stage %0d)", cyc, c, slot, d, st);
    if (job_on && job_sid == d && !job_orphan) begin
      job_orphan = 1;
      orphan_at  = cyc;
    end
    if (it_sid == d && !it_orphan) begin
      it_orphan    = 1;
      it_orphan_at = cyc;
    end
    if (stage_owner == d) begin
      stage_owner = -1;
      if (sect[c].keep) n_handoff_keep++;
      else begin
        n_handoff_free++;
        stage_freed = 1;
        freed_from  = d;
      end
    end
    sect[d].owner = 0;
    chain[c] = chain.exists(d) ? chain[d] + 1 : 1;
    if (chain[c] > chain_max) chain_max = chain[c];
  endtask

  // an orphaned pass ends within a few cycles of the allocation
  always @(posedge clk) begin
    if (rst_n) begin
      if (job_on && job_orphan && int'(cyc) == orphan_at + 4)
        fail($sformatf("orphaned decoder pass of sector %0d still running", job_sid));
      if (it_sid >= 0 && it_orphan && int'(cyc) == it_orphan_at + 4)
        fail($sformatf("orphaned iterative pass of sector %0d still running", it_sid));
    end
  end

  always @(negedge clk) begin
    m_rdata_tready = !hold_rdata && ($urandom_range(0, 99) < rdy_pct);
    sb_stat_rdy    = force_stat_rdy || ($urandom_range(0, 99) < rdy_pct);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_beat = 0;
      if (m_rdata_tvalid || sb_stat_vld || ctl_fd_rdy || dj_start || dl_gnt || dw_rdy || dx_rdy)
        fail("a port is active during reset");
    end else begin
      check_capture_write();
      // the slot is not chosen in its allocation cycle, so no pass starts in the next
      if (recl_at >= 0 && int'(cyc) == recl_at + 1) begin
        if (dj_start && dj_slot == recl_slot)
          fail($sformatf("decoder pass started on slot %0d the cycle after its reclaim", recl_slot));
        if (dut.it_start && dut.it_slot == recl_slot)
          fail($sformatf("iterative pass started on slot %0d the cycle after its reclaim",
                         recl_slot));
      end
      if (job_on && job_orphan && int'(cyc) >= orphan_at && dl_gnt)
        fail($sformatf("column granted to the orphaned pass of sector %0d", job_sid));
      // descriptor acceptance and slot accounting, ahead of this cycle's release
      if (ctl_fd_vld && ctl_fd_rdy) begin
        int s;
        int kind;
        int f;
        fd_taken = 1;
        s = fd_sid.pop_front();
        kind = fd_first.pop_front();
        f = fd_frag.pop_front();
        sect[s].desc_cyc[f] = cyc;
        if (int'(cyc) - fd_shown > desc_wait_max) desc_wait_max = cyc - fd_shown;
        if (sect[s].kind == K_WEV) mark_slots(s);
        if (sect[s].kind == K_STRAY) stray_taken(s);
        else if (f == 1) last_split = s;
        if (kind != 0) begin
          rel_order.push_back(s);
          if (kind == 1 && sect[s].kind == K_CAP) begin
            sect[s].acc_cyc = cyc;
            sect[s].sectime = sector_cycles(ctl_zone[23:0]);
            if (slots_used < SLOTS) begin
              sect[s].slotted = 1;
              slots_used++;
              alloc_q.push_back(s);
              newest = s;
            end else if (newest >= 0 && sect[newest].slotted && reclaimable(newest, s)) begin
              displace(newest, s);
              sect[s].slotted = 1;
              alloc_q.push_back(s);
              newest = s;
            end else begin
              sect[s].overrun = 1;
            end
          end
        end
      end
      if (m_rdata_tvalid && m_rdata_tready) begin
        bit [63:0] want;
        bit [63:0] st;
        if (rel_order.size() == 0) fail("read data with no sector expected");
        else begin
          rel_sid = rel_order[0];
          want = '0;
          st = expect_status(rel_sid);
          if (st[47:44] != 4'd0) begin
            bit [383:0] w;
            w = pass_word(rel_sid, sect[rel_sid].passes, rel_beat / 6);
            want = w[(rel_beat%6)*64+:64];
          end
          if (m_rdata_tdata !== want)
            fail($sformatf(
                 "sector %0d beat %0d data %h, expected %h", rel_sid, rel_beat, m_rdata_tdata, want
                 ));
          if (m_rdata_tlast !== (rel_beat == 511)) fail("tlast misplaced");
        end
        rel_beat++;
      end
      if (sb_stat_vld && sb_stat_rdy) begin
        if (rel_order.size() == 0) fail("status with no sector expected");
        else begin
          bit [63:0] want;
          rel_sid = rel_order.pop_front();
          want = expect_status(rel_sid);
          if (rel_beat != 512) fail($sformatf("status after %0d beats", rel_beat));
          if (sb_stat_data !== want)
            fail($sformatf("sector %0d status %h, expected %h", rel_sid, sb_stat_data, want));
          else checks++;
          advance(rel_sid + 1);
          if (sb_stat_user !== expect_user(rel_sid)) begin
            fail($sformatf("sector %0d user bits %h, expected %h", rel_sid, sb_stat_user,
                           expect_user(rel_sid)));
          end else if (sect[rel_sid].keep || sect[rel_sid].avg) begin
            checks++;
            if (sb_stat_user[4]) n_used++;
            if (sect[rel_sid].avg && !sb_stat_user[4] && sect[rel_sid].first_seen) n_unused_avg++;
            if (sb_stat_user[5]) n_updated++;
            if (sb_stat_user[6]) n_full++;
            if (sb_stat_user[7]) n_busy++;
          end
          sect[rel_sid].rel_done = 1;
          sect[rel_sid].rel_cyc  = cyc;
          if (sect[rel_sid].slotted && sect[rel_sid].reclaims >= 0
              && stale_events(sect[rel_sid].reclaims))
            n_stale_rel++;
          check_mirror(rel_sid);
          if (sect[rel_sid].slotted) begin
            slots_used--;
            slot_sid[dut.u_rel.cur_slot] = -1;
            check_samples(rel_sid, dut.u_rel.cur_slot);
            check_descriptor(rel_sid, dut.u_rel.cur_slot);
            check_forced(rel_sid);
          end
          released++;
        end
        rel_beat = 0;
      end
      // allocation, and the deadline pull-in when it takes the last free slot
      if (dut.al_vld) begin
        int c;
        int busy;
        int oldest;
        if (alloc_q.size() == 0) fail("slot allocated for no sector");
        else begin
          int d;
          c = alloc_q.pop_front();
          d = sect[c].reclaims;
          busy = 0;
          oldest = -1;
          for (int k = 0; k < SLOTS; k++) begin
            if (slot_sid[k] >= 0) begin
              busy++;
              if (k != int'(dut.al_slot) && (oldest < 0 || slot_sid[k] < oldest))
                oldest = slot_sid[k];
            end
          end
          if (d >= 0) begin
            if (slot_sid[dut.al_slot] != d)
              fail($sformatf("sector %0d reclaimed slot %0d, not the slot of newest sector %0d",
                             c, dut.al_slot, d));
            else reclaim_slot(d, c, int'(dut.al_slot));
          end else if (slot_sid[dut.al_slot] >= 0) fail("slot allocated twice");
          if (d >= 0) begin
            recl_slot = dut.al_slot;
            recl_at   = cyc;
          end
          slot_sid[dut.al_slot] = c;
          sect[c].alloc_cyc = cyc;
          sect[c].alloc_slot = int'(dut.al_slot);
          stage_decide(c);
          if ((busy == SLOTS - 1 || d >= 0) && oldest >= 0) begin
            set_deadline(oldest, longint'(cyc) + 1 + pull_of(sect[c].sectime));
            pulls++;
          end
        end
      end
    end
    cyc++;
    if (cyc > max_cycles) $fatal(1, "watchdog: %0d cycles, %0d sectors released", cyc, released);
  end

  // ---------------------------------------------------------------------------
  // Samples region, read from the RAM models
  // ---------------------------------------------------------------------------
  function automatic bit [LANES*18-1:0] peek_smp(input int slot, input int addr);
    case (slot)
      0: return dut.u_col.g_slot[0].u_smp.g_array.mem[addr];
      1: return dut.u_col.g_slot[1].u_smp.g_array.mem[addr];
`ifndef KKP_SMALL
      2: return dut.u_col.g_slot[2].u_smp.g_array.mem[addr];
      3: return dut.u_col.g_slot[3].u_smp.g_array.mem[addr];
`endif
      default: return '0;
    endcase
  endfunction

  // a forced sector must have run out of time for its next pass
  task automatic check_forced(input int s);
    int need;
    if (!decodable(s) || sect[s].last_ok || sect[s].passes >= sect[s].budget) return;
    forced++;
    need = sect[s].it_waiting ? L_IT : dec_len(s);
    if (!sect[s].done && left_of(s) >= need + 4)
      fail($sformatf(
           "sector %0d forced with %0d cycles left, next pass needs %0d", s, left_of(s), need));
    else checks++;
  endtask

  function automatic bit [383:0] peek_dec(input int slot, input int col);
    case (slot)
      0: return dut.u_col.g_slot[0].u_dec.g_array.mem[col];
      1: return dut.u_col.g_slot[1].u_dec.g_array.mem[col];
`ifndef KKP_SMALL
      2: return dut.u_col.g_slot[2].u_dec.g_array.mem[col];
      3: return dut.u_col.g_slot[3].u_dec.g_array.mem[col];
`endif
      default: return '0;
    endcase
  endfunction

  // descriptor word: target and the alignment of each aligned fragment
  task automatic check_descriptor(input int s, input int slot);
    bit [383:0] want;
    want = '0;
    want[23:0] = hash32(sect[s].lba, 77);
    if (sect[s].outc[0] != OUT_FAIL) want[39:24] = sect[s].lead[0] + 160;
    if (sect[s].split && !sect[s].closed && sect[s].outc[1] != OUT_FAIL)
      want[55:40] = sect[s].lead[1] + 160;
    if (peek_dec(slot, 86) !== want)
      fail($sformatf("sector %0d descriptor word %h, expected %h", s, peek_dec(slot, 86), want));
    else checks++;
  endtask

  task automatic check_samples(input int s, input int slot);
    bit [LANES*18-1:0] got;
    bit [LANES*18-1:0] words[int];
    words = exp_smp[s];
    foreach (words[a]) begin
      if (a >= 37504 / (2 * LANES)) begin
        fail($sformatf("sector %0d samples word %0d beyond the region", s, a));
        return;
      end
      got = peek_smp(slot, a);
      if (got !== words[a]) begin
        fail($sformatf("sector %0d samples word %0d is %h, expected %h", s, a, got, words[a]));
        return;
      end
    end
    checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Runs of fragments cut in their preambles
  // ---------------------------------------------------------------------------
  // The control unit offers a fragment's descriptor in the cycle its gate
  // reaches the read path, and the fragment's packed group follows through
  // the delay line, timing recovery, the equalizer, the loop detector and the
  // gearbox.
  localparam int DESC_TO_PK = (LANES == 8) ? 96 + 18 + 2 : 144 + 18 + 1;
  localparam int OUTSTANDING = 8;

  // How a command's split sector is closed. An abort that the control unit
  // takes in the cycle before the sector's gate leaves the gate in its place,
  // and a timeout that fires then delays it by one cycle. The close follows
  // the first fragment's descriptor by one cycle in both cases.
  localparam int CL_NONE = 0;
  localparam int CL_ABORT = 1;
  localparam int CL_TIMEOUT = 2;

  typedef struct {
    int s;
    int at;
    bit frag;
    bit close;
  } plan_desc_t;

  plan_desc_t plan_q   [$];
  int         pk_s     [$];
  int         pk_at    [$];
  int         life_q   [$];
  int         close_q  [$];
  int         cmd_last [$];
  int         frag_peak;
  int         close_peak;
  int         fq_peak;
  int         entry_peak;
  int         cut_frags;
  int         closes;

  // one packed group, cut in the preamble, with its sync failure two cycles
  // later as the sync-mark detector reports it
  task automatic burst_group(input int s);
    int                   len;
    int                   fid;
    int                   q;
    bit                   dropped;
    sdrec_t               r;
    bit     [LANES*8-1:0] smp;
    bit     [  LANES-1:0] era;
    bit     [LANES*9-1:0] half;

    dropped = !sect[s].slotted;
    len = sect[s].short_len;
    if (!dropped) sect[s].stored[0] = len;
    if (nfrag == MAXF) $fatal(1, "more than %0d fragments planned", MAXF);
    fid = nfrag++;
    frag[fid] = '{sid: dropped ? -1 : s, owner: s, f: 0, n: CW, p: 0, a: sect[s].lead[0] + 160,
                  outc: OUT_FAIL, out_cycle: cyc + 2};
    sect[s].pk_first = cyc;
    sect[s].pk_last  = cyc;
    sect[s].out_last = cyc + 2;
    r = '{default: 0};
    r.vld = 1;
    r.cnt = len;
    r.sof = 1;
    r.eof = 1;
    r.fid = fid;
    r.b0 = 0;
    smp = '0;
    era = $urandom;
    half = '0;
    for (int l = 0; l < LANES; l++) begin
      smp[l*8+:8] = $urandom;
      r.llr[l*6+:6] = (l < len) ? (rec_bit(s, 0, l, q) ? 6'd9 : -6'sd9) : 6'($urandom);
      if (l < len) half[l*9+:9] = {era[l], smp[l*8+:8]};
    end
    if (!dropped) begin
      exp_smp[s][0] = {{(LANES * 9) {1'b0}}, half};
      sect[s].eof_cyc = cyc;
      set_deadline(s, longint'(cyc) + 3 + 3 * sect[s].sectime - REL_TIME - PATH_LAG);
    end
    sm_at.push_back(cyc + 2);
    sm_kind.push_back(OUT_FAIL);
    sm_idx.push_back(0);
    cycle(1, 4'(len), smp, era, 1'b1, 1'b1, r, hash32(sect[s].lba, 77));
  endtask

  // a read of cut sectors, five cycles apart from gate to gate, then an
  // abort of the sectors left; the last cut sector is split and closed when
  // close is set. Returns the cycle of its last descriptor, and the cycle of
  // its last gate's descriptor in gate.
  function automatic int plan_command(input int start, input int cut, input int aborted,
                                      input int close, output int gate);
    int s;
    int at;
    at = start;
    next_lba += 1000;
    for (int k = 0; k < cut; k++) begin
      s = new_sector(K_CAP);
      sect[s].outc[0] = OUT_FAIL;
      sect[s].short_len = $urandom_range(1, LANES);
      at = start + 5 * k;
      if (k == cut - 1 && close != CL_NONE) begin
        sect[s].split  = 1;
        sect[s].sb     = 256;
        sect[s].closed = 1;
        if (close == CL_TIMEOUT && k > 0) at++;
      end
      plan_q.push_back('{s: s, at: at, frag: 1, close: 0});
      pk_s.push_back(s);
      pk_at.push_back(at + DESC_TO_PK);
      cut_frags++;
    end
    gate = at;
    if (close != CL_NONE) begin
      at++;
      plan_q.push_back('{s: s, at: at, frag: 0, close: 1});
      closes++;
    end
    for (int k = 0; k < aborted; k++) begin
      s = new_sector(K_NOCAP);
      sect[s].aborted = 1;
      at++;
      plan_q.push_back('{s: s, at: at, frag: 0, close: 0});
    end
    cmd_last.push_back(s);
    return at;
  endfunction

  // Eight commands back to back, each ending in a closed split sector, with
  // as many one-cycle fragments as the read path holds in flight. The first
  // command's only fragment is the oldest one, so every close is held at the
  // end of the run.
  function automatic int plan_close_run(input int start);
    int gates;
    int size;
    int at;
    int gate;
    gates = (DESC_TO_PK + SD_LAT) / 5 + 1;
    at    = start;
    for (int c = 0; c < OUTSTANDING; c++) begin
      size = (c == 0) ? 1 : (gates - 1) / (OUTSTANDING - 1) +
          ((c - 1 < (gates - 1) % (OUTSTANDING - 1)) ? 1 : 0);
      void'(plan_command(at, size, (c % 3 == 2) ? 2 : 0, CL_ABORT, gate));
      at = gate + 5;
    end
    return at;
  endfunction

  // release entries the sectors waiting for release need at least: slotless
  // sectors merge only with equal flags and consecutive addresses
  function automatic int entries_needed();
    int n;
    int a;
    int b;
    n = 0;
    for (int k = 0; k < rel_order.size(); k++) begin
      a = rel_order[k];
      if (k > 0) begin
        b = rel_order[k-1];
        if (!sect[a].slotted && !sect[b].slotted && sect[a].aborted == sect[b].aborted &&
            sect[a].illegal == sect[b].illegal && sect[a].overrun == sect[b].overrun &&
            sect[a].lba == sect[b].lba + 1)
          continue;
      end
      n++;
    end
    return n;
  endfunction

  task automatic run_burst(input int long_run, input int commands, input bit with_closes);
    int next_at;
    int left;
    int open;
    int gate;
    int cut;
    int aborted;
    int close;
    next_at = cyc + 10;
    left    = commands;
    if (with_closes) begin
      next_at = plan_close_run(next_at);
    end else begin
      void'(plan_command(next_at, long_run, 0, CL_NONE, gate));
      next_at += 5 * long_run;
    end
    while (left > 0 || plan_q.size() > 0 || pk_s.size() > 0 || ctl_fd_vld) begin
      // a new command while fewer than eight are outstanding
      open = 0;
      foreach (cmd_last[k]) if (!sect[cmd_last[k]].rel_done) open++;
      if (left > 0 && open < OUTSTANDING && int'(cyc) >= next_at) begin
        cut     = $urandom_range(1, 6);
        aborted = $urandom_range(with_closes ? 0 : 1, 3);
        close   = with_closes ? $urandom_range(CL_NONE, CL_TIMEOUT) : CL_NONE;
        next_at = plan_command(cyc + 4, cut, aborted, close, gate) + 6;
        left--;
      end

      // gates at their planned cycles, descriptors in order, each held until taken
      foreach (plan_q[k]) if (plan_q[k].frag && plan_q[k].at == int'(cyc)) raise_gate(plan_q[k].s, 0);
      if (ctl_fd_vld && fd_taken) begin
        ctl_fd_vld  = 0;
        ctl_fd_data = $urandom;
      end
      if (!ctl_fd_vld && plan_q.size() > 0 && plan_q[0].at <= int'(cyc)) begin
        plan_desc_t d;
        d = plan_q.pop_front();
        ctl_fd_vld  = 1;
        ctl_fd_data = descriptor(d.s, d.close ? 1 : 0, !d.frag);
        // the control unit closes a split sector with an aborted second fragment
        if (d.close) ctl_fd_data[50] = 1'b1;
        fd_sid.push_back(d.s);
        fd_first.push_back(d.close ? 0 : (d.frag ? 1 : 2));
        fd_frag.push_back(d.close ? 1 : 0);
        fd_shown = cyc;
        fd_taken = 0;
        // a close leaves the fragment queue one cycle after its fragment
        if (d.frag || d.close) life_q.push_back(d.at + DESC_TO_PK + SD_LAT + 1);
        if (d.close) close_q.push_back(d.at + DESC_TO_PK + SD_LAT + 1);
      end

      // the control unit's descriptor queue holds four
      begin
        int waiting;
        waiting = ctl_fd_vld ? 1 : 0;
        foreach (plan_q[k]) if (plan_q[k].at <= int'(cyc)) waiting++;
        if (waiting > 4) fail($sformatf("%0d descriptors wait for the sector buffer", waiting));
      end

      // fragments from their descriptor to their last LLR group
      while (life_q.size() > 0 && life_q[0] < int'(cyc)) void'(life_q.pop_front());
      while (close_q.size() > 0 && close_q[0] < int'(cyc)) void'(close_q.pop_front());
      if (int'(dut.u_intake.fq_used) > fq_peak) fq_peak = int'(dut.u_intake.fq_used);
      if (life_q.size() > frag_peak) begin
        frag_peak  = life_q.size();
        close_peak = close_q.size();
      end
      if (entries_needed() > entry_peak) entry_peak = entries_needed();

      if (pk_s.size() > 0 && pk_at[0] == int'(cyc)) begin
        int s;
        s = pk_s.pop_front();
        void'(pk_at.pop_front());
        foreach (fd_sid[k]) if (fd_sid[k] == s) fail($sformatf("sector %0d packed before its descriptor was taken", s));
        burst_group(s);
      end else begin
        idle_cycle();
      end
    end
    ctl_fd_vld = 0;
    repeat (SD_LAT + 8) idle_cycle();
    if (sm_at.size() != 0) fail("sync events left undriven");
  endtask


  // ---------------------------------------------------------------------------
  // Timed descriptors and streams
  // ---------------------------------------------------------------------------
  // A descriptor is shown when its trigger holds: a cycle, a number of cycles
  // after another sector's first handshake, another sector in a stage, its
  // sweep running, or a number of cycles into its iterative pass. A fragment
  // streams a set number of cycles after its descriptor is taken, in order.
  localparam int TR_AT = 0;
  localparam int TR_AFTER = 1;
  localparam int TR_STAGE = 2;
  localparam int TR_SWEEP = 3;
  localparam int TR_IT = 4;
  localparam int TR_DONE = 5;

  typedef struct {
    int s;
    int f;
    bit nocap;
    int trig;
    int ref_sid;
    int arg;
  } tdesc_t;

  typedef struct {
    int s;
    int f;
    int delay;
    bit group;
  } tstream_t;

  tdesc_t   tdesc_q  [$];
  tstream_t tstream_q[$];
  int       sweep_run;

  always @(posedge clk) sweep_run = (rst_n && dut.sw_busy === 1'b1) ? sweep_run + 1 : 0;

  function automatic void timed_desc(input int s, input int f, input bit nocap, input int trig,
                                     input int ref_sid, input int arg);
    tdesc_q.push_back('{s: s, f: f, nocap: nocap, trig: trig, ref_sid: ref_sid, arg: arg});
  endfunction

  function automatic void timed_stream(input int s, input int f, input int delay, input bit group);
    tstream_q.push_back('{s: s, f: f, delay: delay, group: group});
  endfunction

  function automatic bit stage_due(input int d, input int st);
    case (st)
      ST_QUEUED:
      return sect[d].desc_cyc[0] >= 0 && int'(cyc) >= sect[d].desc_cyc[0] + 6
          && sect[d].pk_first < 0;
      ST_SAMPLES: return sect[d].pk_first >= 0 && sect[d].pk_last < 0
          && int'(cyc) >= sect[d].pk_first + 30;
      ST_LLRS:
      return sect[d].pk_last >= 0 && sect[d].sd_first >= 0 && sect[d].sd_last < 0
          && int'(cyc) >= sect[d].pk_last + 20;
      ST_DRDY: return stage_of(d) == ST_DRDY && int'(cyc) >= sect[d].sd_last + 12;
      ST_LOAD: return job_on && job_sid == d && !wo_seen && req_col >= 20 && req_col < 90;
      ST_WRITE_OUT:
      return job_on && job_sid == d && wo_seen && dx_next >= 3 && dw_next >= 3 && dw_next < 60
          && dx_next < 80;
      ST_ITER:
      return it_sid == d && !it_orphan && !sect[d].in_dec && int'(cyc) >= it_began + 100;
      ST_OTHER: return sect[d].sd_last >= 0 && int'(cyc) >= sect[d].sd_last + 20;
      default: return 0;
    endcase
  endfunction

  function automatic bit tdesc_due(input tdesc_t d);
    case (d.trig)
      TR_AT: return int'(cyc) >= d.arg;
      TR_AFTER:
      return sect[d.ref_sid].desc_cyc[0] >= 0 && int'(cyc) >= sect[d.ref_sid].desc_cyc[0] + d.arg;
      TR_STAGE: return stage_due(d.ref_sid, d.arg);
      TR_SWEEP: return sweep_running(d.ref_sid) && sweep_run >= d.arg;
      TR_IT: return it_sid == d.ref_sid && !it_orphan && int'(cyc) >= it_began + d.arg;
      TR_DONE: return job_on && job_sid == d.ref_sid && dw_next == INFO && done_hold;
      default: return 0;
    endcase
  endfunction

  task automatic desc_thread();
    while (tdesc_q.size() > 0 || ctl_fd_vld) begin
      if (ctl_fd_vld && fd_taken) begin
        ctl_fd_vld  = 0;
        ctl_fd_data = $urandom;
      end
      if (!ctl_fd_vld && tdesc_q.size() > 0 && tdesc_due(tdesc_q[0])) begin
        tdesc_t d;
        d = tdesc_q.pop_front();
        if (has_gate(d.s, d.nocap)) raise_gate(d.s, d.f);
        // the held dj_done comes in the allocation cycle of the reclaim
        if (d.trig == TR_DONE) done_armed = 1;
        ctl_fd_vld  = 1;
        ctl_fd_data = descriptor(d.s, d.f, d.nocap);
        fd_sid.push_back(d.s);
        fd_first.push_back((d.f != 0 || sect[d.s].kind == K_WEV) ? 0 : (d.nocap ? 2 : 1));
        fd_frag.push_back(d.f);
        fd_shown = cyc;
        fd_taken = 0;
      end
      @(negedge clk);
    end
  endtask

  task automatic stream_thread();
    while (tstream_q.size() > 0 || tdesc_q.size() > 0 || ctl_fd_vld) begin
      tstream_t h;
      if (tstream_q.size() > 0) h = tstream_q[0];
      if (tstream_q.size() > 0 && sect[h.s].desc_cyc[h.f] >= 0
          && int'(cyc) >= sect[h.s].desc_cyc[h.f] + h.delay) begin
        void'(tstream_q.pop_front());
        if (h.group) burst_group(h.s);
        else stream_fragment(h.s, h.f, !sect[h.s].slotted || sect[h.s].kind == K_DISC);
      end else begin
        idle_cycle();
      end
    end
    idle_cycle();
  endtask

  task automatic run_timed();
    fork
      desc_thread();
      stream_thread();
    join
    repeat (SD_LAT + 8) idle_cycle();
    if (sm_at.size() != 0) fail("sync events left undriven");
  endtask

  // ---------------------------------------------------------------------------
  // Slot reclaim episodes
  // ---------------------------------------------------------------------------
  // Every episode starts with every slot free and the read data held, fills
  // all slots but one with sectors that are final at once, and lets the next
  // sector meet the newest one in a chosen state.
  localparam int DESC_GAP = 6;

  function automatic int filler(input int at);
    int s;
    s = new_sector(K_CAP);
    sect[s].outc[0]   = OUT_FAIL;
    sect[s].short_len = $urandom_range(1, LANES);
    timed_desc(s, 0, 0, TR_AT, -1, at);
    timed_stream(s, 0, 10, 1);
    return s;
  endfunction

  function automatic int fill_slots(input int count);
    int at;
    at = cyc + 4;
    for (int k = 0; k < count; k++) void'(filler(at + DESC_GAP * k));
    return at + DESC_GAP * count;
  endfunction

  // a sector cut short, aligned from SM1 unless the plan says otherwise
  function automatic int cut_sector(input int lo, input int hi, input int budget);
    int s;
    s = new_sector(K_CAP);
    sect[s].cut[0]    = $urandom_range(lo, hi);
    sect[s].budget    = budget;
    sect[s].conv_pass = 0;
    return s;
  endfunction

  task automatic end_episode();
    run_timed();
    hold_rdata = 0;
    wait_released(sectors_before(nsect));
  endtask

  task automatic expect_reclaim(input int m, input int n, input string what);
    if (sect[m].reclaims != n)
      fail($sformatf("%s: sector %0d did not take the slot of sector %0d", what, m, n));
    else checks++;
  endtask

  task automatic expect_overrun(input int m, input string what);
    if (!sect[m].overrun || sect[m].reclaims >= 0)
      fail($sformatf("%s: sector %0d was not an overrun sector", what, m));
    else checks++;
  endtask

  // the newest sector displaced in one stage of its life
  task automatic episode_stage(input int st);
    int at;
    int o;
    int n;
    int m;
    int reached;
    hold_rdata = 1;
    reached = n_stage[st];
    at = fill_slots(SLOTS - 1 - (st == ST_DRDY ? 1 : 0));
    // an older sector whose long pass keeps the decoder from the newest one
    if (st == ST_DRDY) begin
      o = cut_sector(3000, 6000, 1);
      sect[o].slow = 1;
      timed_desc(o, 0, 0, TR_AT, -1, at);
      timed_stream(o, 0, 8, 0);
      at += DESC_GAP;
    end
    case (st)
      ST_QUEUED: begin
        n = new_sector(K_CAP);
        sect[n].outc[0] = OUT_SM2;
      end
      ST_SAMPLES: n = cut_sector(3000, 8000, 2);
      ST_LLRS: begin
        n = cut_sector(1100, 2000, 2);
        sect[n].outc[0] = OUT_FAIL;
      end
      ST_DRDY: n = cut_sector(1100, 3000, 2);
      ST_LOAD, ST_WRITE_OUT: n = cut_sector(2000, 5000, 2);
      default: n = cut_sector(2000, 5000, 3);
    endcase
    sect[n].lead[0] = $urandom_range(0, 12);
    timed_desc(n, 0, 0, TR_AT, -1, at);
    timed_stream(n, 0, st == ST_QUEUED ? 40 : 8, 0);
    // the new sector: whole where the old one's events follow it, cut
    // short elsewhere, so that columns past its cut must read zero
    if (st <= ST_LLRS) m = new_sector(K_CAP);
    else m = cut_sector(4000, 9000, 2);
    sect[m].budget    = 2;
    sect[m].conv_pass = 0;
    sect[m].lead[0]   = $urandom_range(40, 64);
    timed_desc(m, 0, 0, TR_STAGE, n, st);
    timed_stream(m, 0, 10, 0);
    end_episode();
    expect_reclaim(m, n, $sformatf("stage %0d", st));
    if (n_stage[st] == reached) fail($sformatf("no reclaim in stage %0d", st));
  endtask

  // a chain of sectors cut in their preambles, each taking the slot of the
  // one before, then a whole sector
  task automatic episode_chain(input int count);
    int at;
    int s;
    int w;
    int first;
    hold_rdata = 1;
    at = fill_slots(SLOTS - 1) + 20;
    desc_wait_max = 0;
    for (int k = 0; k < count; k++) begin
      s = filler(at + 5 * k);
      if (k == 0) first = s;
    end
    // the fillers above use the same group streams, delayed like real gates
    foreach (tstream_q[k]) if (tstream_q[k].s >= first) tstream_q[k].delay = DESC_TO_PK;
    w = new_sector(K_CAP);
    sect[w].budget = 2;
    timed_desc(w, 0, 0, TR_AT, -1, at + 5 * count);
    timed_stream(w, 0, DESC_TO_PK, 0);
    end_episode();
    $display("chain of %0d reclaims, descriptors waited %0d cycles at most", chain[w],
             desc_wait_max);
    if (!chain.exists(w) || chain[w] < count)
      fail($sformatf("whole sector %0d ends a chain of %0d reclaims, %0d planned", w,
                     chain.exists(w) ? chain[w] : 0, count));
    if (desc_wait_max > 1)
      fail($sformatf("a descriptor of the chain waited %0d cycles", desc_wait_max));
  endtask

  localparam int KP_SWEEP = 0;
  localparam int KP_MARK_KEEP = 1;
  localparam int KP_MARK_AVG = 2;
  localparam int KP_TO_KEEP = 3;
  localparam int KP_TO_PLAIN = 4;
  localparam int KP_FINAL = 5;
  localparam int KP_MARK_NEXT = 6;

  // keep and avg sectors as the newest sector
  task automatic episode_keep(input int kind);
    int at;
    int n;
    int m;
    int k;
    int w;
    int a;
    hold_rdata = 1;
    at = fill_slots(SLOTS - 1);
    n = cut_sector(3000, 6000, kind == KP_SWEEP ? 1 : 2);
    sect[n].keep   = (kind != KP_MARK_AVG);
    sect[n].avg    = (kind == KP_MARK_AVG);
    sect[n].lba_hi = 16'h0040 + 16'(kind);
    if (kind == KP_FINAL) sect[n].outc[0] = OUT_FAIL;
    timed_desc(n, 0, 0, TR_AT, -1, at);
    timed_stream(n, 0, 8, 0);
    m = cut_sector(2000, 4000, 1);
    k = -1;
    case (kind)
      KP_SWEEP: timed_desc(m, 0, 0, TR_SWEEP, n, 10);
      KP_FINAL: timed_desc(m, 0, 0, TR_STAGE, n, ST_OTHER);
      KP_MARK_KEEP, KP_MARK_AVG, KP_MARK_NEXT: begin
        // the write event back to back with the new descriptor meets its reclaim
        w = retry(K_WEV, n, 0, 0, 0);
        timed_desc(w, 0, 0, TR_AFTER, n, 30);
        timed_desc(m, 0, 0, TR_AFTER, w, kind == KP_MARK_NEXT ? 1 : 5);
      end
      KP_TO_KEEP: begin
        sect[m].keep   = 1;
        sect[m].lba_hi = 16'h0050;
        timed_desc(m, 0, 0, TR_STAGE, n, ST_LLRS);
      end
      default: begin
        timed_desc(m, 0, 0, TR_STAGE, n, ST_LLRS);
        k = cut_sector(2000, 4000, 1);
        sect[k].keep   = 1;
        sect[k].lba_hi = 16'h0051;
        timed_desc(k, 0, 0, TR_AFTER, m, 30);
      end
    endcase
    timed_stream(m, 0, 10, 0);
    if (k >= 0) timed_stream(k, 0, 10, 0);
    end_episode();
    case (kind)
      KP_SWEEP: expect_overrun(m, "newest keep sector in its sweep");
      KP_FINAL: expect_overrun(m, "newest keep sector final after a sync failure");
      KP_MARK_KEEP, KP_MARK_AVG, KP_MARK_NEXT:
      expect_overrun(m, "newest sector marked by a write event");
      KP_TO_KEEP: begin
        expect_reclaim(m, n, "keep sector over a keep sector");
        if (!sect[m].owner) fail("the keep sector did not take the staging region");
      end
      default: begin
        expect_reclaim(m, n, "plain sector over a keep sector");
        expect_reclaim(k, m, "keep sector after the region was freed");
        if (!sect[k].owner) fail("the freed staging region was not taken");
      end
    endcase
    // an avg read of the sector swept last combines exactly its LLRs
    if (kind == KP_TO_KEEP || kind == KP_TO_PLAIN) begin
      int first;
      first = nsect;
      a = retry(K_CAP, kind == KP_TO_KEEP ? m : k, 0, 1, WAIT_EMPTY);
      run_plan(first, nsect);
      wait_released(sectors_before(nsect));
      if (!sect[a].used) fail($sformatf("avg sector %0d did not combine the store", a));
    end
  endtask

  // the newest sector one cycle inside or outside its age limit, with the new
  // sector in a zone of another step
  task automatic episode_edge(input bit [23:0] step_n, input bit [23:0] step_m, input int outside);
    int at;
    int n;
    int m;
    int limit;
    hold_rdata = 1;
    ctl_zone[23:0] = step_n;
    repeat (4) idle_cycle();
    at = fill_slots(SLOTS - 1);
    n = filler(at);
    limit = age_limit(sector_cycles(step_n));
    m = filler(0);
    tdesc_q[tdesc_q.size()-1].trig    = TR_AFTER;
    tdesc_q[tdesc_q.size()-1].ref_sid = n;
    tdesc_q[tdesc_q.size()-1].arg     = limit - 1 + outside;
    fork
      run_timed();
      begin
        while (sect[n].desc_cyc[0] < 0 || int'(cyc) < sect[n].desc_cyc[0] + limit - 20)
          @(negedge clk);
        ctl_zone[23:0] = step_m;
      end
    join
    hold_rdata = 0;
    wait_released(sectors_before(nsect));
    if (sect[m].desc_cyc[0] != sect[n].desc_cyc[0] + limit - 1 + outside)
      fail($sformatf("edge: descriptor taken %0d cycles after the newest one's, planned %0d",
                     sect[m].desc_cyc[0] - sect[n].desc_cyc[0], limit - 1 + outside));
    else if (outside) begin
      expect_overrun(m, "age limit, one cycle outside");
      n_edge_out++;
    end else begin
      expect_reclaim(m, n, "age limit, one cycle inside");
      n_edge_in++;
    end
    ctl_zone[23:0] = STEP;
  endtask

  // The oldest sector's iterative pass runs past its pulled-in deadline when
  // a whole sector takes the last slot, and the sector after that whole one
  // arrives when a disk 0.5% fast allows, or at the earliest the
  // specification allows. It finds the oldest sector's slot free.
  task automatic episode_pull(input bit tight);
    int at;
    int o;
    int c;
    int d;
    int limit;
    hold_rdata = 0;
    rdy_pct = 100;
    o = new_sector(K_CAP);
    sect[o].budget    = 3;
    sect[o].conv_pass = 0;
    timed_desc(o, 0, 0, TR_AT, -1, cyc + 4);
    timed_stream(o, 0, 8, 0);
    at = cyc + 4 + DESC_GAP;
    for (int k = 0; k < SLOTS - 2; k++) void'(filler(at + DESC_GAP * k));
    c = new_sector(K_CAP);
    sect[c].budget = 1;
    timed_desc(c, 0, 0, TR_IT, o, 20);
    timed_stream(c, 0, 10, 0);
    d = filler(0);
    limit = age_limit(sector_cycles(STEP));
    tdesc_q[tdesc_q.size()-1].trig    = TR_AFTER;
    tdesc_q[tdesc_q.size()-1].ref_sid = c;
    tdesc_q[tdesc_q.size()-1].arg     = tight ? limit : (sect[c].sectime * 9946 + 9999) / 10000 + 4;
    end_episode();
    rdy_pct = 80;
    if (!sect[d].slotted || sect[d].reclaims >= 0)
      fail($sformatf("pull-in: sector %0d found no free slot", d));
    else if (sect[o].rel_cyc + 1 > sect[c].alloc_cyc + limit - 10)
      fail($sformatf("pull-in: oldest sector's slot free %0d cycles after the allocation",
                     sect[o].rel_cyc + 1 - sect[c].alloc_cyc));
    else begin
      $display("pull-in: oldest sector's slot free %0d cycles after the allocation, bound %0d",
               sect[o].rel_cyc + 1 - sect[c].alloc_cyc, limit - 10);
      if (tight) n_pull_tight++;
      else n_pull_free++;
    end
  endtask

  // the newest sector's final pass reports dj_done in the allocation cycle of
  // the reclaim, with or without the orphan's dj_abort
  task automatic episode_done_meets_abort();
    int at;
    int n;
    int m;
    int met;
    hold_rdata = 1;
    met = n_orphan_met + n_orphan_done;
    at = fill_slots(SLOTS - 1);
    n = cut_sector(2000, 5000, 1);
    done_hold  = 1;
    done_armed = 0;
    done_sid   = n;
    timed_desc(n, 0, 0, TR_AT, -1, at);
    timed_stream(n, 0, 8, 0);
    m = cut_sector(2000, 4000, 1);
    timed_desc(m, 0, 0, TR_DONE, n, 0);
    timed_stream(m, 0, 10, 0);
    end_episode();
    done_hold = 0;
    expect_reclaim(m, n, "dj_done in the allocation cycle");
    if (n_orphan_met + n_orphan_done == met) fail("no orphan's dj_done in its allocation cycle");
  endtask

  task automatic run_reclaim();
    for (int st = ST_QUEUED; st <= ST_ITER; st++) if (st != ST_ENDING) episode_stage(st);
    episode_done_meets_abort();
    for (int k = KP_SWEEP; k <= KP_MARK_NEXT; k++) episode_keep(k);
    episode_chain(70);
    episode_edge(STEP, STEP_B, 0);
    episode_edge(STEP, STEP_B, 1);
    episode_edge(STEP_B, STEP, 0);
    episode_edge(STEP_B, STEP, 1);
    episode_pull(0);
    episode_pull(1);
  endtask

  // ---------------------------------------------------------------------------
  // Second fragments with no split pending
  // ---------------------------------------------------------------------------
  // Such a fragment is dropped. Its streams arrive, but nothing of it reaches
  // a slot and it has no release entry, so the reference gives it no sector
  // and checks every other sector as if it had not come.
  function automatic int stray_fragment();
    int s;
    int r;
    s = new_sector(K_STRAY);
    sect[s].split = 1;
    sect[s].sb = $urandom_range(256, 4352);
    r = $urandom_range(0, 9);
    sect[s].outc[1] = r < 6 ? OUT_SM1 : (r < 9 ? OUT_SM2 : OUT_FAIL);
    return s;
  endfunction

  // the state of the last split sector and of its slot when a stray is taken
  task automatic stray_taken(input int s);
    int p;
    int h;
    int busy;
    p = last_split;
    busy = 0;
    for (int k = 0; k < SLOTS; k++) if (slot_sid[k] >= 0) busy++;
    $display("%0d: stray second fragment %0d after split sector %0d, %0d slots held", cyc, s, p,
             busy);
    if (p < 0 || sect[p].closed || sect[p].displaced) return;
    if (sect[p].overrun) begin
      n_stray[SY_OVERRUN]++;
      return;
    end
    h = slot_sid[sect[p].alloc_slot];
    if (h < 0 || sect[h].rel_done || busy < 2) return;
    if (h == p) n_stray[SY_OWN]++;
    else if (sect[h].done && sect[h].passes > 0) n_stray[SY_DECODED]++;
    else if (sect[h].sd_last < 0 || int'(cyc) <= sect[h].sd_last + 6) n_stray[SY_CAPT]++;
  endtask

  function automatic int split_sector();
    int s;
    s = new_sector(K_CAP);
    sect[s].split  = 1;
    sect[s].sb     = $urandom_range(256, 4352);
    sect[s].budget = 1;
    return s;
  endfunction

  // A split sector completes and is released alone while younger sectors hold
  // every other slot. A whole sector then takes its slot, and the stray
  // follows while that sector still captures its LLRs, or once it is decoded.
  // A split sector after the stray must be captured as usual.
  task automatic episode_stray_reused(input int st);
    int first;
    int s;
    int h;
    int x;
    int reached;
    reached = n_stray[st];
    hold_rdata = 1;
    first = nsect;
    s = split_sector();
    for (int k = 0; k < SLOTS - 1; k++) void'(cut_sector(1100, 4000, 1));
    run_plan(first, nsect);
    hold_rdata = 0;
    while (!sect[s].rel_done) idle_cycle();
    hold_rdata = 1;
    first = nsect;
    h = new_sector(K_CAP);
    sect[h].budget = 1;
    sect[h].gap[0] = 20;
    x = stray_fragment();
    if (st == SY_CAPT) begin
      run_plan(first, nsect);
    end else begin
      run_plan(h, h + 1);
      while (!(sect[h].done && sect[h].passes > 0)) idle_cycle();
      run_plan(x, x + 1);
    end
    if (sect[h].alloc_slot != sect[s].alloc_slot)
      fail($sformatf("sector %0d took slot %0d, not the lowest free slot %0d", h,
                     sect[h].alloc_slot, sect[s].alloc_slot));
    hold_rdata = 0;
    wait_released(sectors_before(nsect));
    first = nsect;
    void'(split_sector());
    run_plan(first, nsect);
    wait_released(sectors_before(nsect));
    if (n_stray[st] == reached) fail($sformatf("stray case %0d not reached", st));
  endtask

  // every slot held by whole sectors, so a split sector is overrun and both
  // its fragments are dropped, then the stray
  task automatic episode_stray_overrun();
    int first;
    int s;
    int w;
    int reached;
    reached = n_stray[SY_OVERRUN];
    hold_rdata = 1;
    first = nsect;
    for (int k = 0; k < SLOTS; k++) begin
      w = new_sector(K_CAP);
      sect[w].budget = 1;
      sect[w].gap[0] = 400;
    end
    s = split_sector();
    void'(stray_fragment());
    run_plan(first, nsect);
    expect_overrun(s, "split sector with every slot held");
    hold_rdata = 0;
    wait_released(sectors_before(nsect));
    first = nsect;
    void'(split_sector());
    run_plan(first, nsect);
    wait_released(sectors_before(nsect));
    if (n_stray[SY_OVERRUN] == reached) fail("stray after an overrun split sector not reached");
  endtask

  // the stray right behind the split sector's second fragment, which still
  // captures in its own slot, then a split sector
  task automatic episode_stray_own();
    int first;
    int s;
    int reached;
    reached = n_stray[SY_OWN];
    hold_rdata = 1;
    first = nsect;
    void'(cut_sector(1100, 4000, 1));
    s = split_sector();
    sect[s].gap[1] = 20;
    void'(stray_fragment());
    run_plan(first, nsect);
    hold_rdata = 0;
    wait_released(sectors_before(nsect));
    first = nsect;
    void'(split_sector());
    run_plan(first, nsect);
    wait_released(sectors_before(nsect));
    if (n_stray[SY_OWN] == reached) fail("stray behind its split sector not reached");
  endtask

  task automatic run_stray();
    for (int k = 0; k < 2; k++) begin
      episode_stray_reused(SY_CAPT);
      episode_stray_reused(SY_DECODED);
      episode_stray_overrun();
      episode_stray_own();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic reset_tb_state();
    rel_order.delete();
    fd_sid.delete();
    fd_first.delete();
    fd_frag.delete();
    sm_at.delete();
    sm_kind.delete();
    sm_idx.delete();
    slots_used = 0;
    alloc_q.delete();
    for (int k = 0; k < nsect; k++) begin
      sect[k].done       = 1;
      sect[k].in_dec     = 0;
      sect[k].in_it      = 0;
      sect[k].it_waiting = 0;
      sect[k].dec_ended  = 0;
      sect[k].it_ended   = 0;
    end
    job_on = 0;
    job_orphan = 0;
    it_sid = -1;
    it_orphan = 0;
    newest = -1;
    last_split = -1;
    stage_freed = 0;
    gate_last = -1;
    recl_at = -1;
    for (int k = 0; k < 4; k++) slot_sid[k] = -1;
    // a reset empties the store and frees the staging region
    stage_owner = -1;
    st_count    = 0;
    st_lba      = '0;
    model_next  = nsect;
    for (int k = 0; k < DL_LEN; k++) dline[k] = idle_rec();
  endtask

  task automatic wait_released(input int count);
    while (released < count) idle_cycle();
  endtask

  task automatic hold_for_overrun(input int first);
    // hold read data until SLOTS + 2 sectors of this part have started
    hold_rdata = 1;
    fork
      begin
        run_plan(first, nsect);
      end
      begin
        int started;
        do begin
          @(negedge clk);
          started = 0;
          for (int k = first; k < nsect; k++) started += sect[k].slotted + sect[k].overrun;
        end while (started < SLOTS + 2);
        repeat (2000) @(negedge clk);
        hold_rdata = 0;
      end
    join
  endtask

  initial begin
    errors         = 0;
    checks         = 0;
    cyc            = 0;
    released       = 0;
    nsect          = 0;
    nfrag          = 0;
    next_lba       = 32'h1000;
    hold_rdata     = 0;
    force_stat_rdy = 0;
    rdy_pct        = 80;
    pulls          = 0;
    forced         = 0;
    aborts         = 0;
    it_passes      = 0;
    overlaps       = 0;
    it_longest     = 0;
    comb_cols      = 0;
    n_used         = 0;
    n_updated      = 0;
    n_full         = 0;
    n_busy         = 0;
    n_unused_avg   = 0;
    n_mirror       = 0;
    n_clr_held     = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "map";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 40;
    cfg_dec_cfg = 32'h0000_0004;
    ctl_zone    = {232'd0, STEP};
    eq_tgt      = 24'h10_40_F8;
    ctl_fd_vld  = 0;
    ctl_fd_data = 0;
    ctl_rd_gate = 0;
    av_clr      = 0;
    dx_data     = 0;
    dw_data     = 0;
    reset_tb_state();
    #1 rst_n = 0;
    @(negedge clk);
    repeat (5) idle_cycle();
    rst_n = 1;

    case (scenario)
      "map": begin
        plan_map();
        run_plan(0, nsect);
        wait_released(nsect);
      end
      "ctl": begin
        plan_ctl();
        run_plan(0, 13);
        // fill the release queue: read data held until descriptors are held off
        hold_rdata = 1;
        fork
          run_plan(13, 13 + CTL_RUNS);
          begin
            int held;
            held = 0;
            while (held < 300) begin
              @(posedge clk);
              if (ctl_fd_vld && !ctl_fd_rdy) held++;
            end
            @(negedge clk);
            hold_rdata = 0;
          end
        join
        wait_released(13 + CTL_RUNS);
        hold_for_overrun(13 + CTL_RUNS);
        wait_released(nsect);
        begin
          int overruns;
          overruns = 0;
          for (int k = 0; k < nsect; k++) overruns += sect[k].overrun;
          if (overruns == 0) fail("no sector was an overrun");
          else $display("%0d overrun sectors", overruns);
        end
      end
      "rand": begin
        plan_rand(12);
        fork
          run_plan(0, nsect);
          begin
            // random read-data hold-offs and ready rates
            while (released < nsect) begin
              rdy_pct = $urandom_range(10, 100);
              hold_rdata = $urandom_range(0, 3) == 0;
              repeat ($urandom_range(200, 6000)) @(negedge clk);
            end
            hold_rdata = 0;
          end
        join
        wait_released(nsect);
      end
      "sched": begin
        plan_sched(24);
        rdy_pct = 95;
        run_plan(0, nsect);
        wait_released(nsect);
        $display(
            "%0d iterative passes (longest %0d cycles, %0d on a write-out), %0d aborts, %0d pull-ins, %0d forced sectors",
            it_passes, it_longest, overlaps, aborts, pulls, forced);
        if (overlaps == 0) fail("no iterative pass started on a write-out");
        if (it_passes == 0) fail("no iterative pass ran");
        if (aborts == 0) fail("no decoder pass was abandoned");
        if (pulls == 0) fail("no deadline was pulled in");
        if (forced == 0) fail("no sector was forced");
      end
      "reset": begin
        plan_reset(0);
        rdy_pct = 30;
        fork
          run_plan(0, nsect);
          begin
            // reset once sector 2 is streaming and earlier ones are in flight
            while (nfrag < 3) @(negedge clk);
            repeat (1500) @(negedge clk);
          end
        join_any
        disable fork;
        $display("reset with %0d fragments presented and %0d sectors released", nfrag, released);
        if (nfrag < 3 || released >= 2)
          fail("the reset did not fall with sector 2 presented and an earlier sector in flight");
        rst_n = 0;
        ctl_fd_vld = 0;
        pk_vld = 0;
        sd_vld = 0;
        repeat (4) idle_cycle();
        reset_tb_state();
        released = 0;
        rdy_pct  = 80;
        begin
          int first;
          first = nsect;
          plan_reset(1);
          // descriptor in the first cycle after reset
          rst_n = 1;
          run_plan(first, nsect);
          wait_released(nsect - first);
        end
      end
      "avg": begin
        plan_avg();
        rdy_pct = 90;
        run_plan(0, nsect);
        wait_released(sectors_before(nsect));
        repeat (400) idle_cycle();
        advance(nsect);
        if (av_reads !== 4'(st_count) || (st_count != 0 && av_lba !== st_lba))
          fail($sformatf("store holds %0d reads of %h, expected %0d of %h", av_reads, av_lba,
                         st_count, st_lba));
        $display(
            "%0d combined columns, %0d used, %0d avg reads alone, %0d updated, %0d full, %0d busy, %0d staging checks, %0d clears held",
            comb_cols, n_used, n_unused_avg, n_updated, n_full, n_busy, n_mirror, n_clr_held);
        if (comb_cols == 0) fail("no combined column was checked");
        if (n_used < 4) fail("fewer than four avg sectors combined the store");
        if (n_unused_avg < 3) fail("fewer than three avg sectors were decoded alone");
        if (n_full == 0) fail("no keep sector found the store full");
        if (n_busy == 0) fail("no keep sector found the staging region busy");
        if (n_updated < 10) fail("fewer than ten sweeps");
        if (n_mirror < 10) fail("fewer than ten staging regions checked");
        if (n_clr_held == 0) fail("no clear was held by a sweep");
      end
      "avg_reset": begin
        int first;
        int k;
        int a;
        // a keep read, an avg read behind it, and a reset in mid-sweep
        k = new_sector(K_CAP);
        sect[k].keep      = 1;
        sect[k].budget    = 1;
        sect[k].conv_pass = 0;
        a = retry(K_CAP, k, 0, 1, 0);
        rdy_pct = 90;
        fork
          run_plan(0, nsect);
          begin
            while (dut.sw_busy !== 1'b1) @(negedge clk);
            repeat (40) @(negedge clk);
          end
        join_any
        disable fork;
        $display("reset with sweep %0b, %0d sectors released", dut.sw_busy, released);
        if (dut.sw_busy !== 1'b1) fail("the reset did not fall during a sweep");
        rst_n = 0;
        ctl_fd_vld = 0;
        pk_vld = 0;
        sd_vld = 0;
        repeat (4) idle_cycle();
        reset_tb_state();
        if (av_reads !== 4'd0 || av_clr_pend !== 1'b0) fail("store not empty in reset");
        first = nsect;
        // the sectors lost in the reset count as released for the waits
        released = sectors_before(first);
        // keep and avg reads of the same LBA, the first descriptor in the first
        // cycle after reset
        k = retry(K_CAP, k, 1, 0, 0);
        sect[k].budget = 1;
        a = retry(K_CAP, k, 0, 1, WAIT_EMPTY);
        rst_n = 1;
        run_plan(first, nsect);
        wait_released(sectors_before(nsect));
        if (!sect[k].owner || !sect[k].updated || !sect[a].used || sect[a].reads_at != 1)
          fail("the read after reset was not kept alone and combined");
        else checks++;
      end
      "burst": begin
        int need;
        rdy_pct = 100;
        run_burst(72, 18, 0);
        wait_released(nsect);
        // the run must hold as many fragments as the read path can have in
        // flight, and the commands after it more release entries than
        // sixteen
        need = (DESC_TO_PK + SD_LAT) / 5 + 1;
        $display("MEASURED sbuf_burst_fragments %0d %0d", frag_peak, need);
        $display("MEASURED sbuf_burst_release_entries %0d -", entry_peak);
        if (frag_peak < need)
          fail($sformatf("%0d fragments in flight at most, %0d needed", frag_peak, need));
        if (entry_peak <= 16)
          fail($sformatf("%0d release entries needed at most, more than 16 wanted", entry_peak));
      end
      "close": begin
        int need;
        rdy_pct = 100;
        run_burst(0, 18, 1);
        wait_released(nsect);
        // the run must hold the fragments of every gate within the read
        // path's span before the last close, and one close for every
        // outstanding command
        need = (DESC_TO_PK + SD_LAT) / 5 + 1 + OUTSTANDING;
        $display("MEASURED sbuf_close_entries %0d %0d", frag_peak, need);
        $display("MEASURED sbuf_close_queue_peak %0d -", fq_peak);
        $display("MEASURED sbuf_close_closes %0d %0d", close_peak, closes);
        $display("MEASURED sbuf_close_release_entries %0d -", entry_peak);
        if (frag_peak < need)
          fail($sformatf("%0d entries in flight at most, %0d needed", frag_peak, need));
        if (close_peak < OUTSTANDING)
          fail($sformatf("%0d closes in flight at the peak, %0d needed", close_peak, OUTSTANDING));
      end
      "reclaim": begin
        run_reclaim();
        $display("reclaims %0d: queued %0d, samples %0d, LLRs %0d, ending %0d, ready %0d, load %0d, write-out %0d, iterative %0d, other %0d",
                 n_reclaims, n_stage[ST_QUEUED], n_stage[ST_SAMPLES], n_stage[ST_LLRS],
                 n_stage[ST_ENDING], n_stage[ST_DRDY], n_stage[ST_LOAD], n_stage[ST_WRITE_OUT],
                 n_stage[ST_ITER], n_stage[ST_OTHER]);
        $display("orphans: %0d decoder aborts, %0d decoder done, %0d met, %0d iterative, ended within %0d cycles",
                 n_orphan_abort, n_orphan_done, n_orphan_met, n_orphan_it, orphan_lat);
        $display("stale events: %0d statuses, %0d lengths; longest chain %0d",
                 n_stale_rel, n_stale_len, chain_max);
        $display("overruns: %0d by age, %0d by final keep, %0d by mark; staging %0d handed on, %0d freed, %0d retaken",
                 n_over_age, n_over_final, n_over_mark, n_handoff_keep, n_handoff_free,
                 n_free_reused);
        $display("age limit: %0d inside, %0d outside; pull-in: %0d free at 0.9946, %0d at the limit",
                 n_edge_in, n_edge_out, n_pull_free, n_pull_tight);
        for (int st = ST_QUEUED; st <= ST_ITER; st++)
        if (st != ST_ENDING && n_stage[st] == 0) fail($sformatf("no reclaim in stage %0d", st));
        if (n_orphan_abort == 0) fail("no orphaned decoder pass was aborted");
        if (n_orphan_it == 0) fail("no orphaned iterative pass ended");
        if (n_stale_rel == 0) fail("no new sector released after stale events");
        if (n_stale_len == 0) fail("no new sector's lengths checked after stale events");
        if (chain_max < 10) fail("no chain of ten reclaims");
        if (n_over_final < 2) fail("fewer than two overruns for a final keep sector");
        if (n_over_mark < 3) fail("fewer than three overruns for a write mark");
        if (n_handoff_keep == 0) fail("no staging region handed to a keep sector");
        if (n_handoff_free == 0 || n_free_reused == 0)
          fail("no staging region freed by a reclaim and taken by the next keep sector");
        if (n_edge_in < 2 || n_edge_out < 2) fail("age limit edge not reached at two steps");
        if (n_pull_free == 0 || n_pull_tight == 0) fail("pull-in margin not reached");
      end
      "stray": begin
        run_stray();
        $display("stray second fragments: %0d over a capturing sector, %0d over a decoded one, %0d after an overrun, %0d behind their split sector",
                 n_stray[SY_CAPT], n_stray[SY_DECODED], n_stray[SY_OVERRUN], n_stray[SY_OWN]);
        for (int k = 0; k < SY_CASES; k++)
        if (n_stray[k] == 0) fail($sformatf("stray case %0d not reached", k));
      end
      default: fail({"unknown scenario ", scenario});
    endcase

    repeat (50) idle_cycle();
    if (rel_order.size() != 0) fail("sectors left unreleased");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s, %0d sectors, %0d checks, %0d cycles", scenario, nsect, checks,
               cyc);
    end else begin
      $display("TEST FAILED: %s, %0d errors, %0d checks, %0d cycles", scenario, errors, checks,
               cyc);
    end
    $finish;
  end

endmodule
