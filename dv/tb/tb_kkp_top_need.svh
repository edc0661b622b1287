// ============================================================================
// tb_kkp_top_need.svh : cases that a race test must reach
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Each count is the number of times a test's case must be seen, 0 for a
  // test that does not aim at it. A test that misses its count fails.
  int need_forced0;     // read sectors forced before their first decoder pass
  int need_fill;        // sectors forced while every slot was busy
  int need_drop_busy;   // truncated sectors whose gate fell with a pass running
  int need_split_busy;  // split sectors whose first part ended with a pass running
  int need_beside;      // decoder passes started while an iterative pass runs
  int need_reset_gate;  // resets with a fragment gate high after an earlier fragment
  int need_reset_older; // such resets with no status word taken for that fragment
  int need_servo_cut;   // clk resets with a servo wedge started and its word not offered
  int need_servo_behind; // reads and writes outstanding when a servo command is taken

  // Servo gates raised by the testbench with no servo command waiting, one at
  // a model cycle and one after the last episode, and the check of ERR_GATE
  // and IRQ_STAT.GATE that follows
  longint stray_servo_at;
  bit     stray_servo_on;
  int     stray_servo;
  bit     check_gate_errors;
  int     gate_ignored;      // servo gates the case expects to be ignored with a command waiting
  bit     servo_extra_gate;  // one more servo gate for a command still queued at the end

  initial begin
    if (!$value$plusargs("need_forced0=%d", need_forced0)) need_forced0 = 0;
    if (!$value$plusargs("need_fill=%d", need_fill)) need_fill = 0;
    if (!$value$plusargs("need_drop_busy=%d", need_drop_busy)) need_drop_busy = 0;
    if (!$value$plusargs("need_split_busy=%d", need_split_busy)) need_split_busy = 0;
    if (!$value$plusargs("need_beside=%d", need_beside)) need_beside = 0;
    if (!$value$plusargs("need_reset_gate=%d", need_reset_gate)) need_reset_gate = 0;
    if (!$value$plusargs("need_reset_older=%d", need_reset_older)) need_reset_older = 0;
    if (!$value$plusargs("need_servo_cut=%d", need_servo_cut)) need_servo_cut = 0;
    if (!$value$plusargs("need_servo_behind=%d", need_servo_behind)) need_servo_behind = 0;
    if (!$value$plusargs("stray_servo_at=%d", stray_servo_at)) stray_servo_at = -1;
    check_gate_errors = $test$plusargs("check_gate_errors");
    if (!$value$plusargs("gate_ignored=%d", gate_ignored)) gate_ignored = 0;
    servo_extra_gate = $test$plusargs("servo_extra_gate");
  end

  // ==========================================================================
  // Observations
  // ==========================================================================
  int     seen_forced0;
  int     seen_fill;
  int     seen_drop_busy;
  int     seen_split_busy;
  int     seen_beside;
  int     seen_reset_gate;
  int     seen_reset_older;
  int     seen_servo_cut;
  int     seen_servo_behind;   // most reads and writes outstanding at a servo command

  // Slot occupancy by LBA, from the accepted descriptors. A slot is counted
  // free from the last data beat of its sector, which is no later than the
  // block frees it, so a sector is counted as having seen a full buffer only
  // when it surely did. The pass state is kept at the last gate fall of each
  // read sector in command order.
  int        need_occupied;
  bit        need_slotted [bit [31:0]];
  bit        need_full    [bit [31:0]];
  bit [31:0] need_order   [$];
  bit     fall_busy    [$];
  int     fall_frags;
  int     fall_sector;
  int     stat_read_index;
  bit     gate_before;
  bit     wr_before;
  int     frags_fallen;

  // Reads and writes outstanding, as sectors left to report per command
  int     rw_left [$];
  bit     rw_second;
  bit [63:0] rw_first;

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || sb == null) begin
      need_occupied = 0;
      need_slotted.delete();
      need_full.delete();
      need_order.delete();
      fall_busy.delete();
      fall_frags      = 0;
      fall_sector     = 0;
      stat_read_index = 0;
      rw_left.delete();
      rw_second       = 1'b0;
      gate_before     = 1'b0;
      frags_fallen    = 0;
    end else begin
      bit [31:0] lba;

