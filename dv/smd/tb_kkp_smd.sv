// ============================================================================
// tb_kkp_smd.sv : sync-mark detector testbench, model and scenario checks
// ============================================================================

module tb_kkp_smd_core #(
    parameter int LANES = 8
);

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle smd_ref_new(input int lanes);
  import "DPI-C" function void smd_ref_free(input chandle h);
  import "DPI-C" function void smd_ref_set(
    input chandle h,
    input int vld,
    input int cnt,
    input int dec,
    input int sof,
    input int eof,
    input int cfg,
    input int win
  );
  import "DPI-C" function void smd_ref_step(input chandle h);
  import "DPI-C" function int smd_ref_out(input chandle h);
  import "DPI-C" function int smd_ref_out_idx(input chandle h);
  import "DPI-C" function int smd_ref_out_rec(input chandle h);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             pk_vld = 1'b0;
  logic [      3:0] pk_cnt = '0;
  logic [LANES-1:0] pk_dec = '0;
  logic             pk_sof = 1'b0;
  logic             pk_eof = 1'b0;
  logic [     31:0] cfg_sm_cfg = '0;
  logic [     31:0] cfg_sm_win = '0;
  wire              sm_pre;
  wire              sm_track;
  wire              sm_align;
  wire  [     15:0] sm_align_idx;
  wire              sm_align_rec;
  wire              sm_fail;

  kkp_smd #(
      .LANES(LANES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pk_vld      (pk_vld),
      .pk_cnt      (pk_cnt),
      .pk_dec      (pk_dec),
      .pk_sof      (pk_sof),
      .pk_eof      (pk_eof),
      .cfg_sm_cfg  (cfg_sm_cfg),
      .cfg_sm_win  (cfg_sm_win),
      .sm_pre      (sm_pre),
      .sm_track    (sm_track),
      .sm_align    (sm_align),
      .sm_align_idx(sm_align_idx),
      .sm_align_rec(sm_align_rec),
      .sm_fail     (sm_fail)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  localparam logic [31:0] SM1 = 32'h80F5_B4A3;
  localparam logic [31:0] SM2 = 32'h548C_1BE0;

  typedef enum int {
    SC_SM1,        // SM1 with up to thr errors
    SC_RECOVER,    // SM1 over thr errors, SM2 within
    SC_BOTH_LOST,  // both marks over thr errors
    SC_NO_PRE,     // no preamble at all
    SC_PRE_WIN,    // preamble window closes before the run completes
    SC_SM1_WIN,    // SM1 outside its short window, found through SM2
    SC_SM2_WIN,    // SM1 lost, SM2 outside its window
    SC_END_SM1,    // fragment ends during the SM1 search
    SC_END_SM2,    // fragment ends during the SM2 search
    SC_EDGE,       // run completes on SM1's first bit, SM1 ends on the window's first index
    SC_NUM
  } scenario_t;

  int     cycles;
  int     errors;
  longint checks;
  int     scen_seen  [SC_NUM];
  int     err_seen   [   0:4];
  int     offset_seen[   0:7];
  chandle mdl;

  // current fragment
  bit     bits       [     $];
  int     frag_no;
  int     frag_scen;
  int     frag_thr;
  int     frag_data0;
  int     pos;

  // events collected per fragment (fragment of the group two cycles back)
  int     grp_frag   [     3];
  int     ev_align   [int];
  int     ev_fail    [int];
  int     ev_track   [int];
  int     ev_pre     [int];
  int     ev_idx     [int];
  int     ev_rec     [int];
  int     exp_scen   [int];
  int     exp_data0  [int];
  int     exp_seen   [int];

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic push_mark(input logic [31:0] mark, input int nerr, input bit wipe);
    int flip[$];
    while (flip.size() < nerr) begin
      int b;
      b = rnd(0, 31);
      if (!(b inside {flip})) flip.push_back(b);
    end
    for (int j = 0; j < 32; j++) begin
      bit v;
      v = wipe ? 1'($urandom) : mark[31-j];
      if (j inside {flip}) v = ~v;
      bits.push_back(v);
    end
  endtask

  // Build the decisions of one fragment and set the registers for it
  task automatic new_fragment();
    int lead, run, w0, w1, w2, e1, e2, tail;
    bit pre;
    frag_no++;
    frag_scen = rnd(0, SC_NUM - 1);
    scen_seen[frag_scen]++;
    frag_thr = rnd(0, 3);
    run = rnd(16, 64);
    lead = rnd(0, 80);
    w0 = lead + 128 + 16;
    w1 = 192;
    w2 = 192;
    pre = 1'b1;
    e1 = rnd(0, (frag_thr == 3) ? 2 : frag_thr);
    e2 = rnd(0, (frag_thr == 3) ? 2 : frag_thr);
    tail = rnd(0, 200);
    case (frag_scen)
      SC_RECOVER:   e1 = rnd(((frag_thr == 3) ? 2 : frag_thr) + 1, 6);
      SC_BOTH_LOST: begin
        e1 = rnd(((frag_thr == 3) ? 2 : frag_thr) + 1, 6);
        e2 = rnd(((frag_thr == 3) ? 2 : frag_thr) + 1, 6);
      end
      SC_NO_PRE:    pre = 1'b0;
      SC_PRE_WIN:   w0 = rnd(0, run);
      SC_SM1_WIN:   w1 = rnd(0, 20);
      SC_SM2_WIN: begin
        e1 = 8;
        w2 = rnd(0, 20);
      end
      SC_END_SM1:   tail = -1;
      SC_END_SM2:   e1 = 8;
      SC_EDGE: begin
        run  = 127;
        lead = rnd(1, 80);
        w0   = lead + 128 + 16;
      end
      default: ;
    endcase
    err_seen[e1>4?4 : e1]++;
    cfg_sm_cfg = {16'($urandom), 8'(run), 6'(rnd(0, 63)), 2'(frag_thr)};
    cfg_sm_win = {2'(rnd(0, 3)), 10'(w2), 10'(w1), 10'(w0)};

    bits.delete();
    for (int k = 0; k < lead; k++) bits.push_back(1'($urandom));
    // the bit before the preamble breaks the pattern, so the run starts in the preamble
    if (frag_scen == SC_EDGE) bits[lead-1] = 1'b1;
    for (int k = 0; k < 128; k++)
      bits.push_back(pre ? (((k % 4) < 2) ? 1'b1 : 1'b0) : 1'($urandom));
    if (tail < 0) begin
      // ends inside the SM1 window
      for (int k = 0; k < rnd(0, 20); k++) bits.push_back(1'($urandom));
    end else begin
      push_mark(SM1, e1 > 6 ? 0 : e1, e1 > 6);
      frag_data0 = bits.size();
      for (int k = 0; k < 1024; k++) bits.push_back(1'($urandom));
      if (frag_scen == SC_END_SM2) begin
        for (int k = 0; k < rnd(0, 20); k++) bits.push_back(1'($urandom));
      end else begin
        push_mark(SM2, e2, 1'b0);
        for (int k = 0; k < tail; k++) bits.push_back(1'($urandom));
        for (int k = 0; k < 16; k++) bits.push_back(((k % 4) < 2) ? 1'b1 : 1'b0);
      end
    end
    offset_seen[frag_data0%LANES]++;
    exp_scen[frag_no] = frag_scen;
    exp_data0[frag_no] = frag_data0;
    pos = 0;
  endtask

  task automatic drive_cycle();
    int cnt;
    pk_vld = 1'b0;
    pk_cnt = '0;
    pk_sof = 1'b0;
    pk_eof = 1'b0;
    pk_dec = LANES'($urandom);
    if (pos >= bits.size() && ($urandom % 4) == 0) new_fragment();
    if (pos < bits.size() && ($urandom % 5) != 0) begin
      pk_vld = 1'b1;
      cnt = bits.size() - pos;
      if (cnt > LANES) cnt = LANES;
      pk_cnt = 4'(cnt);
      pk_sof = (pos == 0);
      for (int l = 0; l < cnt; l++) pk_dec[l] = bits[pos+l];
      pos += cnt;
      pk_eof = (pos == bits.size());
    end
    smd_ref_set(mdl, int'(pk_vld), int'(pk_cnt), int'(pk_dec), int'(pk_sof), int'(pk_eof),
                int'(cfg_sm_cfg), int'(cfg_sm_win));
  endtask

  task automatic check(input bit ok, input string what, input int got, input int exp);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s got %0d expected %0d", cycles, what, got, exp);
    end
  endtask

  task automatic compare_cycle();
    int e, f;
    e = smd_ref_out(mdl);
    check({sm_fail, sm_align, sm_track, sm_pre} == 4'(e), "events", int'({
          sm_fail, sm_align, sm_track, sm_pre}), e);
    check(sm_align_idx == 16'(smd_ref_out_idx(mdl)), "sm_align_idx", int'(sm_align_idx),
          smd_ref_out_idx(mdl));
    check(sm_align_rec == 1'(smd_ref_out_rec(mdl)), "sm_align_rec", int'(sm_align_rec),
          smd_ref_out_rec(mdl));

    f = grp_frag[1];
    if (sm_pre) ev_pre[f] = ev_pre.exists(f) ? ev_pre[f] + 1 : 1;
    if (sm_track) ev_track[f] = ev_track.exists(f) ? ev_track[f] + 1 : 1;
    if (sm_fail) ev_fail[f] = ev_fail.exists(f) ? ev_fail[f] + 1 : 1;
    if (sm_align) begin
      ev_align[f] = ev_align.exists(f) ? ev_align[f] + 1 : 1;
      ev_idx[f]   = int'(sm_align_idx);
      ev_rec[f]   = int'(sm_align_rec);
    end
    grp_frag[2] = grp_frag[1];
    grp_frag[1] = grp_frag[0];
    grp_frag[0] = pk_vld ? frag_no : -1;
  endtask

  // Outcome of a finished fragment against its scenario
  task automatic check_outcome(input int f);
    int na, nf, nt;
    na = ev_align.exists(f) ? ev_align[f] : 0;
    nf = ev_fail.exists(f) ? ev_fail[f] : 0;
    nt = ev_track.exists(f) ? ev_track[f] : 0;
    check(na + nf == 1, $sformatf("fragment %0d: one outcome", f), na + nf, 1);
    check(nt == 1, $sformatf("fragment %0d: one track", f), nt, 1);
    case (exp_scen[f])
      SC_SM1, SC_EDGE: begin
        check(na == 1 && ev_rec[f] == 0 && ev_idx[f] == exp_data0[f], $sformatf(
              "fragment %0d scenario %0d (fail %0d track %0d pre %0d): align index",
              f,
              exp_scen[f],
              nf,
              nt,
              ev_pre.exists(
                  f
              )
              ), (na != 0) ? ev_idx[f] : -1, exp_data0[f]);
      end
      SC_RECOVER, SC_SM1_WIN: begin
        check(na == 1 && ev_rec[f] == 1 && ev_idx[f] == exp_data0[f], $sformatf(
              "fragment %0d recovered: align index", f), (na != 0) ? ev_idx[f] : -1, exp_data0[f]);
      end
      default: begin
        check(nf == 1, $sformatf("fragment %0d scenario %0d: sync failure", f, exp_scen[f]), nf, 1);
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    int reset_at;
    int checked_frags;
    if (!$value$plusargs("cycles=%d", total)) total = 20000;
    reset_at = total / 2 + rnd(0, 100);
    grp_frag = '{-1, -1, -1};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    mdl   = smd_ref_new(LANES);
    for (cycles = 0; cycles < total; cycles++) begin
      @(negedge clk);
      if (cycles == reset_at) begin
        // reset in mid-traffic: the open fragment is dropped, traffic restarts at once
        rst_n = 1'b0;
        repeat (3) begin
          @(negedge clk);
          check(!sm_pre && !sm_track && !sm_align && !sm_fail, "quiet in reset", 0, 0);
        end
        rst_n = 1'b1;
        smd_ref_free(mdl);
        mdl = smd_ref_new(LANES);
        exp_scen.delete(frag_no);
        if (pos < 4 * LANES) exp_scen.delete(frag_no - 1);
        grp_frag = '{-1, -1, -1};
        new_fragment();
      end
      drive_cycle();
      smd_ref_step(mdl);
      compare_cycle();
    end

    // scenario outcome of every fragment that finished well before the end
    checked_frags = 0;
    foreach (exp_scen[f]) begin
      if (f < frag_no - 1) begin
        check_outcome(f);
        checked_frags++;
      end
    end
    for (int s = 0; s < SC_NUM; s++) begin
      if (scen_seen[s] == 0) begin
        errors++;
        $error("scenario %0d never run", s);
      end
    end
    for (int e = 0; e <= 3; e++) begin
      if (err_seen[e] == 0) begin
        errors++;
        $error("SM1 with %0d errors never run", e);
      end
    end
    for (int o = 0; o < LANES; o++) begin
      if (offset_seen[o] == 0) begin
        errors++;
        $error("mark at offset %0d never run", o);
      end
    end
    if (checked_frags < 20) begin
      errors++;
      $error("too few fragments checked: %0d", checked_frags);
    end
    $display("smd L%0d: %0d cycles, %0d checks, %0d fragments with outcomes checked", LANES, total,
             checks, checked_frags);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    repeat (limit + 1000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

module tb_kkp_smd_large;
  tb_kkp_smd_core #(.LANES(8)) u_tb ();
endmodule

module tb_kkp_smd_small;
  tb_kkp_smd_core #(.LANES(4)) u_tb ();
endmodule
