// ============================================================================
// tb_kkp_top_corner.svh : abort, zone, overrun, power-up and cut-pass cases
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  bit need_abort_rule;     // next write taken at once after an abort, its gate after the statuses
  int need_split_overrun;  // overrun split sectors whose second part found a slot free
  int need_it_cut;         // iterative-pass fragments cut at the detector's input
  int need_servo_after_d;  // clk resets after a wedge's burst D and before its word
  bit pready_powerup;      // pready checked from the reset's fall to the first pclk edge
  int expect_err_cmd;      // ERR_CMD[15:0] at the end, -1 for no check

  initial begin
    need_abort_rule = $test$plusargs("need_abort_rule");
    if (!$value$plusargs("need_split_overrun=%d", need_split_overrun)) need_split_overrun = 0;
    if (!$value$plusargs("need_it_cut=%d", need_it_cut)) need_it_cut = 0;
    pready_powerup = $test$plusargs("pready_powerup");
    if (!$value$plusargs("expect_err_cmd=%d", expect_err_cmd)) expect_err_cmd = -1;
    if (!$value$plusargs("need_servo_after_d=%d", need_servo_after_d)) need_servo_after_d = 0;
  end

  // ==========================================================================
  // Zone lines of the writer copy
  // ==========================================================================
  // The writer copy turns reads into writes and needs only their data beats,
  // which a write takes whether legal or not, so a zone line's queued field
  // is dropped there.
  function automatic string without_queued(input string line);
    for (int i = 0; i + 7 < line.len(); i++) begin
      if (line.substr(i, i + 7) == " queued=") begin
        int j;
        j = i + 8;
        while (j < line.len() && line[j] != " ") j++;
        return {line.substr(0, i - 1), j < line.len() ? line.substr(j, line.len() - 1) : ""};
      end
    end
    return line;
  endfunction

  // ==========================================================================
  // Write after an abort
  // ==========================================================================
  // The formatter rule lets the next write gate rise only after the last
  // aborted write status has left on m_stat. The cycles of the abort, of the
  // next write command's second word, of the last aborted write status and of
  // the first write gate after the abort are kept, so that a test can show
  // that the command was taken at once and that its gate kept the rule.
  longint abort_at;
  longint abort_next_cmd;
  longint abort_last_stat;
  longint abort_next_gate;
  int     abort_stats;
  bit     abort_wr_before;
  bit     abort_second;
  bit     abort_second_write;

  initial begin
    abort_at        = -1;
    abort_next_cmd  = -1;
    abort_last_stat = -1;
    abort_next_gate = -1;
  end

  always @(posedge pclk) begin
    if (presetn === 1'b1 && psel === 1'b1 && pwrite === 1'b1 && paddr == KKP_R_CTRL && pwdata[0] &&
        abort_at < 0)
      abort_at = cycle;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && abort_at >= 0) begin
      if (m_stat_tvalid === 1'b1 && m_stat_tready === 1'b1 && m_stat_tdata[63:60] == 4'h2 &&
          m_stat_tdata[48+KKP_F_ABORTED_BIT]) begin
        abort_last_stat = cycle;
        abort_stats++;
      end
      if (s_cmd_tvalid === 1'b1 && s_cmd_tready === 1'b1) begin
        if (abort_second) begin
          if (abort_second_write && abort_next_cmd < 0) abort_next_cmd = cycle;
          abort_second = 1'b0;
        end else if (cmd_words(s_cmd_tdata) == 2) begin
          abort_second       = 1'b1;
          abort_second_write = cmd_op(s_cmd_tdata) == 2;
        end
      end
      if (wr_gate === 1'b1 && !abort_wr_before && abort_next_gate < 0) abort_next_gate = cycle;
    end
    abort_wr_before = wr_gate === 1'b1;
  end

  function automatic int abort_rule_missed();
    if (abort_at < 0 || abort_stats == 0) begin
      if (!need_abort_rule) return 0;
      tb_fail("no write was aborted, the test needs one");
      return 1;
    end
    $display("[tb] write abort at cycle %0d: %0d aborted write statuses, the last taken at %0d; next write taken at %0d, its first gate at %0d (%s the formatter rule)",
             abort_at, abort_stats, abort_last_stat, abort_next_cmd, abort_next_gate,
             abort_next_gate > abort_last_stat ? "within" : "against");
    if (!need_abort_rule) return 0;
    if (abort_next_cmd < 0 || abort_next_cmd > abort_last_stat) begin
      tb_fail("the next write was not taken before the last aborted status left");
      return 1;
    end
    if (abort_next_gate <= abort_last_stat) begin
      tb_fail("the next write gate rose before the last aborted status left");
      return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Overrun of a split sector
  // ==========================================================================
  // A split sector whose first fragment found every slot taken is an overrun
  // sector, and its second fragment is dropped with it. The case aimed at has
  // a slot free again when that second fragment's descriptor is accepted.
  bit split_overrun [bit [31:0]];
  int split_overrun_free;
  int split_overrun_seen;

  always @(posedge clk) begin
    bit [31:0] lba;
    if (rst_n !== 1'b1) begin
      split_overrun.delete();
`ifndef KKP_TB_GATES
    end else if (u_dut.ctl_fd_vld === 1'b1 && u_dut.ctl_fd_rdy === 1'b1 &&
                 u_dut.ctl_fd_data[45] === 1'b1) begin
      lba = u_dut.ctl_fd_data[31:0];
      if (u_dut.ctl_fd_data[46] === 1'b0 && u_dut.ctl_fd_data[47] === 1'b0 &&
          u_dut.ctl_fd_data[48] === 1'b0) begin
        split_overrun[lba] = ovr_slots >= SLOTS;
        if (ovr_slots >= SLOTS) split_overrun_seen++;
      end else if (u_dut.ctl_fd_data[46] === 1'b1 && split_overrun.exists(lba) &&
                   split_overrun[lba]) begin
        $display("[tb] second part of overrun split sector LBA %0d with %0d of %0d slots taken",
                 lba, ovr_slots, SLOTS);
        if (ovr_slots < SLOTS) split_overrun_free++;
      end
`endif
    end
  end

  // ==========================================================================
  // pready in the power-up reset
  // ==========================================================================
  // Both resets fall at 100 ps and the first pclk edge comes near 6.2 ns.
  // pready must be low from the fall of presetn on, before any pclk edge. The
  // case aimed at is a random initial state with the bridge's ready register
  // high, seen at 50 ps while presetn is still high, so a seed whose register
  // starts low fails. The register is read rather than the port, because the
  // port is masked by the synchronized reset, which may already start low.
  int  pready_checks;
  int  pready_high;
  bit  pready_start;
  bit  pclk_edge_seen;

  always @(posedge pclk) pclk_edge_seen = 1'b1;

  initial begin
    if (pready_powerup) begin
      #50;
`ifndef KKP_TB_GATES
      pready_start = u_dut.u_ctrl.u_apb.pready_q === 1'b1;
      $display("[tb] pready in the initial state: port %b, register %b, pclk reset %b", pready,
               u_dut.u_ctrl.u_apb.pready_q, u_dut.u_ctrl.u_apb.prst_n);
`endif
      #51;
      while (!pclk_edge_seen && presetn === 1'b0) begin
        pready_checks++;
        if (pready !== 1'b0) begin
          pready_high++;
          if (pready_high == 1)
            tb_fail($sformatf("pready is %b at %0t, with presetn low and no pclk edge yet", pready,
                              $time));
        end
        #250;
      end
      $display("[tb] pready in the power-up reset: %0d checks before the first pclk edge, %0d not low",
               pready_checks, pready_high);
    end
  end

  // ==========================================================================
  // Reset in the PES pipeline
  // ==========================================================================
  // The model gives the cycle of burst D's last sample and the cycle the word
  // is due, so a reset between the two is recognized from the model alone.
  int seen_servo_after_d;

  always @(negedge rst_n)
    if (cycle > 0 && need_servo_after_d != 0 && model != null && u_servo.burst_cut(cmds_accepted))
      seen_servo_after_d++;

  // ==========================================================================
  // Illegal-command count
  // ==========================================================================
  task automatic corner_regs_check();
    bit [31:0] data;
    if (expect_err_cmd < 0) return;
    reg_read(KKP_R_ERR_CMD, data);
    $display("[tb] ERR_CMD 0x%08h, %0d illegal reads and writes expected", data, expect_err_cmd);
    if (data[15:0] !== 16'(expect_err_cmd))
      tb_fail($sformatf("ERR_CMD 0x%08h, expected %0d illegal reads and writes", data, expect_err_cmd));
    reg_read(KKP_R_IRQ_STAT, data);
    if (data[1] !== (expect_err_cmd != 0))
      tb_fail($sformatf("IRQ_STAT 0x%08h, CMD expected %0d", data, expect_err_cmd != 0));
  endtask

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int corner_cases_missed();
    int missed;
    missed = abort_rule_missed();
    if (need_split_overrun != 0) begin
      $display("[tb] case reached: %0d overrun split sectors, %0d with a slot free at the second part, the test needs %0d",
               split_overrun_seen, split_overrun_free, need_split_overrun);
      if (split_overrun_free < need_split_overrun) begin
        tb_fail($sformatf("an overrun split sector met a free slot at its second part %0d times, the test needs %0d",
                          split_overrun_free, need_split_overrun));
        missed++;
      end
    end
    if (need_it_cut != 0) begin
      $display("[tb] case reached: %0d iterative-pass fragments cut at the detector's input, %0d LLR fragments cut, the test needs %0d",
               kkp_tb_it_in_pkg::in_frags_cut, it_frags_cut, need_it_cut);
      if (kkp_tb_it_in_pkg::in_frags_cut < need_it_cut) begin
        tb_fail($sformatf("%0d iterative-pass fragments cut at the detector's input, the test needs %0d",
                          kkp_tb_it_in_pkg::in_frags_cut, need_it_cut));
        missed++;
      end
    end
    if (need_servo_after_d != 0) begin
      $display("[tb] case reached: a clk reset after burst D and before the word %0d times, the test needs %0d",
               seen_servo_after_d, need_servo_after_d);
      if (seen_servo_after_d < need_servo_after_d) begin
        tb_fail($sformatf("a clk reset after burst D and before the word reached %0d times, the test needs %0d",
                          seen_servo_after_d, need_servo_after_d));
        missed++;
      end
    end
    if (pready_powerup && (pready_checks == 0 || !pready_start)) begin
      tb_fail($sformatf("pready %s between the power-up reset and the first pclk edge",
                        pready_checks == 0 ? "was never checked" : "started low, so it was not checked high"));
      missed++;
    end
    if (pready_high != 0) missed++;
    return missed;
  endfunction
