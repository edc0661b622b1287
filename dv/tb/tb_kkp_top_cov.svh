// ============================================================================
// tb_kkp_top_cov.svh : held releases, baud counts, zone writes, long commands
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  longint hold_until;       // model cycle until which releases are held, -1 none
  bit     hold_stat_only;   // hold m_stat alone, with m_rdata running
  int     need_overrun;     // overrun sectors the test must reach
  int     need_bauds;       // bauds per cycle that eq and ld must each reach
  int     need_zone_busy;   // zone writes that must meet an outstanding read
  int     need_zone_queued; // zone writes that must meet a queued command of the zone
  int     need_queued_write; // zone writes that must meet a queued write of the zone
  int     need_count;       // read or write commands of this count that must be taken

  initial begin
    if (!$value$plusargs("hold_until=%d", hold_until)) hold_until = -1;
    hold_stat_only = $test$plusargs("hold_stat_only");
    if (!$value$plusargs("need_overrun=%d", need_overrun)) need_overrun = 0;
    if (!$value$plusargs("need_bauds=%d", need_bauds)) need_bauds = 0;
    if (!$value$plusargs("need_zone_busy=%d", need_zone_busy)) need_zone_busy = 0;
    if (!$value$plusargs("need_zone_queued=%d", need_zone_queued)) need_zone_queued = 0;
    if (!$value$plusargs("need_queued_write=%d", need_queued_write))
      need_queued_write = 0;
    if (!$value$plusargs("need_count=%d", need_count)) need_count = 0;
  end

  // ==========================================================================
  // Formatter holding its releases
  // ==========================================================================
  // m_rdata and m_stat, or m_stat alone, are held from the start until the
  // model has played the given cycle
  initial begin
    if (hold_until >= 0) begin
      if (!hold_stat_only) force m_rdata_tready = 1'b0;
      force m_stat_tready = 1'b0;
      while (model == null || kkp_model_cycle(model) < hold_until) @(posedge clk);
      @(negedge clk);
      if (!hold_stat_only) release m_rdata_tready;
      release m_stat_tready;
      $display("[tb] releases resumed at model cycle %0d", kkp_model_cycle(model));
    end
  end

  // Slots by the rule of the status order. A capturing sector takes a slot
  // when its first descriptor is accepted, and frees it when its status word
  // enters the two-word queue ahead of m_stat: once its last beat has been
  // taken on m_rdata, every earlier status word has entered and fewer than
  // two wait. A capture start with every slot taken is an overrun, and the
  // status word must carry the flag exactly then. Write statuses share the
  // queue unseen at the ports, so the rule is held only in reads alone.
  int        ovr_slots;
  int        ovr_seen;
  int        ovr_waiting;
  bit        ovr_rule  [bit [31:0]];
  bit [31:0] ovr_lbas  [$];  // read sectors in command order
  bit [31:0] ovr_done  [$];  // last beat taken, status not yet in the queue

  always @(posedge clk) begin
    bit [31:0] lba;
    if (rst_n !== 1'b1) begin
      ovr_slots   = 0;
      ovr_waiting = 0;
      ovr_rule.delete();
      ovr_done.delete();
    end else begin
`ifndef KKP_TB_GATES
      if (u_dut.ctl_fd_vld === 1'b1 && u_dut.ctl_fd_rdy === 1'b1 &&
          u_dut.ctl_fd_data[46] === 1'b0 && u_dut.ctl_fd_data[47] === 1'b0 &&
          u_dut.ctl_fd_data[48] === 1'b0 && !fd_wevent()) begin
        lba           = u_dut.ctl_fd_data[31:0];
        ovr_rule[lba] = ovr_slots >= SLOTS;
        if (ovr_slots < SLOTS) ovr_slots++;
      end
`endif
      if (m_stat_tvalid === 1'b1 && m_stat_tready === 1'b1) begin
        if (ovr_waiting > 0) ovr_waiting--;
        if (m_stat_tdata[63:60] == 4'h1) begin
          lba = m_stat_tdata[31:0];
          if (m_stat_tdata[48+KKP_F_OVERRUN_BIT]) ovr_seen++;
          if (hold_until >= 0 && ovr_rule.exists(lba) &&
              ovr_rule[lba] != m_stat_tdata[48+KKP_F_OVERRUN_BIT])
            tb_fail($sformatf("LBA %0d: %s at its capture start, overrun flag %0d", lba,
                              ovr_rule[lba] ? "no slot free" : "a slot free",
                              m_stat_tdata[48+KKP_F_OVERRUN_BIT]));
          ovr_rule.delete(lba);
        end
      end
      if (m_rdata_tvalid === 1'b1 && m_rdata_tready === 1'b1 && m_rdata_tlast === 1'b1 &&
          ovr_lbas.size() != 0)
        ovr_done.push_back(ovr_lbas.pop_front());
      while (ovr_done.size() != 0 && ovr_waiting < 2) begin
        lba = ovr_done.pop_front();
        ovr_waiting++;
        if (ovr_rule.exists(lba) && !ovr_rule[lba]) ovr_slots--;
      end
    end
  end

  // ==========================================================================
  // Bauds per cycle at the equalizer and the gearbox input
  // ==========================================================================
  longint eq_bauds[16];
  longint ld_bauds[16];

  always @(posedge clk) begin
`ifndef KKP_TB_GATES
    if (rst_n === 1'b1) begin
      if (!$isunknown(u_dut.eq_cnt)) eq_bauds[u_dut.eq_cnt]++;
      if (!$isunknown(u_dut.ld_cnt)) ld_bauds[u_dut.ld_cnt]++;
    end
`endif
  end

  // ==========================================================================
  // Zone-table write while a command of that zone is outstanding
  // ==========================================================================
  // A command is queued while the one ahead of it has not been played to
  // its end, that is, before its own dispatch. Zones of accepted commands
  // are kept in command order, -1 for a servo or dropped word. A write is
  // counted as queued only when the ports show it too: the commands ahead
  // of it have fragments whose gates have not yet risen.
  int zone_busy_hits;
  int zone_queued_hits;
  int zone_queued_write_hits;
  int cmd_zone[$];
  bit cmd_write[$];
  int cmd_frags[$];
  int gate_rises;
  bit frag_gate_was;

  always @(posedge pclk) begin
    bit busy;
    int queued;
    int writes;
    int ahead;
    if (presetn === 1'b1 && psel === 1'b1 && penable === 1'b1 && pready === 1'b1 &&
        pwrite === 1'b1 && paddr == KKP_R_ZONE_CMD && pslverr === 1'b0) begin
      busy = 1'b0;
      for (int k = rd_released; k < rd_zone.size(); k++)
        if (rd_zone[k] == int'(pwdata[5:0])) busy = 1'b1;
      if (busy) begin
        zone_busy_hits++;
        $display("[tb] zone %0d written with %0d of its read sectors outstanding", pwdata[5:0],
                 rd_zone.size() - rd_released);
      end
      queued = 0;
      writes = 0;
      ahead  = 0;
      for (longint k = 0; k < cmd_zone.size(); k++) begin
        if (k > kkp_model_played(model) && cmd_zone[k] == int'(pwdata[5:0])) begin
          queued++;
          if (cmd_write[k] && ahead > gate_rises) writes++;
        end
        ahead += cmd_frags[k];
      end
      if (queued != 0) begin
        zone_queued_hits++;
        $display("[tb] zone %0d written with %0d of its commands queued, %0d of them writes",
                 pwdata[5:0], queued, writes);
      end
      if (writes != 0) zone_queued_write_hits++;
    end
  end

  // Fragments started, from the rises of the read and write gates
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ((rd_gate === 1'b1 || wr_gate === 1'b1) && !frag_gate_was) gate_rises++;
      frag_gate_was = rd_gate === 1'b1 || wr_gate === 1'b1;
    end
  end

  // ==========================================================================
  // Command counts taken on s_cmd
  // ==========================================================================
  bit cnt_second;
  int count_hits;
  int cnt_zone;
  bit cnt_read;
  bit cnt_write;
  int cnt_frags;
  int cnt_sectors;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cnt_second = 1'b0;
      cmd_zone.delete();
      cmd_write.delete();
      cmd_frags.delete();
      gate_rises  = 0;
      frag_gate_was = 1'b0;
      ovr_lbas.delete();
    end else if (s_cmd_tvalid === 1'b1 && s_cmd_tready === 1'b1) begin
      if (cnt_second) begin
        cnt_second = 1'b0;
        cmd_zone.push_back(cnt_zone);
        cmd_write.push_back(cnt_write);
        cmd_frags.push_back(cnt_frags);
        if (cnt_read)
          for (int k = 0; k < cnt_sectors; k++) ovr_lbas.push_back(s_cmd_tdata[31:0] + k);
      end else if (cmd_words(s_cmd_tdata) == 2) begin
        cnt_second  = 1'b1;
        cnt_zone    = int'(s_cmd_tdata[59:54]);
        cnt_read    = cmd_op(s_cmd_tdata) == 1;
        cnt_write   = cmd_op(s_cmd_tdata) == 2;
        cnt_frags   = read_frags(s_cmd_tdata);
        cnt_sectors = cmd_count(s_cmd_tdata);
        if (need_count != 0 && cmd_count(s_cmd_tdata) == need_count) count_hits++;
      end else begin
        cmd_zone.push_back(-1);
        cmd_write.push_back(1'b0);
        cmd_frags.push_back(0);
      end
    end
  end

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int cover_cases_missed();
    int missed;
    missed = 0;
    if (hold_until >= 0 || need_overrun != 0)
      $display("[tb] overrun: %0d sectors, %0d needed", ovr_seen, need_overrun);
    if (ovr_seen < need_overrun) begin
      tb_fail($sformatf("%0d overrun sectors reached, the test needs %0d", ovr_seen, need_overrun));
      missed++;
    end
    if (need_bauds != 0) begin
      for (int k = 0; k <= LANES; k++)
        $display("[tb] cycles with %0d bauds: %0d at the equalizer, %0d at the gearbox input", k,
                 eq_bauds[k], ld_bauds[k]);
      if (eq_bauds[need_bauds] == 0 || ld_bauds[need_bauds] == 0) begin
        tb_fail($sformatf("no cycle with %0d bauds at the equalizer and at the gearbox input",
                          need_bauds));
        missed++;
      end
    end
    if (zone_busy_hits < need_zone_busy) begin
      tb_fail($sformatf("%0d zone writes met an outstanding read of their zone, the test needs %0d",
                        zone_busy_hits, need_zone_busy));
      missed++;
    end
    if (zone_queued_hits < need_zone_queued) begin
      tb_fail($sformatf("%0d zone writes met a queued command of their zone, the test needs %0d",
                        zone_queued_hits, need_zone_queued));
      missed++;
    end
    if (zone_queued_write_hits < need_queued_write) begin
      tb_fail($sformatf("%0d zone writes met a queued write of their zone, the test needs %0d",
                        zone_queued_write_hits, need_queued_write));
      missed++;
    end
    if (need_count != 0) begin
      $display("[tb] commands of %0d sectors taken: %0d", need_count, count_hits);
      if (count_hits == 0) begin
        tb_fail($sformatf("no command of %0d sectors was taken", need_count));
        missed++;
      end
    end
    return missed;
  endfunction