`ifndef KKP_TB_GATES
      // Slots
      if (u_dut.ctl_fd_vld === 1'b1 && u_dut.ctl_fd_rdy === 1'b1 &&
          u_dut.ctl_fd_data[46] === 1'b0 && !fd_wevent()) begin
        lba = u_dut.ctl_fd_data[31:0];
        if (sched_trace)
          $display("[tb] %0d: descriptor of LBA %0d accepted, flags 0x%02h", cycle, lba,
                   u_dut.ctl_fd_data[55:45]);
        need_slotted[lba] = !u_dut.ctl_fd_data[47] && !u_dut.ctl_fd_data[48] &&
                            need_occupied < SLOTS;
        need_full[lba] = 1'b0;
        need_order.push_back(lba);
        if (need_slotted[lba]) begin
          need_occupied++;
          if (need_occupied == SLOTS)
            foreach (need_slotted[other]) if (need_slotted[other]) need_full[other] = 1'b1;
        end
      end
`endif

      if (sched_trace && rd_gate !== gate_before)
        $display("[tb] %0d: read gate %s", cycle, rd_gate ? "rises" : "falls");

      // Read sectors by their last gate fall
      if (gate_before && !rd_gate) begin
        if (fall_frags == 0 && fall_sector < rd_frags.size()) fall_frags = rd_frags[fall_sector];
        if (fall_frags > 0) fall_frags--;
        if (fall_frags > 0 && passes_running(1)) seen_split_busy++;
        if (fall_frags == 0) begin
          fall_busy.push_back(passes_running(1));
          fall_sector++;
        end
      end
      if ((gate_before && !rd_gate) || (wr_before && !wr_gate)) frags_fallen++;
      gate_before = rd_gate;
      wr_before   = wr_gate;

