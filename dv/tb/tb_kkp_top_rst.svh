// ============================================================================
// tb_kkp_top_rst.svh : accesses in the first cycle after a reset
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  bit pclk_first;   // first APB access after the pclk reset in its first cycle
  bit rst_ports;    // every stream port offered in the first cycle after rst_n

  initial begin
    pclk_first = $test$plusargs("pclk_first");
    rst_ports  = $test$plusargs("rst_ports");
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
    return missed;
  endfunction
