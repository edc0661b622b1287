// ============================================================================
// tb_kkp_eq.sv : equalizer testbench against the C reference model
// ============================================================================

module tb_kkp_eq_core #(
    parameter int READERS = 2,
    parameter int LANES   = 8
);

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle eq_ref_new(
    input int readers,
    input int lanes
  );
  import "DPI-C" function void eq_ref_free(input chandle h);
  import "DPI-C" function void eq_ref_set_baud(
    input chandle h,
    input int r,
    input int lane,
    input int v
  );
  import "DPI-C" function void eq_ref_set_ld(
    input chandle h,
    input int lane,
    input int smp,
    input int dec,
    input int era
  );
  import "DPI-C" function void eq_ref_set_zone(
    input chandle h,
    input int word,
    input int v
  );
  import "DPI-C" function void eq_ref_set_gain(
    input chandle h,
    input int v
  );
  import "DPI-C" function void eq_ref_set_gate(
    input chandle h,
    input int gate,
    input int cmd_first
  );
  import "DPI-C" function int eq_ref_queue_errors(input chandle h);
  import "DPI-C" function int eq_ref_live_tgt(input chandle h);
  import "DPI-C" function void eq_ref_set_cycle(
    input chandle h,
    input int bd_cnt,
    input int bd_era,
    input int sof,
    input int sof_cmd,
    input int eof,
    input int ld_cnt,
    input int ld_sof,
    input int ld_eof
  );
  import "DPI-C" function void eq_ref_step(input chandle h);
  import "DPI-C" function int eq_ref_out_cnt(input chandle h);
  import "DPI-C" function int eq_ref_out_marks(input chandle h);
  import "DPI-C" function int eq_ref_out_smp(
    input chandle h,
    input int lane
  );
  import "DPI-C" function int eq_ref_out_era(
    input chandle h,
    input int lane
  );
  import "DPI-C" function int eq_ref_out_tgt(input chandle h);
  import "DPI-C" function int eq_ref_out_mse_vld(input chandle h);
  import "DPI-C" function int eq_ref_out_mse(input chandle h);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  localparam int LAG = READERS == 1 ? 4 : 5;

  // Gate to baud stream through the front end's delay line and timing
  // recovery, and the command queue depth that it needs
  localparam int DLY = 384 / LANES + 48;
  localparam int GATE_TO_BAUD = DLY + 13;
  localparam int CMD_DEPTH = GATE_TO_BAUD / 5 + 1;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [                 3:0] bd_cnt = '0;
  logic [READERS*LANES*10-1:0] bd_smp = '0;
  logic [           LANES-1:0] bd_era = '0;
  logic                        bd_sof = 1'b0;
  logic                        bd_sof_cmd = 1'b0;
  logic                        bd_eof = 1'b0;
  logic [               255:0] ctl_zone = '0;
  logic                        ctl_rd_gate = 1'b0;
  logic                        ctl_rd_cmd_first = 1'b0;
  logic [                31:0] cfg_lms_gain = '0;
  logic [                 3:0] ld_cnt = '0;
  logic [         LANES*8-1:0] ld_smp = '0;
  logic [           LANES-1:0] ld_dec = '0;
  logic [           LANES-1:0] ld_era = '0;
  logic                        ld_sof = 1'b0;
  logic                        ld_eof = 1'b0;
  wire  [                 3:0] eq_cnt;
  wire  [         LANES*8-1:0] eq_smp;
  wire  [           LANES-1:0] eq_era;
  wire                         eq_sof;
  wire                         eq_sof_cmd;
  wire                         eq_eof;
  wire  [                23:0] eq_tgt;
  wire                         eq_mse_vld;
  wire  [                15:0] eq_mse;

  kkp_eq #(
      .READERS(READERS),
      .LANES  (LANES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .bd_cnt      (bd_cnt),
      .bd_smp      (bd_smp),
      .bd_era      (bd_era),
      .bd_sof      (bd_sof),
      .bd_sof_cmd  (bd_sof_cmd),
      .bd_eof      (bd_eof),
      .ctl_zone    (ctl_zone),
      .ctl_rd_gate (ctl_rd_gate),
      .ctl_rd_cmd_first(ctl_rd_cmd_first),
      .cfg_lms_gain(cfg_lms_gain),
      .ld_cnt      (ld_cnt),
      .ld_smp      (ld_smp),
      .ld_dec      (ld_dec),
      .ld_era      (ld_era),
      .ld_sof      (ld_sof),
      .ld_eof      (ld_eof),
      .eq_cnt      (eq_cnt),
      .eq_smp      (eq_smp),
      .eq_era      (eq_era),
      .eq_sof      (eq_sof),
      .eq_sof_cmd  (eq_sof_cmd),
      .eq_eof      (eq_eof),
      .eq_tgt      (eq_tgt),
      .eq_mse_vld  (eq_mse_vld),
      .eq_mse      (eq_mse)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  int           cycles;
  int           errors;
  longint       checks;
  longint       lanes_checked;
  int           mse_reports;
  int           loads;
  int           frozen_loads;
  int           cnt_seen      [0:LANES];
  int           frag_left;
  int           gap_left;
  int           amp;
  int           era_rate;
  bit           in_frag;
  bit           first_baud;
  // Gate rises ahead of the baud stream: each rise plans one fragment, due a
  // random delay later, and carries the command-first bit.
  typedef struct {
    int due;
    bit cmd;
  } plan_t;
  plan_t        plans         [$];
  int           gate_left;
  int           gate_low;
  int           cmd_planned;
  int           queue_peak;
  // Bursts of short fragments, each due exactly as late as the front end
  // and timing recovery can make it
  bit           burst_mode;
  int           burst_left;
  bit           burst_all_cmd;
  int           bursts_full;
  // Target convergence: decisions through a known target, wrong seed
  bit           target_mode;
  int           true_g     [3];
  bit           dec_prev   [2];
  logic   [3:0] dly_cnt       [    LAG];
  logic         dly_sof       [    LAG];
  logic         dly_eof       [    LAG];
  chandle       mdl;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int smp_rnd();
    return rnd(-amp, amp - 1);
  endfunction

  // New zone entry: random seeds and target, freeze sometimes
  task automatic new_zone();
    logic [255:0] z;
    if (target_mode) begin
      // the seed's g1 and g2 are off by 10 and -8 codes, taps are not checked
      z = '0;
      for (int k = 0; k < 24; k++) z[64+8*k+:8] = 8'(rnd(-20, 20));
      z[32+:24] = {8'(true_g[2] - 8), 8'(true_g[1] + 10), 8'(true_g[0])};
      ctl_zone = z;
      return;
    end
    z = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    z[28] = ($urandom % 4) == 0;
    if (($urandom % 2) == 0) begin
      // moderate seeds so that the output is not always saturated
      for (int k = 0; k < 24; k++) z[64+8*k+:8] = 8'(rnd(-40, 40));
      z[64+8*3+:8] = 8'(rnd(20, 64));
      z[32+:24]    = {8'(rnd(-32, 32)), 8'(rnd(-48, 48)), 8'(rnd(16, 48))};
    end
    ctl_zone = z;
  endtask

  task automatic new_gain();
    if (target_mode) begin
      cfg_lms_gain = {19'd0, 5'd10, 3'd0, 5'd31};
      return;
    end
    cfg_lms_gain = $urandom;
    cfg_lms_gain[4:0] = 5'(rnd(4, 22));
    cfg_lms_gain[12:8] = 5'(rnd(0, 14));
  endtask

  // Gate: high for a while, then low for at least four cycles. A rise plans
  // a fragment and, while fewer than two command starts wait, may start a
  // command.
  task automatic drive_gate();
    if (ctl_rd_gate) begin
      gate_left--;
      if (gate_left <= 0) begin
        ctl_rd_gate = 1'b0;
        gate_low = rnd(4, 20);
      end
    end else if (gate_low > 0) begin
      gate_low--;
    end else if (plans.size() < 3) begin
      plan_t p;
      ctl_rd_gate = 1'b1;
      gate_left = target_mode ? 400 : rnd(1, 60);
      p.cmd = (cmd_planned < 2) && (target_mode ? (loads == 0 && cmd_planned == 0) : (($urandom % 3) == 0 || loads == 0));
      p.due = cycles + (target_mode ? 2 : rnd(1, 120));
      ctl_rd_cmd_first = p.cmd;
      if (p.cmd) cmd_planned++;
      if (cmd_planned > queue_peak) queue_peak = cmd_planned;
      plans.push_back(p);
    end
  endtask

  // Burst gates: high for one cycle and low for four, so first gates rise
  // five cycles apart, with pauses between the bursts
  task automatic drive_gate_burst();
    if (ctl_rd_gate) begin
      ctl_rd_gate = 1'b0;
      gate_low = (burst_left > 0) ? 3 : rnd(40, 300);
    end else if (gate_low > 0) begin
      gate_low--;
    end else begin
      plan_t p;
      if (burst_left == 0) begin
        burst_left = rnd(CMD_DEPTH - 2, CMD_DEPTH + 12);
        burst_all_cmd = ($urandom % 2) == 0;
      end
      burst_left--;
      ctl_rd_gate = 1'b1;
      p.cmd = burst_all_cmd || ($urandom % 4) != 0;
      p.due = cycles + GATE_TO_BAUD;
      ctl_rd_cmd_first = p.cmd;
      if (p.cmd) cmd_planned++;
      if (cmd_planned > queue_peak) queue_peak = cmd_planned;
      if (cmd_planned == CMD_DEPTH) bursts_full++;
      plans.push_back(p);
    end
  endtask

  // Drive one cycle of inputs and feed the model
  task automatic drive_cycle();
    int cnt;
    cnt        = 0;
    bd_sof     = 1'b0;
    bd_sof_cmd = 1'b0;
    bd_eof     = 1'b0;
    if (burst_mode) drive_gate_burst();
    else drive_gate();
    if (!in_frag) begin
      if (gap_left > 0) begin
        gap_left--;
      end else if (plans.size() > 0 && plans[0].due <= cycles) begin
        in_frag    = 1'b1;
        first_baud = 1'b1;
        frag_left  = target_mode ? 3000 : burst_mode ? rnd(1, LANES) : rnd(20, 900);
        amp        = (rnd(0, 2) == 0) ? 512 : ((rnd(0, 1) != 0) ? 200 : 60);
        era_rate   = (rnd(0, 3) == 0 && !target_mode) ? 20 : 0;
        if (($urandom % 8) == 0) new_gain();
      end
    end
    if (in_frag) begin
      cnt = target_mode ? LANES : (first_baud || ($urandom % 6) != 0) ? rnd(1, LANES) : 0;
      if (cnt > frag_left) cnt = frag_left;
      // a burst fragment is a single cycle, so the next one starts when due
      if (burst_mode) frag_left = cnt;
      if (first_baud && cnt > 0) begin
        bd_sof = 1'b1;
        bd_sof_cmd = plans[0].cmd;
        if (plans[0].cmd) cmd_planned--;
        void'(plans.pop_front());
        first_baud = 1'b0;
      end
      frag_left -= cnt;
      if (frag_left == 0) begin
        bd_eof   = 1'b1;
        in_frag  = 1'b0;
        gap_left = (rnd(0, 3) == 0 || burst_mode) ? 0 : rnd(1, 12);
      end
    end
    if (bd_sof_cmd) begin
      loads++;
      if (dut.u_cmdq.head_freeze) frozen_loads++;
    end
    // the zone may change at any time, it is read only at a command's first gate
    if (!target_mode && (($urandom % 200) == 0 || bd_sof_cmd && ($urandom % 2) == 0 ||
                         burst_mode && ($urandom % 2) == 0))
      new_zone();

    bd_cnt = 4'(cnt);
    cnt_seen[cnt]++;
    for (int r = 0; r < READERS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        bd_smp[(r*LANES+l)*10+:10] = 10'(smp_rnd());
        eq_ref_set_baud(mdl, r, l, int'($signed(bd_smp[(r*LANES+l)*10+:10])));
      end
    end
    for (int l = 0; l < LANES; l++) begin
      bd_era[l] = (era_rate != 0) && (rnd(0, 99) < era_rate);
    end

    // decision stream: the counts and markers of the baud stream five cycles back
    ld_cnt = dly_cnt[LAG-1];
    ld_sof = dly_sof[LAG-1];
    ld_eof = dly_eof[LAG-1];
    for (int d = LAG - 1; d > 0; d--) begin
      dly_cnt[d] = dly_cnt[d-1];
      dly_sof[d] = dly_sof[d-1];
      dly_eof[d] = dly_eof[d-1];
    end
    dly_cnt[0] = bd_cnt;
    dly_sof[0] = bd_sof;
    dly_eof[0] = bd_eof;
    for (int l = 0; l < LANES; l++) begin
      ld_smp[l*8+:8] = 8'(rnd(-128, 127));
      ld_dec[l]      = 1'($urandom);
      ld_era[l]      = (rnd(0, 99) < 5);
      if (target_mode) begin
        // samples through the true target, from the lanes in order
        int a0, a1, a2, y;
        ld_era[l] = 1'b0;
        a0 = ld_dec[l] ? 1 : -1;
        a1 = dec_prev[0] ? 1 : -1;
        a2 = dec_prev[1] ? 1 : -1;
        y = true_g[0] * a0 + true_g[1] * a1 + true_g[2] * a2 + rnd(-3, 3);
        ld_smp[l*8+:8] = 8'(y);
        if (l < ld_cnt) begin
          dec_prev[1] = dec_prev[0];
          dec_prev[0] = ld_dec[l];
        end
      end
      eq_ref_set_ld(mdl, l, int'($signed(ld_smp[l*8+:8])), int'(ld_dec[l]), int'(ld_era[l]));
    end

    for (int w = 0; w < 8; w++) eq_ref_set_zone(mdl, w, int'(ctl_zone[32*w+:32]));
    eq_ref_set_gain(mdl, int'(cfg_lms_gain));
    eq_ref_set_gate(mdl, int'(ctl_rd_gate), int'(ctl_rd_cmd_first));
    eq_ref_set_cycle(mdl, int'(bd_cnt), int'(bd_era), int'(bd_sof), int'(bd_sof_cmd), int'(bd_eof),
                     int'(ld_cnt), int'(ld_sof), int'(ld_eof));
  endtask

  task automatic check(input bit ok, input string what, input int got, input int exp);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s got %0d expected %0d", cycles, what, got, exp);
    end
  endtask

  // Compare the outputs of the cycle with the model
  task automatic compare_cycle();
    int ecnt;
    ecnt = eq_ref_out_cnt(mdl);
    check(eq_cnt == 4'(ecnt), "eq_cnt", int'(eq_cnt), ecnt);
    check({eq_eof, eq_sof_cmd, eq_sof} == 3'(eq_ref_out_marks(mdl)), "markers", int'({
          eq_eof, eq_sof_cmd, eq_sof}), eq_ref_out_marks(mdl));
    check(eq_tgt == 24'(eq_ref_out_tgt(mdl)), "eq_tgt", int'(eq_tgt), eq_ref_out_tgt(mdl));
    check(eq_mse_vld == 1'(eq_ref_out_mse_vld(mdl)), "eq_mse_vld", int'(eq_mse_vld),
          eq_ref_out_mse_vld(mdl));
    if (eq_ref_out_mse_vld(mdl) != 0) begin
      mse_reports++;
      check(eq_mse == 16'(eq_ref_out_mse(mdl)), "eq_mse", int'(eq_mse), eq_ref_out_mse(mdl));
    end
    for (int l = 0; l < ecnt && l < LANES; l++) begin
      lanes_checked++;
      check(int'($signed(eq_smp[l*8+:8])) == eq_ref_out_smp(mdl, l), $sformatf("eq_smp[%0d]", l),
            int'($signed(eq_smp[l*8+:8])), eq_ref_out_smp(mdl, l));
      check(eq_era[l] == 1'(eq_ref_out_era(mdl, l)), $sformatf("eq_era[%0d]", l), int'(eq_era[l]),
            eq_ref_out_era(mdl, l));
    end
  endtask

  task automatic start_after_reset();
    if (mdl != null) eq_ref_free(mdl);
    mdl = eq_ref_new(READERS, LANES);
    in_frag = 1'b0;
    gap_left = 0;
    plans.delete();
    cmd_planned = 0;
    ctl_rd_gate = 1'b0;
    ctl_rd_cmd_first = 1'b0;
    gate_low = 0;
    burst_left = 0;
    for (int d = 0; d < LAG; d++) begin
      dly_cnt[d] = '0;
      dly_sof[d] = 1'b0;
      dly_eof[d] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    int reset_at;
    if (!$value$plusargs("cycles=%d", total)) total = 20000;
    target_mode = $test$plusargs("target");
    burst_mode = $test$plusargs("burst");
    true_g = '{32, 22, -6};
    reset_at = target_mode ? total + 1 : total / 2 + rnd(0, 100);
    new_zone();
    new_gain();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_after_reset();
    for (cycles = 0; cycles < total; cycles++) begin
      @(negedge clk);
      if (cycles == reset_at) begin
        // reset in mid-traffic, then traffic again from the first cycle after it
        rst_n = 1'b0;
        repeat (3) begin
          @(negedge clk);
          check(eq_cnt == 4'd0 && !eq_mse_vld && !eq_sof && !eq_eof, "quiet in reset", int'(eq_cnt),
                0);
        end
        rst_n = 1'b1;
        start_after_reset();
      end
      drive_cycle();
      eq_ref_step(mdl);
      compare_cycle();
    end

    for (int c = 0; c <= LANES; c++) begin
      if (cnt_seen[c] == 0 && !target_mode) begin
        errors++;
        $error("count %0d never driven", c);
      end
    end
    if (eq_ref_queue_errors(mdl) != 0) begin
      errors++;
      $error("the model's command queue over- or underflowed %0d times", eq_ref_queue_errors(mdl));
    end
    if (target_mode) begin
      int live, g1, g2;
      live = eq_ref_live_tgt(mdl);
      g1 = int'($signed(8'(live >> 8)));
      g2 = int'($signed(8'(live >> 16)));
      $display("MEASURED eq_target_g1_error %0d 1", g1 - true_g[1]);
      $display("MEASURED eq_target_g2_error %0d 1", g2 - true_g[2]);
      $display("MEASURED eq_target_snapshot %0d/%0d/%0d -", int'($signed(eq_tgt[7:0])), int'($signed(eq_tgt[15:8])),
               int'($signed(eq_tgt[23:16])));
      if (g1 - true_g[1] > 1 || g1 - true_g[1] < -1 || g2 - true_g[2] > 1 || g2 - true_g[2] < -1) begin
        errors++;
        $error("target g1 %0d g2 %0d after %0d cycles at step shift 10, true %0d %0d", g1, g2, total, true_g[1],
               true_g[2]);
      end
      if (loads != 1) begin
        errors++;
        $error("%0d command loads, expected one", loads);
      end
    end else if (lanes_checked < 1000 || mse_reports < 5 || loads < 5 || frozen_loads < 1 || queue_peak < 2) begin
      errors++;
      $error("too little checked: lanes %0d, mse %0d, loads %0d, frozen %0d", lanes_checked,
             mse_reports, loads, frozen_loads);
    end
    if (burst_mode && (queue_peak != CMD_DEPTH || bursts_full < 3)) begin
      errors++;
      $error("bursts reached %0d waiting command starts (%0d times at %0d), expected %0d at least three times",
             queue_peak, bursts_full, CMD_DEPTH, CMD_DEPTH);
    end
    $display(
        "eq R%0d L%0d: %0d cycles, %0d checks, %0d lanes, %0d mse reports, %0d loads (%0d frozen), %0d command starts waiting at most",
        READERS, LANES, total, checks, lanes_checked, mse_reports, loads, frozen_loads, queue_peak);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    repeat (limit + 1000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

module tb_kkp_eq_large;
  tb_kkp_eq_core #(
      .READERS(2),
      .LANES  (8)
  ) u_tb ();
endmodule

module tb_kkp_eq_small;
  tb_kkp_eq_core #(
      .READERS(1),
      .LANES  (4)
  ) u_tb ();
endmodule
