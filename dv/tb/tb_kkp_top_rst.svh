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

  // Setup phase driven in the same instant as the release of presetn, so
  // that the block samples psel at the first pclk edge out of reset
  task automatic apb_first_access(input bit [11:0] addr, output bit [31:0] rdata,
                                  output int result);
    apb_lock();
    activity = $sformatf("first APB read 0x%03h after the pclk reset", addr);
    rdata   = 32'h0;
    result  = APB_ABORTED;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pwdata  = 32'h0;
    pstrb   = 4'h0;
    @(posedge pclk);
    if (presetn === 1'b1 && psel === 1'b1) pclk_first_hits++;
    penable <= 1'b1;
    forever begin
      @(posedge pclk);
      if (pready === 1'b1) begin
        rdata  = prdata;
        result = pslverr === 1'b1 ? APB_SLVERR : APB_OK;
        break;
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    progress();
    apb_busy = 1'b0;
  endtask

  // A write of IRQ_EN is in flight when presetn falls and is dropped by the
  // master. The read of ID starts in the first pclk cycle after the release,
  // and the channel registers must read as they did before the reset.
  task automatic reset_pclk_first();
    bit [31:0] data;
    bit [31:0] prior;
    bit [31:0] kept[KEPT_REGS];
    int        result;
    $display("[tb] reset of pclk at model cycle %0d, access in its first cycle",
             kkp_model_cycle(model));
    cov_reset.sample(1);
    foreach (KEPT_ADDR[k]) reg_read(KEPT_ADDR[k], kept[k]);
    reg_read(KKP_R_IRQ_EN, prior);
    pclk_reset_traffic = 1'b1;
    fork
      apb_access(1'b1, KKP_R_IRQ_EN, 32'h0000_0015, data, result);
      begin
        repeat (3) @(posedge pclk);
        #(PCLK_PERIOD / 3);
        presetn = 1'b0;
        repeat (rst_pclk_len) @(posedge pclk);
        #(PCLK_PERIOD / 4);
        presetn = 1'b1;
      end
    join
    if (result != APB_ABORTED)
      tb_fail($sformatf("the write in flight at the pclk reset completed (result %0d)", result));
    pclk_reset_traffic = 1'b0;

    apb_first_access(KKP_R_ID, data, result);
    cov_reset.sample(3);
    $display("[tb] first APB access after the pclk reset: %s, ID 0x%08h",
             result == APB_OK ? "completed" : "PSLVERR", data);
    if (result != APB_OK || data !== id_value)
      tb_fail($sformatf("ID in the access started in the first cycle after the pclk reset: 0x%08h (result %0d), expected 0x%08h",
                        data, result, id_value));

    foreach (KEPT_ADDR[k]) begin
      reg_read(KEPT_ADDR[k], data);
      if (data !== kept[k])
        tb_fail($sformatf("register 0x%03h reads 0x%08h after the pclk reset, 0x%08h before",
                          KEPT_ADDR[k], data, kept[k]));
    end
    reg_read(KKP_R_IRQ_EN, data);
    if (data !== prior && data !== 32'h0000_0015)
      tb_fail($sformatf("IRQ_EN after the dropped write: 0x%08h, expected 0x%08h or 0x00000015",
                        data, prior));
    reg_write(KKP_R_IRQ_EN, prior);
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
