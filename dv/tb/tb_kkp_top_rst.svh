// ============================================================================
// tb_kkp_top_rst.svh : first accesses and register values after a reset
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  bit pclk_first;   // first APB access after the pclk reset in its first cycle
  bit rst_ports;    // every stream port offered in the first cycle after rst_n
  bit reset_regs;   // every register against the register table after each reset

  initial begin
    pclk_first = $test$plusargs("pclk_first");
    rst_ports  = $test$plusargs("rst_ports");
    reset_regs = $test$plusargs("reset_regs");
  end

  // ==========================================================================
  // pclk reset with an access in its first cycle
  // ==========================================================================
  // Channel registers that a reset of pclk alone must leave untouched
  localparam int KEPT_REGS = 9;
  localparam bit [11:0] KEPT_ADDR[KEPT_REGS] = '{
      KKP_R_TIMEOUT, KKP_R_TA_THR, KKP_R_TA_GUARD, KKP_R_SM_CFG, KKP_R_SM_WIN,
      KKP_R_LOOP_GAIN, KKP_R_DEC_CFG, KKP_R_FE_CFG, KKP_R_ZONE_VLD0
  };

  int pclk_first_hits;
  int pclk_ready_in_reset;
  bit pclk_reset_traffic;

  // Checked in the reset under traffic only. At power-up an internal reset
  // that starts low in a random initial state sees no falling edge in
  // simulation, so pready may keep its random value until the first edge.
  always @(posedge pclk) begin
    if (pclk_reset_traffic && presetn === 1'b0 && pready !== 1'b0) begin
      pclk_ready_in_reset++;
      if (pclk_ready_in_reset <= 4) tb_fail($sformatf("pready is %b while presetn is low", pready));
    end
  end

  // An access whose setup phase is sampled at the first pclk edge after
  // the release of presetn
  bit presetn_last;

  always @(posedge pclk) begin
    if (pclk_first && presetn === 1'b1 && presetn_last === 1'b0 && psel === 1'b1)
      pclk_first_hits++;
    presetn_last = presetn;
  end

  // The access of the pclk reset task starts in the first cycle after the
  // release, and the channel registers must read as before the reset
  bit [31:0] kept[KEPT_REGS];

  task automatic kept_regs_save();
    foreach (KEPT_ADDR[k]) reg_read(KEPT_ADDR[k], kept[k]);
  endtask

  task automatic kept_regs_check();
    bit [31:0] data;
    $display("[tb] first APB access started in the first pclk cycle after the reset: %0d",
             pclk_first_hits);
    foreach (KEPT_ADDR[k]) begin
      reg_read(KEPT_ADDR[k], data);
      if (data !== kept[k])
        tb_fail($sformatf("register 0x%03h reads 0x%08h after the pclk reset, 0x%08h before",
                          KEPT_ADDR[k], data, kept[k]));
    end
  endtask

  // ==========================================================================
  // Every stream port in the first cycle after the clk reset
  // ==========================================================================
  // Called in the instant rst_n is released. The next episode's first
  // command word is presented by its script, the first write beat is loaded
  // here, and every ready is held high through the first edge.
  int ports_first_hits;

  task automatic ports_first_cycle();
    if (kkp_model_wdata(model, wdata_beat, wdata_last) != 0) begin
      wdata_have     = 1'b1;
      late_offered   = kkp_model_wdata_held(model) != 0;
      s_wdata_tvalid = 1'b1;
      s_wdata_tdata  = wdata_beat;
      s_wdata_tlast  = wdata_last[0];
    end
    force m_rdata_tready = 1'b1;
    force m_stat_tready = 1'b1;
    force m_nrz_ready = 1'b1;
    force m_servo_tready = 1'b1;
    fork
      begin
        @(posedge clk);
        if (s_cmd_tvalid === 1'b1 && s_wdata_tvalid === 1'b1 && m_rdata_tready === 1'b1 &&
            m_stat_tready === 1'b1 && m_nrz_ready === 1'b1 && m_servo_tready === 1'b1)
          ports_first_hits++;
        $display("[tb] first cycle after the clk reset: s_cmd %b/%b, s_wdata %b/%b, m_rdata %b/%b, m_stat %b/%b, m_nrz %b/%b, m_servo %b/%b (valid/ready)",
                 s_cmd_tvalid, s_cmd_tready, s_wdata_tvalid, s_wdata_tready, m_rdata_tvalid,
                 m_rdata_tready, m_stat_tvalid, m_stat_tready, m_nrz_valid, m_nrz_ready,
                 m_servo_tvalid, m_servo_tready);
        @(negedge clk);
        release m_rdata_tready;
        release m_stat_tready;
        release m_nrz_ready;
        release m_servo_tready;
      end
    join_none
  endtask

  // ==========================================================================
  // Register reset values
  // ==========================================================================
  // Values as the register table of the interface specification gives them,
  // BUILD for the build under test
  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
    string     name;
  } reset_row_t;

  function automatic void reset_table(ref reset_row_t rows[$]);
    rows = '{
        '{12'h000, 32'h4B4B_0102, "ID"},
        '{12'h004, {8'd8, 8'(SLOTS), 8'(LANES), 8'(READERS)}, "BUILD"},
        '{12'h008, 32'h0000_0000, "CTRL"},
        '{12'h00C, 32'h0000_0000, "STATUS"},
        '{12'h010, 32'h0000_0000, "IRQ_STAT"},
        '{12'h014, 32'h0000_0000, "IRQ_EN"},
        '{12'h018, 32'h0000_0000, "TIMEOUT"},
        '{12'h01C, 32'h0000_0000, "ERR_GATE"},
        '{12'h020, 32'h0000_0000, "ERR_CMD"},
        '{12'h024, 32'h0000_0000, "ERR_ABORT"},
        '{12'h028, 32'h0000_0000, "SNR_THR"},
        '{12'h030, 32'h0000_0000, "AVG_STAT"},
        '{12'h034, 32'h0000_0000, "AVG_LBA"},
        '{12'h040, 32'h0000_02BC, "TA_THR"},
        '{12'h044, 32'h0000_1020, "TA_GUARD"},
        '{12'h048, 32'h0000_2002, "SM_CFG"},
        '{12'h04C, 32'h0A02_8096, "SM_WIN"},
        '{12'h050, 32'hF006_9944, "LOOP_GAIN"},
        '{12'h054, 32'h0000_0000, "LMS_GAIN"},
        '{12'h058, 32'h0000_0000, "SKEW"},
        '{12'h05C, 32'h0000_0004, "DEC_CFG"},
        '{12'h060, 32'h0030_0000, "FE_CFG"},
        '{12'h064, 32'h0000_0090, "PCOMP"},
        '{12'h068, 32'h0000_0000, "NP_IDX"},
        '{12'h06C, 32'h0000_0000, "NP_DATA"},
        '{12'h070, 32'h0960_46F8, "SV_SAM"},
        '{12'h074, 32'h01FF_017F, "SV_WIN"},
        '{12'h078, 32'h1004_0110, "SV_FMT"},
        '{12'h07C, 32'h0504_0111, "SV_BURST"},
        '{12'h080, 32'h0000_0000, "ZONE_CMD"},
        '{12'h084, 32'h0000_0000, "ZONE_VLD0"},
        '{12'h088, 32'h0000_0000, "ZONE_VLD1"},
        '{12'h090, 32'h04B0_0C00, "SV_RRO"},
        '{12'h094, 32'h02A0_0280, "SV_RWIN"},
        '{12'h098, 32'h0000_00E4, "SV_RMARK"},
        '{12'h0C0, 32'h0000_0000, "STAT_SNAP"},
        '{12'h0C4, 32'h0000_0000, "STAT_OK"},
        '{12'h0C8, 32'h0000_0000, "STAT_FAIL"},
        '{12'h0CC, 32'h7FFF_0000, "STAT_SNR"}
    };
    for (int w = 0; w < 8; w++)
      rows.push_back('{12'h0A0 + 12'(4 * w), 32'h0, $sformatf("ZONE_W%0d", w)});
    for (int b = 0; b < 16; b++)
      rows.push_back('{12'h0D0 + 12'(4 * b), 32'h0, $sformatf("STAT_HIST[%0d]", b)});
  endfunction

  int reset_regs_checked;
  int reset_regs_away;    // registers away from their reset value before the clk reset
  bit reset_regs_done;

  task automatic reset_regs_check(input string when);
    reset_row_t rows[$];
    bit [31:0]  data;
    int         wrong;
    reset_table(rows);
    wrong = 0;
    foreach (rows[i]) begin
      reg_read(rows[i].addr, data);
      if (data !== rows[i].value) begin
        wrong++;
        tb_fail($sformatf("%s %s: 0x%08h, the register table gives 0x%08h", rows[i].name, when, data,
                          rows[i].value));
      end
    end
    $display("[tb] %0d registers read %s, %0d away from the register table", rows.size(), when,
             wrong);
    reset_regs_checked++;
  endtask

  // Registers away from their reset values before the clk reset, read from
  // the first write gate on, when the case has made all its register writes.
  // Every writable register but NP_DATA must be among them.
  function automatic bit reset_regs_writable(input bit [11:0] addr);
    return addr inside {12'h014, 12'h018, 12'h028, [12'h040 : 12'h068], [12'h070 : 12'h07C],
                        [12'h090 : 12'h098]};
  endfunction

  initial begin
    reset_row_t rows[$];
    bit [31:0]  data;
    #1;
    if (reset_regs) begin
      wait (wr_gate === 1'b1);
      reset_table(rows);
      foreach (rows[i]) begin
        reg_read(rows[i].addr, data);
        if (data !== rows[i].value) reset_regs_away++;
        else if (reset_regs_writable(rows[i].addr))
          tb_fail($sformatf("%s still at its reset value before the clk reset", rows[i].name));
      end
      $display("[tb] %0d registers away from their reset value before the clk reset",
               reset_regs_away);
    end
  end

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int reset_cases_missed();
    int missed;
    missed = 0;
    if (pclk_first && pclk_first_hits == 0) begin
      tb_fail("no APB access started in the first pclk cycle after the reset");
      missed++;
    end
    if (rst_ports && ports_first_hits == 0) begin
      tb_fail("the stream ports were not all offered in the first cycle after the clk reset");
      missed++;
    end
    if (reset_regs && reset_regs_checked < 2) begin
      tb_fail($sformatf("registers checked after %0d resets, the test needs power-up and a clk reset",
                        reset_regs_checked));
      missed++;
    end
    return missed;
  endfunction
