// ============================================================================
// tb_kkp_sbuf_order.sv : store order testbench
// ============================================================================

`timescale 1ns / 1ps

`ifndef KKP_ORDER_SLOTS
`define KKP_ORDER_SLOTS 4
`endif

module tb_kkp_sbuf_order;

  localparam int SLOTS = `KKP_ORDER_SLOTS;
  localparam int NLBA = 3;
  localparam logic [47:0] LBA_BASE = 48'hA5C3_0000_1000;

  // corner cases that the run must reach
  localparam int C_B2B = 0;
  localparam int C_MARK = 1;
  localparam int C_WE_NOW = 2;
  localparam int C_WE_HELD = 3;
  localparam int C_CLR_SWEEP = 4;
  localparam int C_CLR_AVG = 5;
  localparam int C_FULL = 6;
  localparam int C_CONV = 7;
  localparam int C_COMB = 8;
  localparam int C_WAIT = 9;
  localparam int C_RESET = 10;
  localparam int NCASES = 11;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               al_vld;
  logic [        1:0] al_slot;
  logic               al_keep;
  logic               al_avg;
  logic [       47:0] al_lba;
  logic               we_vld;
  logic [       47:0] we_lba;
  logic               we_rdy;
  logic               fe_vld;
  logic [        1:0] fe_slot;
  logic               fe_close;
  logic               fe_fail;
  logic [  SLOTS-1:0] slot_final;
  logic [  SLOTS-1:0] slot_ok;
  logic               dj_start;
  logic [        1:0] dj_slot;
  logic [  SLOTS-1:0] avg_wait;
  logic [SLOTS*3-1:0] slot_shift;
  logic [SLOTS*8-1:0] slot_user;
  logic [  SLOTS-1:0] slot_step_done;
  logic               fr_vld;
  logic [        1:0] fr_slot;
  logic               sg_own;
  logic [        1:0] sg_slot;
  logic               sg_clr;
  logic               sw_start;
  logic [       47:0] sw_lba;
  logic               sw_busy;
  logic               sw_done;
  logic               sw_updated;
  logic               sw_full;
  logic               em_req;
  logic [       47:0] em_lba;
  logic               av_hold;
  logic [        3:0] av_reads;
  logic [       47:0] av_lba;

  always #5 clk = !clk;

  kkp_sbuf_order #(
      .SLOTS(SLOTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .al_vld        (al_vld),
      .al_slot       (al_slot),
      .al_keep       (al_keep),
      .al_avg        (al_avg),
      .al_lba        (al_lba),
      .we_vld        (we_vld),
      .we_lba        (we_lba),
      .we_rdy        (we_rdy),
      .fe_vld        (fe_vld),
      .fe_slot       (fe_slot),
      .fe_close      (fe_close),
      .fe_fail       (fe_fail),
      .slot_final    (slot_final),
      .slot_ok       (slot_ok),
      .dj_start      (dj_start),
      .dj_slot       (dj_slot),
      .avg_wait      (avg_wait),
      .slot_shift    (slot_shift),
      .slot_user     (slot_user),
      .slot_step_done(slot_step_done),
      .slot_pin      (),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .sg_own        (sg_own),
      .sg_slot       (sg_slot),
      .sg_clr        (sg_clr),
      .sw_start      (sw_start),
      .sw_lba        (sw_lba),
      .sw_busy       (sw_busy),
      .sw_done       (sw_done),
      .sw_updated    (sw_updated),
      .sw_full       (sw_full),
      .em_req        (em_req),
      .em_lba        (em_lba),
      .av_hold       (av_hold),
      .av_reads      (av_reads),
      .av_lba        (av_lba)
  );

  // ---------------------------------------------------------------------------
  // Run control and reporting
  // ---------------------------------------------------------------------------
  int cyc = 0;
  int errors = 0;
  int checks = 0;
  int cases[NCASES];
  int comb_by_count[9];
  int sectors = 0;
  int cycles_total = 200000;
  int resets_req = 0;
  int phase = 0;
  int phase_start = 0;
  int phase_full = 0;
  int seed = 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic int chance(int num, int den);
    return ($urandom_range(den - 1) < num) ? 1 : 0;
  endfunction

  function automatic logic [47:0] lba_pick();
    return LBA_BASE + (48'(($urandom_range(NLBA - 1))) << 40) + 48'($urandom_range(NLBA - 1));
  endfunction

  function automatic logic [2:0] shift_ref(int c);
    if (c == 0) return 3'd0;
    if (c == 1) return 3'd1;
    if (c <= 3) return 3'd2;
    if (c <= 7) return 3'd3;
    return 3'd4;
  endfunction

  // ---------------------------------------------------------------------------
  // Store model: count, LBA, sweep timing and the firmware clear
  // ---------------------------------------------------------------------------
  int          st_c;
  logic [47:0] st_lba;
  bit          st_busy;
  bit          st_done;
  bit          st_upd;
  bit          st_full;
  bit          st_fresh;
  logic [47:0] st_step_lba;
  int          st_timer;
  bit          st_pend;
  bit          st_clr_now;
  bit          st_was_sweep_held;
  bit          st_was_avg_held;

  function automatic void store_reset();
    st_c = 0;
    st_lba = '0;
    st_busy = 0;
    st_done = 0;
    st_upd = 0;
    st_full = 0;
    st_fresh = 0;
    st_step_lba = '0;
    st_timer = 0;
    st_pend = 0;
    st_was_sweep_held = 0;
    st_was_avg_held = 0;
  endfunction

  // One clock of the store, from this cycle's requests
  function automatic void store_step(bit clr_pulse);
    bit clr_apply;
    bit done_n;
    done_n = 0;
    if (sw_start && st_busy) fail("sw_start while a sweep runs");
    if (em_req && st_busy) fail("em_req while a sweep runs");
    if (sw_start && em_req) fail("sw_start and em_req in one cycle");

    // clear hold cases
    if (st_pend && st_busy && !st_was_sweep_held) begin
      cases[C_CLR_SWEEP]++;
      st_was_sweep_held = 1;
    end
    if (st_pend && !st_busy && av_hold && !st_was_avg_held) begin
      cases[C_CLR_AVG]++;
      st_was_avg_held = 1;
    end
    clr_apply = st_pend && !st_busy && !av_hold && !sw_start;

    if (sw_start) begin
      st_busy = 1;
      st_step_lba = sw_lba;
      st_fresh = (st_c == 0) || (st_lba != sw_lba);
      if (st_c == 8 && st_lba == sw_lba) begin
        done_n  = 1;
        st_upd  = 0;
        st_full = 1;
      end else begin
        st_timer = $urandom_range(2, 14);
      end
    end else if (st_done) begin
      st_busy = 0;
    end else if (st_busy) begin
      if (st_timer == 0) begin
        done_n  = 1;
        st_upd  = 1;
        st_full = 0;
      end else begin
        st_timer--;
      end
    end
    if (st_done && st_upd) begin
      st_c   = st_fresh ? 1 : st_c + 1;
      st_lba = st_step_lba;
    end
    if (em_req && st_c != 0 && em_lba == st_lba) st_c = 0;
    if (clr_apply) begin
      st_c = 0;
      st_pend = 0;
      st_was_sweep_held = 0;
      st_was_avg_held = 0;
    end else if (clr_pulse) begin
      st_pend = 1;
    end
    st_done = done_n;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment: capture, decoder passes and release, as the scheduler gives
  // them
  // ---------------------------------------------------------------------------
  typedef enum int {
    E_FREE,
    E_CAPT,
    E_READY,
    E_RUN,
    E_GAP,
    E_FINAL
  } est_t;

  est_t        est         [SLOTS];
  int          etimer      [SLOTS];
  int          ebudget     [SLOTS];
  int          epasses     [SLOTS];
  bit          eok         [SLOTS];
  bit          ekeep       [SLOTS];
  bit          eavg        [SLOTS];
  logic [47:0] elba        [SLOTS];
  bit          ealigned    [SLOTS];
  bit          estarted    [SLOTS];
  logic [ 2:0] eshift      [SLOTS];
  int          efrags      [SLOTS];
  int          envq        [    $];
  bit          dec_busy;
  int          dec_slot;
  int          dec_timer;
  bit          take_now;
  int          take_slot;

  // events for the next cycle
  bit          nx_al;
  int          nx_al_slot;
  bit          nx_keep;
  bit          nx_avg;
  logic [47:0] nx_lba;
  bit          nx_fe;
  int          nx_fe_slot;
  bit          nx_fe_fail;
  bit          nx_fe_close;
  bit          clr_pulse;

  // phase settings, in 1/1000
  int          p_alloc;
  int          p_keep;
  int          p_avg;
  int          p_ok;
  int          p_we;
  int          p_clr;
  int          p_force;
  bit          one_lba;

  function automatic void env_reset();
    for (int s = 0; s < SLOTS; s++) begin
      est[s] = E_FREE;
      estarted[s] = 0;
    end
    envq.delete();
    dec_busy = 0;
    take_now = 0;
    nx_al = 0;
    nx_fe = 0;
  endfunction

  function automatic void set_phase(int p);
    phase = p;
    case (p)
      // keep sectors of one LBA that all fail, to fill the store
      0: begin
        p_alloc = 40;
        p_keep = 1000;
        p_avg = 600;
        p_ok = 0;
        p_we = 0;
        p_clr = 0;
        p_force = 0;
        one_lba = 1;
      end
      // every kind of sector, write events and clears
      default: begin
        p_alloc = 30;
        p_keep = 550;
        p_avg = 550;
        p_ok = 350;
        p_we = 8;
        p_clr = 4;
        p_force = 1;
        one_lba = 0;
      end
    endcase
  endfunction

  function automatic int free_slot();
    int n = 0;
    int pick = -1;
    for (int s = 0; s < SLOTS; s++) begin
      if (est[s] == E_FREE) begin
        n++;
        if ($urandom_range(n - 1) == 0) pick = s;
      end
    end
    return pick;
  endfunction

  function automatic int oldest_ready();
    foreach (envq[i]) begin
      if (est[envq[i]] == E_READY && !avg_wait[envq[i]]) return envq[i];
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of the store order rules
  // ---------------------------------------------------------------------------
  bit          r_busy   [SLOTS];
  bit          r_keep   [SLOTS];
  bit          r_avg    [SLOTS];
  logic [47:0] r_lba    [SLOTS];
  bit          r_kept   [SLOTS];
  bit          r_ref    [SLOTS];
  bit          r_alig   [SLOTS];
  bit          r_strt   [SLOTS];
  bit          r_used   [SLOTS];
  int          r_reads  [SLOTS];
  int          r_shift  [SLOTS];
  bit          r_cused  [SLOTS];
  int          r_creads [SLOTS];
  int          r_cshift [SLOTS];
  bit          r_pend   [SLOTS];
  bit          r_run    [SLOTS];
  bit          r_mark   [SLOTS];
  bit          r_upd    [SLOTS];
  bit          r_full   [SLOTS];
  int          rq       [    $];
  bit          r_own;
  int          r_oslot;
  bit          r_clr;
  bit          r_held;
  logic [47:0] r_hlba;
  bit          r_settle;
  bit          r_live;
  bit          r_sw;
  logic [47:0] r_swlba;
  bit          r_em;
  logic [47:0] r_emlba;

  function automatic void ref_reset();
    for (int s = 0; s < SLOTS; s++) begin
      r_busy[s] = 0;
      r_pend[s] = 0;
      r_run[s] = 0;
      r_mark[s] = 0;
      r_keep[s] = 0;
      r_avg[s] = 0;
      r_strt[s] = 0;
      r_used[s] = 0;
      r_reads[s] = 0;
      r_shift[s] = 0;
      r_upd[s] = 0;
      r_full[s] = 0;
      r_ref[s] = 0;
      r_cused[s] = 0;
      r_creads[s] = 0;
      r_cshift[s] = 0;
    end
    rq.delete();
    r_own = 0;
    r_oslot = 0;
    r_clr = 0;
    r_held = 0;
    r_hlba = '0;
    r_settle = 0;
    r_live = 0;
    r_sw = 0;
    r_em = 0;
    r_swlba = '0;
    r_emlba = '0;
  endfunction

  function automatic bit quiet_now();
    return !sw_busy && !r_sw && !r_em && !sw_done && !r_settle;
  endfunction

  function automatic bit has_work(int s);
    return r_busy[s] && (r_pend[s] || r_run[s] || r_mark[s]);
  endfunction

  function automatic int head_of();
    foreach (rq[i]) if (has_work(rq[i])) return rq[i];
    return -1;
  endfunction

  // store work or an open avg sector ahead of slot s in command order
  function automatic bit work_ahead(int s);
    foreach (rq[i]) begin
      if (rq[i] == s) return 0;
      if (has_work(rq[i])) return 1;
    end
    return 0;
  endfunction

  function automatic bit avg_open_ahead(int s);
    foreach (rq[i]) begin
      if (rq[i] == s) return 0;
      if (r_avg[rq[i]] && !slot_final[rq[i]]) return 1;
    end
    return 0;
  endfunction

  function automatic bit use_now(int s);
    return r_avg[s] && av_reads != 0 && av_lba == r_lba[s];
  endfunction

  function automatic bit takes_mark(int s);
    if (!r_busy[s] || r_lba[s] != we_lba) return 0;
    if (r_keep[s]) return r_pend[s] || r_run[s];
    return r_avg[s] && !slot_final[s];
  endfunction

  function automatic void check_bit(string name, int s, logic got, logic exp);
    checks++;
    if (got !== exp) fail($sformatf("%s[%0d] is %b, expected %b", name, s, got, exp));
  endfunction

  // Outputs of this cycle against the reference
  function automatic void ref_check();
    bit q;
    bit hold;
    q = quiet_now();
    hold = 0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [7:0] user;
      logic [2:0] sh;
      bit wait_exp;
      wait_exp = r_busy[s] && r_avg[s] && !r_strt[s] && (work_ahead(s) || r_held || !q);
      check_bit("avg_wait", s, avg_wait[s], wait_exp);
      sh = r_strt[s] ? 3'(r_shift[s]) : (use_now(s) ? shift_ref(av_reads) : 3'd0);
      checks++;
      if (slot_shift[s*3+:3] !== sh)
        fail($sformatf("slot_shift[%0d] is %0d, expected %0d", s, slot_shift[s*3+:3], sh));
      user = (r_keep[s] || r_avg[s]) ? {r_ref[s], r_full[s], r_upd[s], r_used[s], r_strt[s] ? 4'(r_reads[s]) : 4'd0} : 8'd0;
      if (r_busy[s]) begin
        checks++;
        if (slot_user[s*8+:8] !== user)
          fail($sformatf("slot_user[%0d] is %h, expected %h", s, slot_user[s*8+:8], user));
      end
      check_bit("slot_step_done", s, slot_step_done[s],
                !(r_pend[s] || r_run[s] || r_mark[s]) || !r_busy[s]);
      if (r_busy[s] && r_strt[s] && r_used[s] && !slot_final[s]) hold = 1;
      if (dj_start && dj_slot == s && r_busy[s] && !r_strt[s] && r_cused[s]) hold = 1;
    end
    check_bit("av_hold", 0, av_hold, hold);
    check_bit("we_rdy", 0, we_rdy, r_live && !r_held);
    check_bit("sg_own", 0, sg_own, r_own);
    if (r_own) check_bit("sg_slot", 0, sg_slot == 2'(r_oslot), 1'b1);
    check_bit("sg_clr", 0, sg_clr, r_clr);
    check_bit("sw_start", 0, sw_start, r_sw);
    if (r_sw) check_bit("sw_lba", 0, sw_lba == r_swlba, 1'b1);
    check_bit("em_req", 0, em_req, r_em);
    if (r_em) check_bit("em_lba", 0, em_lba == r_emlba, 1'b1);
  endfunction

  // One clock of the reference, from this cycle's inputs
  function automatic void ref_step();
    bit q;
    int hd;
    bit marks;
    bit act_held;
    bit act_we;
    bit free_head;
    bit do_step;
    bit do_mark;
    bit sweep;
    bit conv;
    bit owner_end;
    bit new_owner;
    bit n_sw;
    bit n_em;
    logic [47:0] n_swlba;
    logic [47:0] n_emlba;
    bit mark_now[SLOTS];

    q = quiet_now();
    hd = head_of();

    // write event
    marks = 0;
    for (int s = 0; s < SLOTS; s++) begin
      mark_now[s] = we_vld && takes_mark(s);
      if (mark_now[s]) marks = 1;
    end
    if (we_vld && al_vld && (al_keep || al_avg) && al_lba == we_lba) marks = 1;
    act_held = r_held && q;
    act_we = we_vld && !marks && !r_held && q;
    free_head = q && !r_held && !(we_vld && !marks) && hd >= 0;
    do_step = 0;
    do_mark = 0;
    if (free_head) begin
      do_step = r_pend[hd] && slot_final[hd] && !avg_open_ahead(hd);
      do_mark = !r_pend[hd] && !r_run[hd] && r_mark[hd] && (r_keep[hd] || slot_final[hd]);
    end
    sweep = do_step && !slot_ok[hd] && r_kept[hd] && r_alig[hd];
    conv = do_step && slot_ok[hd];
    owner_end = r_own && ((do_step && !sweep && r_oslot == hd) || (sw_done && r_run[r_oslot]));
    if (we_vld && marks) cases[C_MARK]++;
    if (act_we) cases[C_WE_NOW]++;
    if (we_vld && !marks && !act_we) cases[C_WE_HELD]++;
    if (conv && r_keep[hd]) cases[C_CONV]++;

    // store requests
    n_sw = sweep;
    n_swlba = sweep ? r_lba[hd] : r_swlba;
    n_em = act_held || act_we || conv || do_mark;
    n_emlba = r_emlba;
    if (act_held) n_emlba = r_hlba;
    else if (act_we) n_emlba = we_lba;
    else if (conv || do_mark) n_emlba = r_lba[hd];

    // slot updates
    for (int s = 0; s < SLOTS; s++) begin
      bit un;
      un = use_now(s);
      if (fe_vld && fe_slot == s && !fe_fail && !fe_close) r_alig[s] = 1;
      if (dj_start && dj_slot == s && r_busy[s] && !r_strt[s]) begin
        r_strt[s]  = 1;
        r_used[s]  = r_cused[s];
        r_reads[s] = r_creads[s];
        r_shift[s] = r_cshift[s];
        if (r_cused[s]) begin
          cases[C_COMB]++;
          comb_by_count[r_creads[s]-1]++;
        end
      end
      if (mark_now[s]) r_mark[s] = 1;
      if (s == hd && do_step) begin
        r_pend[s] = 0;
        r_run[s]  = sweep;
      end
      if (s == hd && do_mark) r_mark[s] = 0;
      if (r_run[s] && sw_done && !(s == hd && do_step)) begin
        r_run[s]  = 0;
        r_upd[s]  = sw_updated;
        r_full[s] = sw_full;
      end
      r_cused[s]  = un;
      r_creads[s] = un ? av_reads + 1 : 1;
      r_cshift[s] = r_strt[s] ? r_shift[s] : (un ? shift_ref(av_reads) : 0);
    end
    if (fr_vld) begin
      r_busy[fr_slot] = 0;
      foreach (rq[i]) begin
        if (rq[i] == fr_slot) begin
          rq.delete(i);
          break;
        end
      end
    end
    if (al_vld) begin
      int a;
      a = al_slot;
      r_busy[a] = 1;
      rq.push_back(a);
      r_keep[a] = al_keep;
      r_avg[a]  = al_avg;
      r_lba[a]  = al_lba;
      r_kept[a] = al_keep && !r_own;
      r_ref[a]  = al_keep && r_own;
      if (al_keep && r_own) cases[C_B2B]++;
      r_alig[a]  = 0;
      r_strt[a]  = 0;
      r_used[a]  = 0;
      r_reads[a] = 0;
      r_shift[a] = 0;
      r_pend[a]  = al_keep;
      r_run[a]   = 0;
      r_upd[a]   = 0;
      r_full[a]  = 0;
      r_mark[a]  = we_vld && (al_keep || al_avg) && al_lba == we_lba;
    end

    // staging owner, held empty and requests
    new_owner = al_vld && al_keep && !r_own;
    r_clr = new_owner;
    if (new_owner) begin
      r_own   = 1;
      r_oslot = al_slot;
    end else if (owner_end) begin
      r_own = 0;
    end
    if (act_held) r_held = 0;
    else if (we_vld && !marks && !act_we) begin
      r_held = 1;
      r_hlba = we_lba;
    end
    r_settle = sw_done || r_em;
    r_sw = n_sw;
    r_swlba = n_swlba;
    r_em = n_em;
    r_emlba = n_emlba;
    r_live = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Transaction checks that do not use the reference
  // ---------------------------------------------------------------------------
  // The shift handed to a pass comes from the store's count and LBA
  function automatic void check_take(int s);
    logic [2:0] exp;
    if (!estarted[s]) begin
      exp = (eavg[s] && st_c != 0 && st_lba == elba[s]) ? shift_ref(st_c) : 3'd0;
      eshift[s] = exp;
    end else begin
      exp = eshift[s];
    end
    checks++;
    if (slot_shift[s*3+:3] !== exp)
      fail($sformatf("pass of slot %0d takes shift %0d, store gives %0d", s, slot_shift[s*3+:3], exp
           ));
  endfunction

  // User bits at release
  function automatic void check_release(int s);
    logic [7:0] u;
    u = slot_user[s*8+:8];
    checks++;
    if (!ekeep[s] && !eavg[s]) begin
      if (u !== 8'd0) fail($sformatf("slot %0d without keep or avg has user %h", s, u));
      return;
    end
    if ((u[3:0] == 0) != !estarted[s])
      fail($sformatf("slot %0d reads %0d, started %0d", s, u[3:0], estarted[s]));
    if (u[4] && !(eavg[s] && u[3:0] >= 2))
      fail($sformatf("slot %0d used with reads %0d", s, u[3:0]));
    if (u[4] != (eshift[s] != 0))
      fail($sformatf("slot %0d used %0d with shift %0d", s, u[4], eshift[s]));
    if (u[7] && !ekeep[s]) fail($sformatf("slot %0d busy without keep", s));
    if ((u[5] || u[6]) && !(ekeep[s] && !eok[s] && ealigned[s] && !u[7]))
      fail($sformatf("slot %0d updated or full without a sweep", s));
    if (ekeep[s] && !eok[s] && ealigned[s] && !u[7] && (u[5] == u[6]))
      fail($sformatf("slot %0d kept and failed but neither updated nor full", s));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic void drive_idle();
    al_vld = 0;
    al_slot = 0;
    al_keep = 0;
    al_avg = 0;
    al_lba = '0;
    we_vld = 0;
    we_lba = '0;
    fe_vld = 0;
    fe_slot = 0;
    fe_close = 0;
    fe_fail = 0;
    slot_final = '0;
    slot_ok = '0;
    dj_start = 0;
    dj_slot = 0;
    fr_vld = 0;
    fr_slot = 0;
    sw_busy = 0;
    sw_done = 0;
    sw_updated = 0;
    sw_full = 0;
    av_reads = 0;
    av_lba = '0;
    clr_pulse = 0;
  endfunction

  function automatic void drive_inputs();
    drive_idle();
    sw_busy = st_busy;
    sw_done = st_done;
    sw_updated = st_upd;
    sw_full = st_full;
    av_reads = 4'(st_c);
    av_lba = st_lba;
    for (int s = 0; s < SLOTS; s++) begin
      slot_final[s] = (est[s] == E_FINAL);
      slot_ok[s] = (est[s] == E_FINAL) && eok[s];
    end
    if (nx_al) begin
      al_vld  = 1;
      al_slot = 2'(nx_al_slot);
      al_keep = nx_keep;
      al_avg  = nx_avg;
      al_lba  = nx_lba;
    end
    if (nx_fe) begin
      fe_vld   = 1;
      fe_slot  = 2'(nx_fe_slot);
      fe_fail  = nx_fe_fail;
      fe_close = nx_fe_close;
    end
    if (take_now) begin
      dj_start = 1;
      dj_slot  = 2'(take_slot);
    end
    if (envq.size() > 0 && est[envq[0]] == E_FINAL && slot_step_done[envq[0]] && chance(1, 4)) begin
      fr_vld  = 1;
      fr_slot = 2'(envq[0]);
    end
    if (we_rdy && chance(p_we, 1000)) begin
      we_vld = 1;
      we_lba = one_lba ? LBA_BASE : lba_pick();
    end
    clr_pulse = chance(p_clr, 1000);
  endfunction

  // One clock of the environment, from this cycle's outputs
  function automatic void env_step();
    int s;
    nx_al = 0;
    nx_fe = 0;
    take_now = 0;

    // release
    if (fr_vld) begin
      check_release(fr_slot);
      est[fr_slot] = E_FREE;
      void'(envq.pop_front());
    end

    // decoder
    if (dec_busy) begin
      if (dec_timer == 0) begin
        s = dec_slot;
        dec_busy = 0;
        if (chance(1, 10)) begin
          est[s] = E_READY;
        end else begin
          epasses[s]++;
          eok[s] = chance(p_ok, 1000);
          if (eok[s] || epasses[s] >= ebudget[s]) est[s] = E_FINAL;
          else begin
            est[s] = E_GAP;
            etimer[s] = $urandom_range(1, 12);
          end
        end
      end else begin
        dec_timer--;
      end
    end else begin
      s = oldest_ready();
      if (s >= 0) begin
        check_take(s);
        estarted[s] = 1;
        take_now = 1;
        take_slot = s;
        dec_busy = 1;
        dec_slot = s;
        est[s] = E_RUN;
        dec_timer = $urandom_range(3, 40);
      end
    end

    // capture, waits and deadlines
    for (int k = 0; k < SLOTS; k++) begin
      case (est[k])
        E_CAPT: begin
          if (etimer[k] == 0) begin
            if (!ealigned[k] || chance(1, 20)) begin
              est[k] = E_FINAL;
              eok[k] = 0;
            end else begin
              est[k] = E_READY;
            end
          end else begin
            etimer[k]--;
            if (!nx_fe && efrags[k] > 0 && chance(1, 4)) begin
              nx_fe = 1;
              nx_fe_slot = k;
              nx_fe_fail = !one_lba && chance(15, 100);
              nx_fe_close = !one_lba && !nx_fe_fail && chance(5, 100);
              if (!nx_fe_fail && !nx_fe_close) ealigned[k] = 1;
              efrags[k]--;
            end
          end
        end
        E_GAP: begin
          if (etimer[k] == 0) est[k] = E_READY;
          else etimer[k]--;
        end
        E_READY: begin
          if (avg_wait[k]) cases[C_WAIT]++;
          if (!(take_now && take_slot == k) && chance(p_force, 2000)) begin
            est[k] = E_FINAL;
            eok[k] = 0;
          end
        end
        default: ;
      endcase
    end

    // allocation
    if (chance(p_alloc, 1000)) begin
      s = free_slot();
      if (s >= 0 && !(fr_vld && fr_slot == s)) begin
        nx_al = 1;
        nx_al_slot = s;
        nx_keep = chance(p_keep, 1000);
        nx_avg = chance(p_avg, 1000);
        nx_lba = one_lba ? LBA_BASE : lba_pick();
        est[s] = E_CAPT;
        etimer[s] = $urandom_range(6, 30);
        efrags[s] = $urandom_range(1, 2);
        ebudget[s] = $urandom_range(1, 3);
        epasses[s] = 0;
        eok[s] = 0;
        ekeep[s] = nx_keep;
        eavg[s] = nx_avg;
        elba[s] = nx_lba;
        ealigned[s] = 0;
        estarted[s] = 0;
        eshift[s] = 0;
        envq.push_back(s);
        sectors++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  int reset_at[$];

  initial begin
    string names[NCASES];
    int missing;
    names = '{
        "two keep back to back",
        "write event marking",
        "write event applied at once",
        "write event held",
        "clear held by a sweep",
        "clear held by an avg sector",
        "full store",
        "converged keep",
        "combining first pass",
        "first pass held by avg_wait",
        "reset in mid-traffic"
    };
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("cycles=%d", cycles_total));
    void'($value$plusargs("resets=%d", resets_req));
    for (int k = 1; k <= resets_req; k++)
    reset_at.push_back(cycles_total * k / (resets_req + 1) + 17);
    foreach (cases[k]) cases[k] = 0;

    drive_idle();
    store_reset();
    env_reset();
    ref_reset();
    set_phase(0);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Each pass of the loop is one cycle, entered at its falling edge
    while (cyc < cycles_total) begin
      cyc++;
      // fill phases, each until the store is full, between mixed phases
      if (phase == 0 && (cases[C_FULL] > phase_full || cyc - phase_start > 30000)) begin
        set_phase(1);
        phase_start = cyc;
      end else if (phase == 1 && cyc - phase_start > 15000) begin
        set_phase(0);
        phase_start = cyc;
        phase_full  = cases[C_FULL];
      end

      // reset in mid-traffic, then an allocation in the first cycle after it
      if (reset_at.size() > 0 && cyc == reset_at[0]) begin
        void'(reset_at.pop_front());
        if (envq.size() > 0 || st_busy) cases[C_RESET]++;
        rst_n = 1'b0;
        drive_idle();
        repeat (3) @(negedge clk);
        store_reset();
        env_reset();
        ref_reset();
        rst_n = 1'b1;
        nx_al = 1;
        nx_al_slot = 0;
        nx_keep = 1;
        nx_avg = 1;
        nx_lba = LBA_BASE;
        est[0] = E_CAPT;
        etimer[0] = 10;
        efrags[0] = 1;
        ebudget[0] = 2;
        epasses[0] = 0;
        eok[0] = 0;
        ekeep[0] = 1;
        eavg[0] = 1;
        elba[0] = LBA_BASE;
        ealigned[0] = 0;
        estarted[0] = 0;
        eshift[0] = 0;
        envq.push_back(0);
      end

      drive_inputs();
      #1;
      ref_check();
      if (sw_done && sw_full) cases[C_FULL]++;
      ref_step();
      env_step();
      store_step(clr_pulse);
      @(negedge clk);
    end

    missing = 0;
    for (int c = 1; c <= 8; c++) begin
      $display("combining first passes with %0d reads in the store: %0d", c, comb_by_count[c]);
      if (comb_by_count[c] == 0) begin
        missing++;
        $display("ERROR: no combining first pass with %0d reads in the store", c);
      end
    end
    for (int k = 0; k < NCASES; k++) begin
      if (k == C_RESET && resets_req == 0) continue;
      $display("case %0d (%s): %0d", k, names[k], cases[k]);
      if (cases[k] == 0) begin
        missing++;
        $display("ERROR: case not reached: %s", names[k]);
      end
    end
    $display("order SLOTS=%0d: %0d cycles, %0d sectors, %0d checks, %0d errors, %0d cases missing",
             SLOTS, cyc, sectors, checks, errors, missing);
    if (errors == 0 && missing == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