`ifndef KKP_TB_GATES
      // Decoder passes that start beside an iterative pass
      if (u_dut.dj_start === 1'b1 && sched_it_busy) seen_beside++;
`endif

      // Last data beats, in command order
      if (m_rdata_tvalid === 1'b1 && m_rdata_tready && m_rdata_tlast === 1'b1 &&
          need_order.size() != 0) begin
        lba = need_order.pop_front();
        if (need_slotted.exists(lba) && need_slotted[lba]) begin
          need_occupied--;
          need_slotted[lba] = 1'b0;
        end
      end

      // Commands outstanding from their second word to their last status word
      if (s_cmd_tvalid && s_cmd_tready === 1'b1) begin
        if (rw_second) begin
          rw_second = 1'b0;
          if (cmd_count(rw_first) != 0) rw_left.push_back(cmd_count(rw_first));
        end else if (cmd_words(s_cmd_tdata) == 2) begin
          rw_second = 1'b1;
          rw_first  = s_cmd_tdata;
        end else if (cmd_op(s_cmd_tdata) == 3 && rw_left.size() > seen_servo_behind) begin
          seen_servo_behind = rw_left.size();
        end
      end
      if (m_stat_tvalid === 1'b1 && m_stat_tready && rw_left.size() != 0) begin
        rw_left[0]--;
        if (rw_left[0] == 0) void'(rw_left.pop_front());
      end

      // Read status words
      if (m_stat_tvalid === 1'b1 && m_stat_tready && m_stat_tdata[63:60] == 4'h1) begin
        lba = m_stat_tdata[31:0];
        if (m_stat_tdata[48+KKP_F_FORCED_BIT] && m_stat_tdata[47:44] == 4'd0) begin
          seen_forced0++;
          $display("[tb] LBA %0d forced before its first decoder pass", lba);
        end
        if (m_stat_tdata[48+KKP_F_FORCED_BIT] && need_full.exists(lba) && need_full[lba])
          seen_fill++;
        if (m_stat_tdata[48+KKP_F_TRUNCATED] && stat_read_index < fall_busy.size() &&
            fall_busy[stat_read_index])
          seen_drop_busy++;
        need_slotted.delete(lba);
        need_full.delete(lba);
        stat_read_index++;
      end
    end
  end

  // A reset of either clock in mid-traffic: a fragment gate is high and an
  // earlier fragment has ended, and for a read, no status word has been
  // taken for that fragment yet

  function automatic void reset_seen(input string which);
    if ((rd_gate || wr_gate) && frags_fallen != 0) begin
      seen_reset_gate++;
      if (stat_taken < frags_fallen) seen_reset_older++;
    end
    $display("[tb] %s reset with a fragment gate %s, %0d fragments ended, %0d status words taken",
             which, rd_gate || wr_gate ? "high" : "low", frags_fallen, stat_taken);
    if (which == "clk" && u_servo.gates > u_servo.words + u_servo.offered.size()) begin
      seen_servo_cut++;
      $display("[tb] clk reset %0d cycles after servo gate %0d, whose word was not yet offered",
               u_servo.port_cycle - u_servo.first_gate, u_servo.gates);
    end
  endfunction

  always @(negedge rst_n) if (cycle > 0) reset_seen("clk");
  always @(negedge presetn) if (cycle > 0) reset_seen("pclk");

  // ==========================================================================
  // Servo gates with no command waiting
  // ==========================================================================
  task automatic stray_servo_gate();
    @(posedge clk);
    stray_servo_on = 1'b1;
    stray_servo++;
    repeat (40) @(posedge clk);
    stray_servo_on = 1'b0;
    repeat (8) @(posedge clk);
  endtask

  initial begin
    wait (stray_servo_at >= 0 && model != null && adc_run);
    while (kkp_model_cycle(model) < stray_servo_at) @(posedge clk);
    $display("[tb] servo gate with no command waiting at model cycle %0d", kkp_model_cycle(model));
    stray_servo_gate();
  end

  // A servo command that stayed queued past an ignored gate waits for the
  // next one, which the model does not play. Once the time line has ended
  // and only its word is missing, the testbench raises that gate.
  initial begin
    int quiet;
    wait (servo_extra_gate && model != null && adc_run);
    quiet = 0;
    while (quiet < 2000) begin
      @(posedge clk);
      quiet = timeline_done && servo_taken + 1 == servo_due ? quiet + 1 : 0;
    end
    $display("[tb] servo gate for the command still queued, at model cycle %0d",
             kkp_model_cycle(model));
    stray_servo_gate();
    stray_servo--;
  end

  // ERR_GATE counts every stray servo gate and every gate ignored while a
  // command waited in its upper half, and no read or write gate, and
  // IRQ_STAT.GATE is set exactly when one was counted
  task automatic gate_errors_check();
    bit [31:0] data;
    if (!check_gate_errors) return;
    if (stray_servo_at >= 0) stray_servo_gate();
    reg_read(KKP_R_ERR_GATE, data);
    $display("[tb] ERR_GATE 0x%08h after %0d servo gates with no command and %0d ignored", data,
             stray_servo, gate_ignored);
    if (data !== {16'(stray_servo + gate_ignored), 16'h0})
      tb_fail($sformatf("ERR_GATE 0x%08h, expected 0x%04h0000", data, stray_servo + gate_ignored));
    reg_read(KKP_R_IRQ_STAT, data);
    if (data[0] !== (stray_servo + gate_ignored != 0))
      tb_fail($sformatf("IRQ_STAT 0x%08h, GATE expected %0d", data, stray_servo + gate_ignored != 0));
  endtask

  // ==========================================================================
  // Closing
  // ==========================================================================
  function automatic int need_one(input string what, input int seen, input int need);
    if (need == 0) return 0;
    $display("[tb] case reached: %s %0d times, the test needs %0d", what, seen, need);
    if (seen >= need) return 0;
    tb_fail($sformatf("%s reached %0d times, the test needs %0d", what, seen, need));
    return 1;
  endfunction

  function automatic int need_close();
    int errors;
    errors = 0;
    errors += need_one("a sector forced before its first decoder pass", seen_forced0, need_forced0);
    errors += need_one("a sector forced with every slot busy", seen_fill, need_fill);
    errors += need_one("a read gate drop with a pass running", seen_drop_busy, need_drop_busy);
    errors += need_one("a split sector's first part ending with a pass running", seen_split_busy,
                       need_split_busy);
    errors += need_one("a decoder pass started beside an iterative pass", seen_beside, need_beside);
    errors += need_one("a reset with a gate high after an earlier fragment", seen_reset_gate,
                       need_reset_gate);
    errors += need_one("such a reset with the earlier sector unreported", seen_reset_older,
                       need_reset_older);
    errors += need_one("a clk reset inside a servo wedge, before its word", seen_servo_cut,
                       need_servo_cut);
    if (need_servo_behind != 0)
      $display("[tb] case reached: a servo command taken with %0d reads and writes outstanding, the test needs %0d",
               seen_servo_behind, need_servo_behind);
    if (seen_servo_behind < need_servo_behind) begin
      tb_fail($sformatf("a servo command was taken with at most %0d reads and writes outstanding, the test needs %0d",
                        seen_servo_behind, need_servo_behind));
      errors++;
    end
    if (kkp_tb_it_in_pkg::in_present) begin
      $display("[tb] stream it_in: %0d fragments matched, %0d cut short, %0d mismatches, %0d expected from the status words",
               kkp_tb_it_in_pkg::in_frags_matched, kkp_tb_it_in_pkg::in_frags_cut,
               kkp_tb_it_in_pkg::in_errors, it_frags_needed);
      errors += int'(kkp_tb_it_in_pkg::in_errors);
      if (kkp_tb_it_in_pkg::in_frags_matched < it_frags_needed) begin
        tb_fail($sformatf("stream it_in: %0d fragments of reported iterative passes never presented",
                          it_frags_needed - kkp_tb_it_in_pkg::in_frags_matched));
        errors++;
      end
    end else begin
      $display("[tb] stream it_in: no iterative soft-detector instance in this build, not monitored");
      if (it_frags_needed != 0) begin
        tb_fail($sformatf("%0d iterative-pass fragments reported by the status words, no input monitored",
                          it_frags_needed));
        errors++;
      end
    end
    return errors;
  endfunction
