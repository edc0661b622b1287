// ============================================================================
// tb_kkp_ctrl_tests.svh : directed and random scenarios for kkp_ctrl
// ============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
// First aborted descriptor after the timeout, in cycles past TIMEOUT
localparam int TIMEOUT_LATENCY = 3;

int cycle = 0;
int last_fall = 0;
logic gates_prev = 1'b0;

always @(posedge clk) begin
  cycle <= cycle + 1;
  gates_prev <= rd_gate || wr_gate;
  if (gates_prev && !(rd_gate || wr_gate)) last_fall <= cycle;
end

logic [31:0] np_log[$];

always @(posedge clk) begin
  if (rst_n && cfg_np_wr) begin
    np_log.push_back(cfg_np_idx);
    np_log.push_back(cfg_np_data);
  end
end

function automatic void model_reset_clk();
  cmds.delete();
  active = -1;
  next_dispatch = 0;
  aborted_sector.delete();
  model_outstanding = 0;
  model_servo_pending = 0;
  stat_cmd = 0;
  stat_sector = 0;
  servo_expect.delete();
  fd_expect.delete();
  wd_expect.delete();
  fd_budget_known.delete();
  wd_budget_known.delete();
  gate_err_rw = 0;
  gate_err_servo = 0;
  cmd_err = 0;
  opcode_err = 0;
  aborted_count = 0;
  timeout_count = 0;
  stat_ok = 0;
  stat_fail = 0;
  foreach (stat_hist[b]) stat_hist[b] = 0;
  foreach (zone_valid[z]) zone_valid[z] = 0;
  model_ctl_zone = ZONE_IDLE;
  word_q.delete();
endfunction

task automatic check_zone_valid_regs();
  logic [63:0] expected;
  foreach (zone_valid[z]) expected[z] = zone_valid[z];
  reg_expect(KKP_R_ZONE_VLD0, expected[31:0], "ZONE_VLD0");
  reg_expect(KKP_R_ZONE_VLD1, expected[63:32], "ZONE_VLD1");
endtask

task automatic fw_abort();
  model_abort(0);
  reg_write(KKP_R_CTRL, 32'h1);
endtask

// -----------------------------------------------------------------------------
// C register header against the Verilog definitions
// -----------------------------------------------------------------------------
import "DPI-C" function int kkp_hdr_offset(input int index);
import "DPI-C" function longint kkp_hdr_cmd_example(input int which);
import "DPI-C" function int kkp_hdr_status_field(input longint word, input int field);
import "DPI-C" function int kkp_hdr_zone_w0(input int step, input int budget, input int freeze,
                                           input int valid);
import "DPI-C" function int kkp_hdr_sv_reg(input int which, input int a, input int b, input int c,
                                          input int d);
import "DPI-C" function int kkp_hdr_avg_field(input int which, input int value);

task automatic check_header();
  logic [11:0] offsets[$] = '{
      KKP_R_ID, KKP_R_BUILD, KKP_R_CTRL, KKP_R_STATUS, KKP_R_IRQ_STAT, KKP_R_IRQ_EN,
      KKP_R_TIMEOUT, KKP_R_ERR_GATE, KKP_R_ERR_CMD, KKP_R_ERR_ABORT, KKP_R_SNR_THR, KKP_R_TA_THR,
      KKP_R_TA_GUARD, KKP_R_SM_CFG, KKP_R_SM_WIN, KKP_R_LOOP_GAIN, KKP_R_LMS_GAIN, KKP_R_SKEW,
      KKP_R_DEC_CFG, KKP_R_FE_CFG, KKP_R_NP_IDX, KKP_R_NP_DATA, KKP_R_ZONE_CMD, KKP_R_ZONE_VLD0,
      KKP_R_ZONE_VLD1, KKP_R_ZONE_W0, KKP_R_STAT_SNAP, KKP_R_STAT_OK, KKP_R_STAT_FAIL,
      KKP_R_STAT_SNR, KKP_R_STAT_HIST, KKP_R_PCOMP, KKP_R_SV_SAM, KKP_R_SV_WIN, KKP_R_SV_FMT,
      KKP_R_SV_BURST, KKP_R_AVG_STAT, KKP_R_AVG_LBA};
  logic [63:0] status;
  logic [31:0] w0;
  logic [31:0] header_w0;
  foreach (offsets[i]) check_eq($sformatf("header offset %0d", i), kkp_hdr_offset(i), offsets[i]);
  check_eq("header read command", kkp_hdr_cmd_example(0), rw_word(0, 14, 32, 1, 9, 1874));
  check_eq("header write command", kkp_hdr_cmd_example(1), rw_word(1, 63, 256, 1, 255, 4352));
  check_eq("header servo command", kkp_hdr_cmd_example(2), {KKP_OP_SERVO, 16'd417, 44'd0});
  check_eq("header LBA mask", kkp_hdr_cmd_example(3), 64'h0000_FFFF_FFFF_FFFF);
  check_eq("header averaged read", kkp_hdr_cmd_example(4), rw_word(0, 14, 1, 0, 0, 0, 1, 1));
  check_eq("header keep read", kkp_hdr_cmd_example(5), rw_word(0, 3, 1, 1, 0, 900, 1, 0));
  check_eq("header ID", kkp_hdr_avg_field(0, 0), {KKP_ID_CODE, KKP_RELEASE_MAJOR, KKP_RELEASE_MINOR});
  check_eq("header store clear", kkp_hdr_avg_field(1, 0), 32'd1 << KKP_CTRL_AVG_CLR);
  check_eq("header store reads", kkp_hdr_avg_field(2, 32'hABCD_0107), 7);
  check_eq("header clear pending", kkp_hdr_avg_field(3, 32'hABCD_0107), 1);
  check_eq("header store LBA high", kkp_hdr_avg_field(4, 32'hABCD_0107), 32'hABCD);
  check_eq("header user reads", kkp_hdr_avg_field(5, 32'hB9), 9);
  check_eq("header user used", kkp_hdr_avg_field(6, 32'h10), 1 << KKP_U_USED);
  check_eq("header user updated", kkp_hdr_avg_field(6, 32'h20), 1 << KKP_U_UPDATED);
  check_eq("header user full", kkp_hdr_avg_field(6, 32'h40), 1 << KKP_U_FULL);
  check_eq("header user busy", kkp_hdr_avg_field(6, 32'h80), 1 << KKP_U_BUSY);
  status = sector_status(0, 32'h1234_5679, 0, 0);
  check_eq("header status kind", kkp_hdr_status_field(status, 0), status[63:60]);
  check_eq("header status ok", kkp_hdr_status_field(status, 1), status[59]);
  check_eq("header status flags", kkp_hdr_status_field(status, 2), status[57:48]);
  check_eq("header status iterations", kkp_hdr_status_field(status, 3), status[47:44]);
  check_eq("header status unsat", kkp_hdr_status_field(status, 4), status[43:32]);
  check_eq("header status lba", kkp_hdr_status_field(status, 5), status[31:0]);
  w0 = '0;
  w0[KKP_Z_STEP_LSB+:24] = 24'd5000000;
  w0[KKP_Z_BUDGET_LSB+:4] = 4'd9;
  w0[KKP_Z_FREEZE] = 1'b1;
  w0[KKP_Z_VALID] = 1'b1;
  header_w0 = kkp_hdr_zone_w0(5000000, 9, 1, 1);
  check_eq("header zone word 0", header_w0, w0);
  check_eq("header servo mark", kkp_hdr_sv_reg(0, 16'h46F8, 2400, 0, 0),
           {16'd2400, 16'h46F8});
  check_eq("header servo window", kkp_hdr_sv_reg(1, 383, 511, 0, 0),
           {4'd0, 12'd511, 4'd0, 12'd383});
  check_eq("header servo format", kkp_hdr_sv_reg(2, 16, 1, 4, 16),
           {8'd16, 8'd4, 6'd0, 2'd1, 3'd0, 5'd16});
  check_eq("header servo bursts", kkp_hdr_sv_reg(3, 273, 64, 80, 0),
           {3'd0, 9'd80, 8'd64, 12'd273});
endtask

// -----------------------------------------------------------------------------
// Register access, errors and interrupt
// -----------------------------------------------------------------------------
task automatic test_apb();
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] old;
  logic [31:0] mask;
  bit err;
  logic [11:0] unmapped[$] = '{12'h02C, 12'h03C, 12'h038, 12'h08C, 12'h09C, 12'h110, 12'h200,
                               12'hFFC};
  logic [11:0] readonly[$] = '{KKP_R_ID, KKP_R_BUILD, KKP_R_STATUS, KKP_R_ERR_GATE,
                               KKP_R_ZONE_VLD0, KKP_R_STAT_OK, KKP_R_STAT_HIST, KKP_R_AVG_STAT,
                               KKP_R_AVG_LBA};

  check_header();
  reg_expect(KKP_R_ID, 32'h4B4B_0102, "ID");
  reg_expect(KKP_R_BUILD, {8'd8, 8'd4, 8'd8, 8'd2}, "BUILD");
  reg_expect(KKP_R_STATUS, 32'd0, "STATUS after reset");
  reg_expect(KKP_R_CTRL, 32'd0, "CTRL");
  reg_expect(KKP_R_STAT_SNR, 32'h7FFF_0000, "STAT_SNR after reset");

  // Configuration registers and their outputs
  for (int i = 0; i < 17; i++) begin
    value = rand_word();
    reg_write(CFG_ADDR[i], value);
    reg_expect(CFG_ADDR[i], value, "configuration read-back");
    check_eq("cfg output", cfg_word[i], value);
  end

  // Byte strobes
  for (int i = 0; i < 16; i++) begin
    logic [3:0] strb;
    strb = 4'(i);
    reg_read(KKP_R_LOOP_GAIN, old);
    value = rand_word();
    apb_access(1, KKP_R_LOOP_GAIN, value, strb, data, err);
    check_eq("strobed write error", err, 0);
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    reg_expect(KKP_R_LOOP_GAIN, (old & ~mask) | (value & mask), "strobed write");
  end

  // Other writable registers
  reg_write(KKP_R_IRQ_EN, 32'hFFFF_FFFF);
  reg_expect(KKP_R_IRQ_EN, 32'h0000_001F, "IRQ_EN mask");
  reg_write(KKP_R_IRQ_EN, 32'd0);
  reg_write(KKP_R_TIMEOUT, 32'h8765_4321);
  reg_expect(KKP_R_TIMEOUT, 32'h8765_4321, "TIMEOUT");
  reg_write(KKP_R_TIMEOUT, 32'd0);
  reg_write(KKP_R_SNR_THR, 32'hFFFF_9ABC);
  reg_expect(KKP_R_SNR_THR, 32'h0000_9ABC, "SNR_THR");

  // Soft-detector table port
  np_log.delete();
  reg_write(KKP_R_NP_IDX, 32'd37);
  reg_write(KKP_R_NP_DATA, 32'hCAFE_0042);
  reg_write(KKP_R_NP_IDX, 32'd38);
  reg_write(KKP_R_NP_DATA, 32'h0000_1234);
  check_eq("table writes", np_log.size(), 4);
  if (np_log.size() == 4) begin
    check_eq("table index 0", np_log[0], 37);
    check_eq("table data 0", np_log[1], 32'hCAFE_0042);
    check_eq("table index 1", np_log[2], 38);
    check_eq("table data 1", np_log[3], 32'h0000_1234);
  end
  reg_expect(KKP_R_NP_DATA, 32'h0000_1234, "NP_DATA read-back");

  // Read-only registers ignore writes
  foreach (readonly[i]) begin
    reg_read(readonly[i], old);
    apb_access(1, readonly[i], 32'h5A5A_5A5A, 4'hF, data, err);
    check_eq($sformatf("write to read-only %h error", readonly[i]), err, 0);
    reg_expect(readonly[i], old, "read-only unchanged");
  end

  // Unmapped addresses
  foreach (unmapped[i]) begin
    apb_access(0, unmapped[i], 0, 0, data, err);
    check_eq($sformatf("read of %h PSLVERR", unmapped[i]), err, 1);
    check_eq("unmapped read data", data, 0);
    apb_access(1, unmapped[i], 32'h1234_5678, 4'hF, data, err);
    check_eq($sformatf("write of %h PSLVERR", unmapped[i]), err, 1);
  end

  // Zone table, validity rules and read-back
  setup_zones();
  check_zone_valid_regs();
  for (int i = 0; i < 4; i++) begin
    int z;
    z = (i == 0) ? 3 : (i == 1) ? 40 : (i == 2) ? 41 : 63;
    for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), 32'hDEAD_0000 + w);
    reg_write(KKP_R_ZONE_CMD, 32'h100 | z);
    reg_expect(KKP_R_ZONE_CMD, 32'h100 | z, "ZONE_CMD read-back");
    for (int w = 0; w < 8; w++) begin
      value = zone_words[z][w*32+:32];
      if (w == 0) value[31] = zone_valid[z];
      reg_expect(KKP_R_ZONE_W0 + 12'(4 * w), value, $sformatf("zone %0d word %0d", z, w));
    end
  end

  // Gate edges with no command, an illegal opcode and the interrupt
  check_eq("irq idle", irq, 0);
  gate_fragment(0, 5);
  gate_fragment(1, 5);
  servo_wedge(5);
  word_q.push_back(64'h0000_0000_0000_0001);
  word_q.push_back(64'hF000_0000_0000_0000);
  wait_words_taken();
  reg_expect(KKP_R_IRQ_STAT, 32'h3, "IRQ_STAT after gate and opcode errors");
  check_eq("irq masked", irq, 0);
  reg_write(KKP_R_IRQ_EN, 32'h1);
  repeat (4) @(posedge clk);
  check_eq("irq enabled", irq, 1);
  reg_write(KKP_R_IRQ_STAT, 32'h1);
  repeat (4) @(posedge clk);
  check_eq("irq after clear", irq, 0);
  reg_expect(KKP_R_IRQ_STAT, 32'h2, "IRQ_STAT after write-one-to-clear");
  check_error_counters();

  // Counter clear
  reg_write(KKP_R_CTRL, 32'h4);
  gate_err_rw = 0;
  gate_err_servo = 0;
  opcode_err = 0;
  check_error_counters();
  reg_expect(KKP_R_STAT_SNAP, 32'd0, "STAT_SNAP reads zero");
endtask

// -----------------------------------------------------------------------------
// Each reset alone in mid-traffic
// -----------------------------------------------------------------------------
task automatic test_reset();
  logic [31:0] data;
  logic [31:0] old_timeout;
  bit err;
  bit first_err;

  setup_zones();
  reg_write(KKP_R_TIMEOUT, 32'd5000);
  reg_write(KKP_R_SKEW, 32'h0000_0123);
  reg_write(KKP_R_IRQ_EN, 32'h1F);
  send_rw(0, 1, 6, 1, 2, 700, 48'h10_0000);
  send_rw(1, 2, 4, 0, 0, 0, 48'h20_0000);
  wait_words_taken();
  for (int i = 0; i < 4; i++) gate_fragment(0, rand_range(3, 10));

  // Channel reset alone, with a command word offered throughout
  @(posedge clk);
  #1;
  rst_n = 0;
  model_reset_clk();
  send_rw(0, 1, 2, 0, 0, 0, 48'h30_0000);
  repeat (3) @(posedge clk);
  checks++;
  if (s_cmd_tready || m_stat_tvalid || ctl_fd_vld || ctl_rd_gate || irq)
    fail("port open while clk is in reset");
  apb_access(1, KKP_R_TIMEOUT, 32'd99, 4'hF, data, err);
  check_eq("write during clk reset PSLVERR", err, 1);
  apb_access(0, KKP_R_ID, 0, 0, data, err);
  check_eq("read during clk reset PSLVERR", err, 1);
  repeat (10) @(posedge clk);

  // Access in the first cycle after the reset ends
  fork
    begin
      @(posedge pclk);
      #2;
      rst_n = 1;
    end
    begin
      @(posedge pclk);
      apb_access(1, KKP_R_SNR_THR, 32'h0000_0055, 4'hF, data, first_err);
    end
  join
  $display("first APB access after the clk reset: PSLVERR=%0b", first_err);
  reg_expect(KKP_R_SNR_THR, first_err ? 32'd0 : 32'h55, "first access after clk reset");
  reg_expect(KKP_R_TIMEOUT, 32'd0, "TIMEOUT reset");
  reg_expect(KKP_R_SKEW, 32'd0, "SKEW reset");
  check_eq("cfg_skew reset", cfg_word[6], 0);
  reg_expect(KKP_R_IRQ_EN, 32'd0, "IRQ_EN reset");
  check_zone_valid_regs();

  // The command offered from the first cycle names a zone now invalid
  wait_words_taken();
  reg_expect(KKP_R_STATUS, 32'h0001_0001, "STATUS with the first command after reset");
  run_all_fragments();
  wait_quiet();
  setup_zones();
  send_rw(0, 3, 3, 0, 0, 0, 48'h40_0000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();
  check_error_counters();

  // APB reset alone while the channel runs
  send_rw(0, 4, 10, 1, 5, 4352, 48'h50_0000);
  send_rw(1, 5, 6, 0, 0, 0, 48'h60_0000);
  wait_words_taken();
  reg_read(KKP_R_TIMEOUT, old_timeout);
  fork
    run_all_fragments();
    begin
      fork
        apb_access(1, KKP_R_TIMEOUT, 32'd7777, 4'hF, data, err);
      join_none
      repeat (rand_range(2, 3)) @(posedge pclk);
      #1;
      presetn = 0;
      repeat (4) @(posedge pclk);
      #1;
      presetn = 1;
      #1;
      // First cycle after the APB reset ends
      apb_access(1, KKP_R_SNR_THR, 32'h0000_1234, 4'hF, data, err);
      check_eq("first access after pclk reset PSLVERR", err, 0);
      reg_expect(KKP_R_SNR_THR, 32'h0000_1234, "first access after pclk reset");
      reg_read(KKP_R_TIMEOUT, data);
      checks++;
      if (data != old_timeout && data != 32'd7777) fail("access in flight over pclk reset corrupted");
      $display("access in flight over the pclk reset %s", data == 32'd7777 ? "completed" : "dropped");
    end
  join
  wait_quiet();
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Random commands over every field
// -----------------------------------------------------------------------------
task automatic test_cmd();
  logic [15:0] mse_values[$];
  logic [15:0] thr;
  int batches;
  if (!$value$plusargs("batches=%d", batches)) batches = 12;
  setup_zones();
  thr = 16'sd400;
  reg_write(KKP_R_SNR_THR, 32'(thr));

  // Field extremes first: all count, split and LBA bits
  send_rw(0, 63, 256, 1, 255, 4352, 48'hFFFF_FFFF_FFF0);
  send_rw(1, 0, 3, 1, 0, 256, 48'h8000_0000_0000);
  send_servo(16'hFFFF);
  wait_words_taken();
  run_all_fragments();
  servo_wedge(8);
  wait_quiet();

  for (int b = 0; b < batches; b++) begin
    int n;
    int servos;
    fd_ready_pct = rand_range(20, 100);
    stat_ready_pct = rand_range(20, 100);
    n = rand_range(1, 7);
    servos = 0;
    for (int i = 0; i < n; i++) begin
      int zone;
      int count;
      bit split;
      bit keep;
      bit avg;
      zone = (rand_range(0, 8) == 8) ? 63 : rand_range(0, 7);
      keep = (rand_range(0, 5) == 0);
      avg = (rand_range(0, 5) == 0);
      count = ((keep || avg) && rand_range(0, 3) != 0) ? 1 : rand_range(1, 10);
      split = rand_range(0, 1);
      send_rw(rand_range(0, 1), zone, count, split, rand_range(0, count - 1),
              (rand_range(0, 3) == 0) ? ((rand_range(0, 1) == 0) ? 256 : 4352) :
              rand_range(256, 4352), {rand_word(), rand_word()} & 48'hFFFF_FFFF_FFFF, keep, avg);
      // Fewer than four servo commands wait for their gates
      if (rand_range(0, 3) == 0 && servos < SQDEPTH - 1) begin
        send_servo(rand_word());
        servos++;
      end
    end
    wait_words_taken();
    fork
      run_all_fragments();
      begin
        repeat (rand_range(1, 4)) begin
          logic [15:0] mse;
          mse = (rand_range(0, 5) == 0) ? 16'(rand_range(0, 2)) :
              (rand_range(0, 5) == 0) ? 16'hFFFF : 16'(rand_word());
          mse_values.push_back(mse);
          drive_mse(mse);
          repeat (rand_range(10, 100)) @(posedge clk);
        end
      end
    join
    while (model_servo_pending > 0) servo_wedge(rand_range(3, 10));
    wait_quiet();
  end
  check_statistics(thr, mse_values);
  check_error_counters();

  // Statistics clear
  reg_write(KKP_R_CTRL, 32'h2);
  reg_write(KKP_R_STAT_SNAP, 0);
  reg_expect(KKP_R_STAT_OK, 0, "STAT_OK after clear");
  reg_expect(KKP_R_STAT_FAIL, 0, "STAT_FAIL after clear");
  reg_expect(KKP_R_STAT_HIST + 12'd4, 0, "STAT_HIST after clear");
  reg_expect(KKP_R_STAT_SNR, 32'h7FFF_0000, "STAT_SNR after clear");
endtask

// -----------------------------------------------------------------------------
// Illegal commands keep the gate mapping of later commands
// -----------------------------------------------------------------------------
task automatic test_illegal();
  setup_zones();
  reg_write(KKP_R_IRQ_EN, 32'h1F);

  // Illegal read (zone valid bit clear), then a legal read
  send_rw(0, 40, 3, 0, 0, 0, 48'h1000);
  send_rw(0, 1, 2, 0, 0, 0, 48'h2000);
  // Illegal write (split offset too large), then a legal write
  send_rw(1, 2, 3, 1, 1, 4353, 48'h3000);
  send_rw(1, 2, 2, 1, 1, 4352, 48'h4000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();

  // Count zero, step out of range, budget zero, split sector beyond count
  send_rw(0, 1, 0, 0, 0, 0, 48'h5000);
  send_rw(0, 3, 2, 0, 0, 0, 48'h6000);
  send_rw(1, 41, 2, 1, 5, 300, 48'h7000);
  send_rw(0, 42, 1, 0, 0, 0, 48'h8000);
  send_rw(1, 43, 1, 0, 0, 0, 48'h9000);
  send_rw(0, 2, 2, 1, 0, 255, 48'hA000);
  word_q.push_back(64'h7000_0000_0000_0000);
  send_rw(1, 4, 2, 0, 0, 0, 48'hB000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();

  // Count above 256, then a legal read
  send_rw(0, 5, 257, 0, 0, 0, 48'hC000);
  send_rw(0, 5, 1, 0, 0, 0, 48'hD000);
  wait_words_taken();
  // Four low cycles between fragments, the least the specification allows
  gap_min = 3;
  gap_max = 6;
  run_all_fragments();
  gap_min = 6;
  gap_max = 20;
  wait_quiet();

  // Gate edges with no command and of the wrong kind
  gate_fragment(0, 4);
  send_rw(0, 6, 2, 0, 0, 0, 48'hE000);
  wait_words_taken();
  gate_fragment(1, 4);
  servo_wedge(4);
  run_all_fragments();
  wait_quiet();

  // A count-zero command behind a read whose status leaves before its gate
  // falls stays outstanding until its dispatch
  send_rw(0, 1, 1, 0, 0, 0, 48'hF000);
  send_rw(0, 1, 0, 0, 0, 0, 48'hF100);
  wait_words_taken();
  gate_fragment(0, 300);
  wait_quiet();

  reg_expect(KKP_R_IRQ_STAT, 32'h13, "IRQ_STAT after illegal commands and gates");
  check_eq("irq", irq, 1);
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Commands taken at the edge at which a timeout takes effect, and one later
// -----------------------------------------------------------------------------
localparam int EDGE_TIMEOUT = 300;
// A read of three sectors, the last one split, whose split gate comes one
// edge late, so that the timeout fires in the cycle before it and the gate
// still takes its fragment. The next read's second word is taken at the edge
// at which the timeout fires, or one edge later.
task automatic timeout_edge_round(int later, longint lba);
  int gap_keep_min;
  int gap_keep_max;
  int fire_at;
  int taken_at;
  int queued;
  send_rw(0, 1, 3, 1, 2, 1000, lba);
  wait_words_taken();
  word_q.push_back(rw_word(0, 2, 1, 0, 0, 0, 0, 0));
  wait_words_taken();
  gate_fragment(0, 1);
  gap_keep_min = gap_min;
  gap_keep_max = gap_max;
  gap_min = EDGE_TIMEOUT;
  gap_max = EDGE_TIMEOUT;
  fire_at = -1;
  taken_at = -1;
  queued = 0;
  fork
    begin
      gate_fragment(0, 1);
      gap_min = gap_keep_min;
      gap_max = gap_keep_max;
      gate_fragment(0, 1);
    end
    begin
      repeat (EDGE_TIMEOUT + 1 + later) @(posedge clk);
      #1;
      word_q.push_back({16'd0, lba[47:0] + 48'h100});
      do @(posedge clk); while (!(s_cmd_tvalid && s_cmd_tready));
      #1;
      taken_at = cycle;
    end
    begin
      // the edge TIMEOUT after the fall, with the commands taken up to it
      repeat (EDGE_TIMEOUT + 3) @(posedge clk);
      #1;
      fire_at = cycle;
      queued  = cmds.size();
      check_eq("timeout edge after the fall", fire_at - 1 - last_fall, EDGE_TIMEOUT);
      check_eq("timeout fired", u_dut.u_cmd.ev_timeout, 1);
      // after the late gate's checks and before the close is offered
      @(posedge clk);
      #2;
      model_abort(1, queued);
    end
  join
  check_eq("next read taken after the timeout edge", taken_at - fire_at, later);
  run_all_fragments();
  wait_quiet();
endtask

task automatic test_timeout_edge();
  setup_zones();
  reg_write(KKP_R_IRQ_EN, 32'h1F);
  reg_write(KKP_R_TIMEOUT, 32'(EDGE_TIMEOUT));

  // Taken at the edge of the timeout: aborted with the active read
  timeout_edge_round(0, 48'h10_0000);
  reg_expect(KKP_R_IRQ_STAT, 32'h1C, "IRQ_STAT after a timeout with a read queued");
  reg_write(KKP_R_IRQ_STAT, 32'h1F);

  // Taken one edge later: runs normally
  timeout_edge_round(1, 48'h20_0000);
  reg_expect(KKP_R_IRQ_STAT, 32'h1C, "IRQ_STAT after a timeout with a read taken later");
  reg_write(KKP_R_IRQ_STAT, 32'h1F);

  reg_write(KKP_R_TIMEOUT, 32'd0);
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Firmware abort and next-fragment timeout
// -----------------------------------------------------------------------------
task automatic test_abort();
  setup_zones();
  reg_write(KKP_R_IRQ_EN, 32'h1F);

  // Abort with nothing to abort
  reg_write(KKP_R_CTRL, 32'h1);
  repeat (10) @(posedge clk);
  reg_expect(KKP_R_IRQ_STAT, 32'h0, "abort with no command");

  // Active read with its split sector half taken, queued write and read
  send_rw(0, 1, 6, 1, 2, 1000, 48'h1_0000);
  send_rw(1, 2, 3, 0, 0, 0, 48'h2_0000);
  send_rw(0, 3, 2, 1, 0, 512, 48'h3_0000);
  send_rw(0, 40, 2, 0, 0, 0, 48'h3_8000);
  wait_words_taken();
  for (int i = 0; i < 3; i++) gate_fragment(0, rand_range(3, 8));
  fw_abort();
  wait_quiet();
  reg_expect(KKP_R_IRQ_STAT, 32'h1A, "IRQ_STAT after abort");
  reg_write(KKP_R_IRQ_STAT, 32'h1F);
  reg_expect(KKP_R_STATUS, 32'd0, "STATUS after abort");

  // Abort with a fragment in progress; that sector completes normally
  send_rw(1, 4, 4, 0, 0, 0, 48'h4_0000);
  send_rw(0, 5, 3, 0, 0, 0, 48'h5_0000);
  wait_words_taken();
  fork
    gate_fragment(1, 400);
    begin
      repeat (100) @(posedge clk);
      fw_abort();
    end
  join
  wait_quiet();

  // Legal commands after the abort
  send_rw(0, 4, 3, 1, 1, 2000, 48'h6_0000);
  send_rw(1, 6, 2, 0, 0, 0, 48'h7_0000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();

  // Next-fragment timeout
  reg_write(KKP_R_IRQ_STAT, 32'h1F);
  reg_write(KKP_R_TIMEOUT, 32'd300);
  send_rw(1, 2, 4, 1, 3, 4000, 48'h8_0000);
  send_rw(0, 1, 2, 0, 0, 0, 48'h9_0000);
  wait_words_taken();
  gate_fragment(1, 5);
  model_abort(1);
  while (!(ctl_wd_vld && ctl_wd_data[48])) @(posedge clk);
  $display("timeout descriptor %0d cycles after the gate fell", cycle - last_fall);
  check_eq("timeout latency", cycle - last_fall, 300 + TIMEOUT_LATENCY);
  wait_quiet();
  reg_expect(KKP_R_IRQ_STAT, 32'h1C, "IRQ_STAT after timeout");
  reg_write(KKP_R_TIMEOUT, 32'd0);

  // Recovery
  send_rw(0, 7, 2, 0, 0, 0, 48'hA_0000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Outstanding limit with a servo command behind it
// -----------------------------------------------------------------------------
task automatic test_limit();
  logic [31:0] data;
  int waited;
  setup_zones();
  stat_ready_pct = 100;
  for (int i = 0; i < QDEPTH; i++)
    send_rw(i % 2, i % 8, 2, i % 3 == 0, 1, 1024, 48'h100 * (i + 1));
  wait_words_taken();
  reg_expect(KKP_R_STATUS, 32'h0001_0078, "STATUS at the limit");

  // Servo command taken at once and served at the next servo gate
  send_servo(417);
  waited = 0;
  // Sampled after the edge's updates, so that a word taken at an edge is gone
  while (word_q.size() != 0 || s_cmd_tvalid) begin
    @(posedge clk);
    #1;
    waited++;
  end
  check_eq("servo command taken within two cycles", waited <= 2, 1);
  servo_wedge(10);
  check_eq("servo command served", model_servo_pending, 0);

  // A ninth read is held on its second word, without loss
  send_rw(0, 1, 1, 0, 0, 0, 48'hFFFF);
  repeat (50) @(posedge clk);
  check_eq("second word held", word_q.size(), 1);
  check_eq("s_cmd_tready low", s_cmd_tready, 0);
  run_all_fragments();
  wait_words_taken();
  run_all_fragments();
  wait_quiet();
  check_eq("commands completed", stat_cmd, QDEPTH + 1);
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Zone-table and register writes during a command
// -----------------------------------------------------------------------------
task automatic test_zone();
  logic [255:0] first_entry;
  logic [255:0] second_entry;
  logic [255:0] third_entry;
  logic [31:0] skew;
  setup_zones();
  first_entry = make_entry(1, 5000000, 2, 501);
  second_entry = make_entry(1, 7000000, 9, 502);
  third_entry = make_entry(1, 4500000, 4, 503);
  zone_write(5, first_entry);
  zone_write(6, make_entry(0, 6000000, 3, 504));

  send_rw(0, 5, 4, 1, 1, 3000, 48'h5_0000);
  send_rw(0, 5, 2, 0, 0, 0, 48'h6_0000);
  send_rw(1, 6, 2, 0, 0, 0, 48'h7_0000);
  wait_words_taken();
  gate_fragment(0, 5);
  gate_fragment(0, 5);

  // New entries while the first command is active
  zone_write(5, second_entry);
  zone_write(6, third_entry);
  check_eq("active command keeps its entry", ctl_zone[63:0], first_entry[63:0]);

  // Register write during a read fragment
  skew = rand_word();
  fork
    gate_fragment(0, 600);
    begin
      repeat (20) @(posedge clk);
      reg_write(KKP_R_SKEW, skew);
      check_eq("gate still passed during a register write", ctl_rd_gate, 1);
    end
  join
  check_eq("cfg_skew after the write", cfg_word[6], skew);
  run_all_fragments();
  wait_quiet();
  check_eq("later command uses the new entry", ctl_zone[63:0], third_entry[63:0]);
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Keep and avg fields, write events, store registers and clear
// -----------------------------------------------------------------------------
int   av_clr_pulses = 0;
logic av_clr_prev = 1'b0;

always @(posedge clk) begin
  if (rst_n) begin
    if (av_clr) av_clr_pulses++;
    if (av_clr && av_clr_prev) fail("av_clr longer than one cycle");
  end
  av_clr_prev <= av_clr;
end

task automatic drive_store(logic [3:0] reads, logic [47:0] lba, bit pending);
  @(posedge clk);
  #1;
  av_reads = reads;
  av_lba = lba;
  av_clr_pend = pending;
endtask

task automatic expect_store(logic [3:0] reads, logic [47:0] lba, bit pending, string what);
  reg_expect(KKP_R_AVG_STAT, {lba[47:32], 7'd0, pending, 4'd0, reads}, {what, " AVG_STAT"});
  reg_expect(KKP_R_AVG_LBA, lba[31:0], {what, " AVG_LBA"});
endtask

task automatic ctrl_write_pulses(logic [31:0] value, logic [3:0] strb, int pulses, string what);
  int pulses_before;
  logic [31:0] data;
  bit err;
  pulses_before = av_clr_pulses;
  apb_access(1, KKP_R_CTRL, value, strb, data, err);
  check_eq({what, " error"}, err, 0);
  repeat (3) @(posedge clk);
  check_eq({what, " clear pulses"}, av_clr_pulses - pulses_before, pulses);
endtask

task automatic test_avg();
  int wevents_before;
  int keep_before;
  int avg_before;
  setup_zones();
  reg_write(KKP_R_IRQ_EN, 32'h1F);

  // Store registers show the sector buffer's values
  expect_store(4'd0, 48'd0, 0, "after reset");
  drive_store(4'd8, 48'hFFFF_FFFF_FFFF, 1);
  expect_store(4'd8, 48'hFFFF_FFFF_FFFF, 1, "full store");
  for (int i = 0; i < 6; i++) begin
    logic [3:0] reads;
    logic [47:0] lba;
    bit pending;
    reads = 4'(rand_range(0, 8));
    lba = {rand_word(), rand_word()};
    pending = rand_range(0, 1);
    drive_store(reads, lba, pending);
    expect_store(reads, lba, pending, $sformatf("store value %0d", i));
  end
  drive_store(4'd0, 48'd0, 0);

  // One clear pulse for each CTRL write with bit 3, none without it
  ctrl_write_pulses(32'h8, 4'hF, 1, "AVG_CLR");
  ctrl_write_pulses(32'h2, 4'hF, 0, "STAT_CLR alone");
  ctrl_write_pulses(32'h0, 4'hF, 0, "CTRL zero");
  ctrl_write_pulses(32'hFFFF_FFF8, 4'hE, 0, "AVG_CLR with its byte strobe low");
  ctrl_write_pulses(32'hA, 4'h1, 1, "AVG_CLR with STAT_CLR");
  drive_store(4'd3, 48'h1234, 1);
  ctrl_write_pulses(32'h8, 4'hF, 1, "AVG_CLR while one is pending");
  ctrl_write_pulses(32'h8, 4'hF, 1, "second AVG_CLR");
  reg_expect(KKP_R_CTRL, 32'd0, "CTRL reads zero");
  drive_store(4'd0, 48'd0, 0);

  // Legal keep and avg reads, the count rule, and a write that ignores both
  wevents_before = wevents;
  keep_before = keep_descriptors;
  avg_before = avg_descriptors;
  send_rw(0, 1, 1, 0, 0, 0, 48'h12_3456_7890, 1, 0);
  send_rw(0, 2, 1, 0, 0, 0, 48'h12_3456_7890, 0, 1);
  send_rw(0, 3, 1, 1, 0, 2000, 48'h0000_FFFF_FFFF, 1, 1);
  send_rw(0, 4, 2, 0, 0, 0, 48'h5000, 1, 0);
  send_rw(0, 5, 3, 1, 1, 900, 48'h6000, 0, 1);
  send_rw(0, 1, 0, 0, 0, 0, 48'h7000, 1, 1);
  send_rw(1, 6, 3, 1, 1, 1500, 48'h0000_FFFF_FFFE, 1, 1);
  send_rw(0, 7, 3, 0, 0, 0, 48'h00AB_FFFF_FFFF);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();
  check_eq("write events of a split write across LBA bit 32", wevents - wevents_before, 3);
  check_eq("keep descriptors", keep_descriptors - keep_before, 1 + 2 + 2);
  check_eq("avg descriptors", avg_descriptors - avg_before, 1 + 2 + 4);

  // Illegal write with keep (no write event), a keep read of the last LBA,
  // then a write aborted after two sectors
  wevents_before = wevents;
  send_rw(1, 40, 2, 0, 0, 0, 48'h8000, 1, 0);
  send_rw(0, 7, 1, 0, 0, 0, 48'hFFFF_FFFF_FFFF, 1, 0);
  send_rw(1, 2, 5, 0, 0, 0, 48'h9000);
  send_rw(0, 1, 1, 0, 0, 0, 48'h9000, 0, 1);
  wait_words_taken();
  for (int i = 0; i < 5; i++) gate_fragment(i != 2, rand_range(3, 8));
  fw_abort();
  wait_quiet();
  check_eq("write events before the abort", wevents - wevents_before, 2);

  // Write events with the read descriptor port often not ready
  fd_ready_pct = 25;
  wevents_before = wevents;
  send_rw(1, 3, 12, 1, 6, 3000, 48'h1_0000);
  send_rw(0, 3, 1, 0, 0, 0, 48'h1_0006, 1, 1);
  wait_words_taken();
  gap_min = 3;
  gap_max = 6;
  run_all_fragments();
  gap_min = 6;
  gap_max = 20;
  wait_quiet();
  fd_ready_pct = 70;
  check_eq("write events at the closest gates", wevents - wevents_before, 12);

  check_eq("every write event expected", wevents, model_wevents);
  check_eq("every status with a user field", user_statuses, read_statuses);
  reg_expect(KKP_R_IRQ_STAT, 32'h1A, "IRQ_STAT after illegal keep and avg commands");
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Reset values of the register table
// -----------------------------------------------------------------------------
typedef struct {
  logic [11:0] addr;
  logic [31:0] value;
  string       name;
} reset_row_t;

// Values as the register table of the interface specification gives them,
// BUILD for this testbench's parameters
function automatic void reset_table(ref reset_row_t rows[$]);
  rows = '{
      '{12'h000, 32'h4B4B_0102, "ID"},
      '{12'h004, 32'h0804_0802, "BUILD"},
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
  for (int w = 0; w < 8; w++) rows.push_back('{12'h0A0 + 12'(4 * w), 32'd0, $sformatf("ZONE_W%0d", w)});
  for (int b = 0; b < 16; b++)
    rows.push_back('{12'h0D0 + 12'(4 * b), 32'd0, $sformatf("STAT_HIST[%0d]", b)});
endfunction

function automatic logic [31:0] reset_value(logic [11:0] addr);
  reset_row_t rows[$];
  reset_table(rows);
  foreach (rows[i]) if (rows[i].addr == addr) return rows[i].value;
  $fatal(1, "no reset value for %h", addr);
endfunction

// Every register, and every configuration output, at its reset value
task automatic check_reset_table(string when);
  reset_row_t rows[$];
  reset_table(rows);
  foreach (rows[i]) reg_expect(rows[i].addr, rows[i].value, {rows[i].name, " ", when});
  for (int i = 0; i < 17; i++)
    check_eq($sformatf("cfg output %0d %s", i, when), cfg_word[i], reset_value(CFG_ADDR[i]));
endtask

// Every writable register away from its reset value
task automatic write_off_reset();
  reset_row_t rows[$];
  logic [31:0] value;
  reset_table(rows);
  foreach (rows[i]) begin
    if (rows[i].addr inside {[12'h040 : 12'h07C], [12'h090 : 12'h098]}) begin
      value = rand_word();
      if (value == rows[i].value) value = ~value;
      reg_write(rows[i].addr, value);
    end
  end
  // A timeout far beyond any gap of the traffic
  reg_write(KKP_R_TIMEOUT, rand_word() | 32'h0100_0000);
  reg_write(KKP_R_IRQ_EN, 32'h1F);
  reg_write(KKP_R_SNR_THR, 32'h0000_1357);
endtask

import "DPI-C" function int kkp_hdr_reset_value(input int which);

task automatic test_regs();
  logic [31:0] data;
  bit err;
  logic [15:0] mse_values[$];

  // Power-up reset, and the header's reset values
  check_reset_table("after power-up");
  check_eq("header SV_RRO reset", kkp_hdr_reset_value(0), reset_value(12'h090));
  check_eq("header SV_RWIN reset", kkp_hdr_reset_value(1), reset_value(12'h094));
  check_eq("header SV_RMARK reset", kkp_hdr_reset_value(2), reset_value(12'h098));
  check_eq("header ID", kkp_hdr_reset_value(3), reset_value(12'h000));
  check_eq("header SV_RRO offset", kkp_hdr_reset_value(4), 12'h090);
  check_eq("header SV_RWIN offset", kkp_hdr_reset_value(5), 12'h094);
  check_eq("header SV_RMARK offset", kkp_hdr_reset_value(6), 12'h098);

  // Registers, counters and statistics away from their reset values
  setup_zones();
  write_off_reset();
  gate_fragment(0, 5);
  servo_wedge(5);
  word_q.push_back(64'hF000_0000_0000_0000);
  send_rw(0, 40, 1, 0, 0, 0, 48'h1000);
  send_rw(0, 1, 3, 1, 1, 900, 48'h2000);
  wait_words_taken();
  run_all_fragments();
  mse_values.push_back(16'h0123);
  drive_mse(16'h0123);
  wait_quiet();
  send_rw(1, 2, 4, 0, 0, 0, 48'h3000);
  wait_words_taken();
  gate_fragment(1, 5);
  fw_abort();
  wait_quiet();
  check_error_counters();
  check_statistics(16'h1357, mse_values);
  reg_read(KKP_R_IRQ_STAT, data);
  check_eq("IRQ_STAT before the reset", data != 0, 1);

  // Channel reset in mid-traffic: a read active with its gate high and a
  // write queued
  send_rw(0, 3, 4, 0, 0, 0, 48'h4000);
  send_rw(1, 4, 2, 0, 0, 0, 48'h5000);
  wait_words_taken();
  gate_fragment(0, 6);
  fork
    gate_fragment(0, 200);
    begin
      repeat (2) @(posedge clk);
      reg_expect(KKP_R_STATUS, 32'h0001_0012, "STATUS before the clk reset");
      repeat (50) @(posedge clk);
      #1;
      check_eq("read gate high at the clk reset", rd_gate, 1);
      rst_n = 0;
    end
  join
  model_reset_clk();
  repeat (10) @(posedge clk);

  // Access in the first cycle after the reset ends, then the table
  fork
    begin
      @(posedge pclk);
      #2;
      rst_n = 1;
    end
    begin
      @(posedge pclk);
      apb_access(0, 12'h050, 0, 0, data, err);
    end
  join
  $display("first APB access after the clk reset: PSLVERR=%0b", err);
  if (!err) check_eq("LOOP_GAIN in the first access after the clk reset", data, 32'hF006_9944);
  check_reset_table("after the clk reset");

  // The block runs on after the reset
  setup_zones();
  send_rw(0, 5, 2, 0, 0, 0, 48'h6000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();
  check_error_counters();
endtask

// -----------------------------------------------------------------------------
// Stray gates rising together, and ERR_GATE at its limit
// -----------------------------------------------------------------------------
// Expected counts saturate as the error counters do
localparam int ERR_MAX = 16'hFFFF;

int err_rw_expected = 0;
int err_servo_expected = 0;

task automatic stray_group(bit rd, bit wr, bit servo, int length, int gap);
  @(posedge clk);
  #1;
  rd_gate = rd;
  wr_gate = wr;
  servo_gate = servo;
  @(posedge clk);
  #1;
  checks++;
  if (ctl_rd_gate || ctl_wr_gate || ctl_sv_gate) fail("stray gate passed on");
  repeat (length - 1) @(posedge clk);
  #1;
  rd_gate = 0;
  wr_gate = 0;
  servo_gate = 0;
  err_rw_expected = (err_rw_expected + rd + wr > ERR_MAX) ? ERR_MAX : err_rw_expected + rd + wr;
  err_servo_expected = (err_servo_expected + servo > ERR_MAX) ? ERR_MAX : err_servo_expected + servo;
  repeat (gap) @(posedge clk);
endtask

task automatic expect_gate_errors(string when);
  logic [31:0] data;
  reg_expect(KKP_R_ERR_GATE, {16'(err_servo_expected), 16'(err_rw_expected)}, {"ERR_GATE ", when});
  reg_read(KKP_R_IRQ_STAT, data);
  check_eq({"IRQ_STAT.GATE ", when}, data[0], 1);
  reg_write(KKP_R_IRQ_STAT, 32'h1);
endtask

task automatic test_gates();
  setup_zones();

  // No command: pairs, then with the servo gate
  for (int i = 0; i < 4; i++) stray_group(1, 1, 0, rand_range(6, 15), 40);
  expect_gate_errors("after four pairs");
  for (int i = 0; i < 2; i++) stray_group(1, 1, 1, rand_range(6, 15), 40);
  expect_gate_errors("after two pairs with the servo gate");

  // A read active: only wr_gate is stray, and the read takes its fragment
  send_rw(0, 1, 2, 0, 0, 0, 48'h7000);
  wait_words_taken();
  for (int k = 0; k < 2; k++) begin
    fork
      gate_fragment(0, 20);
      begin
        @(posedge clk);
        #1;
        wr_gate = 1;
        repeat (8) @(posedge clk);
        checks++;
        if (ctl_wr_gate) fail("stray write gate passed during a read");
        #1;
        wr_gate = 0;
      end
    join
    err_rw_expected++;
  end
  wait_quiet();
  expect_gate_errors("after write gates with a read's gates");

  // A write active: only rd_gate is stray
  send_rw(1, 2, 1, 0, 0, 0, 48'h7100);
  wait_words_taken();
  fork
    gate_fragment(1, 20);
    begin
      @(posedge clk);
      #1;
      rd_gate = 1;
      repeat (8) @(posedge clk);
      checks++;
      if (ctl_rd_gate) fail("stray read gate passed during a write");
      #1;
      rd_gate = 0;
    end
  join
  err_rw_expected++;
  wait_quiet();
  expect_gate_errors("after a read gate with a write's gate");

  // Up to 0xFFFE, then pairs that would pass the limit
  if (err_rw_expected % 2 != 0) stray_group(1, 0, 0, 1, 4);
  while (err_rw_expected < ERR_MAX - 1) stray_group(1, 1, 0, 1, 2);
  reg_expect(KKP_R_ERR_GATE, {16'(err_servo_expected), 16'hFFFE}, "ERR_GATE one below its limit");
  stray_group(1, 1, 0, 1, 4);
  expect_gate_errors("after a pair at 0xFFFE");
  stray_group(1, 1, 1, 1, 4);
  expect_gate_errors("after a pair at the limit");
  check_eq("ERR_GATE [15:0] held", err_rw_expected, ERR_MAX);

  // Counter clear
  reg_write(KKP_R_CTRL, 32'h4);
  err_rw_expected = 0;
  err_servo_expected = 0;
  reg_expect(KKP_R_ERR_GATE, 32'h0, "ERR_GATE after ERR_CLR");
endtask

// -----------------------------------------------------------------------------
// Zone table access times
// -----------------------------------------------------------------------------
localparam int ZONE_READ_CYCLES = 4;
localparam int ZONE_WRITE_CYCLES = 28;
localparam int REG_CYCLES = 2;
localparam int STEP_LOW = 4236671;
localparam int STEP_HIGH = 8388608;

typedef enum int {
  PCLK_SAME,
  PCLK_INVERTED,
  PCLK_HALF
} pclk_mode_t;

typedef struct {
  int entry;
  int step;
  bit valid;
  int budget;
} zone_case_t;

logic clk_half = 1'b0;
int   access_edges = 0;

always @(posedge clk) clk_half = ~clk_half;

// Access phase in clk edges that sample psel and penable high
always @(posedge clk) if (psel && penable) access_edges <= access_edges + 1;

// pclk is driven from clk so that the crossing takes the same number of clk
// cycles in every access, and a difference of two spans is the difference of
// their clk-side times.
task automatic pclk_from_clk(pclk_mode_t mode);
  case (mode)
    PCLK_SAME:     force pclk = clk;
    PCLK_INVERTED: force pclk = ~clk;
    default:       force pclk = clk_half;
  endcase
  repeat (8) @(posedge clk);
endtask

task automatic timed_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output int span);
  int edges_at_start;
  bit err;
  edges_at_start = access_edges;
  apb_access(write, addr, wdata, 4'hF, rdata, err);
  span = access_edges - edges_at_start;
  check_eq($sformatf("%s of %h error", write ? "write" : "read", addr), err, 0);
endtask

task automatic expect_span(string what, int span, int reference, int extra);
  checks++;
  if (span != reference + extra)
    fail($sformatf("%s: access phase %0d clk cycles, expected %0d (ordinary register %0d + %0d)",
                   what, span, reference + extra, reference, extra));
endtask

task automatic test_zone_time();
  pclk_mode_t modes[3] = '{PCLK_SAME, PCLK_INVERTED, PCLK_HALF};
  zone_case_t cases[$] = '{
      '{0, STEP_LOW, 1, 1},
      '{63, STEP_HIGH, 1, 15},
      '{17, 6000000, 1, 7},
      '{41, STEP_LOW - 1, 1, 3},
      '{42, STEP_HIGH + 1, 1, 3},
      '{30, 24'hFF_FFFF, 1, 3},
      '{33, 5000000, 0, 3},
      '{50, 5000000, 1, 0}
  };
  logic [31:0] data;
  logic [31:0] value;
  logic [255:0] entry;
  logic [63:0] valid_bits;
  int reg_span;
  int span;
  int write_spans[$];
  int read_spans[$];

  foreach (modes[m]) begin
    string mode;
    mode = modes[m].name();
    write_spans.delete();
    read_spans.delete();

    // The switch can leave a runt pclk pulse, so the first access is not timed
    pclk_from_clk(modes[m]);
    reg_read(KKP_R_ID, data);

    // Ordinary registers
    value = rand_word();
    timed_access(1, KKP_R_SKEW, value, data, reg_span);
    check_eq("cfg_skew after a timed write", cfg_word[6], value);
    timed_access(0, KKP_R_SKEW, 0, data, span);
    check_eq("SKEW read-back", data, value);
    expect_span({mode, " SKEW read"}, span, reg_span, 0);
    timed_access(1, KKP_R_ZONE_W0 + 12'hC, 32'h0123_4567, data, span);
    expect_span({mode, " ZONE_W3 write"}, span, reg_span, 0);
    timed_access(0, KKP_R_ZONE_CMD, 0, data, span);
    expect_span({mode, " ZONE_CMD read"}, span, reg_span, 0);
    $display("%s: ordinary register access phase %0d clk cycles", mode, reg_span);

    foreach (cases[i]) begin
      int index;
      bit legal;
      index = (cases[i].entry + 11 * m) % 64;
      entry = make_entry(cases[i].valid, cases[i].step, cases[i].budget, 200 + i);
      legal = cases[i].valid && cases[i].step >= STEP_LOW && cases[i].step <= STEP_HIGH &&
          cases[i].budget != 0;

      // Write, then spoil the staging registers
      for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), entry[w*32+:32]);
      timed_access(1, KKP_R_ZONE_CMD, 32'(index), data, span);
      write_spans.push_back(span);
      expect_span($sformatf("%s entry %0d step %0d ZONE_CMD write", mode, index,
                            cases[i].step), span, reg_span, ZONE_WRITE_CYCLES - REG_CYCLES);
      zone_words[index] = entry;
      zone_known[index] = 1;
      zone_valid[index] = legal;
      for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), ~entry[w*32+:32]);

      // Read back
      timed_access(1, KKP_R_ZONE_CMD, 32'h100 | 32'(index), data, span);
      read_spans.push_back(span);
      expect_span($sformatf("%s entry %0d step %0d ZONE_CMD read back", mode, index,
                            cases[i].step), span, reg_span, ZONE_READ_CYCLES - REG_CYCLES);
      for (int w = 0; w < 8; w++) begin
        value = entry[w*32+:32];
        if (w == 0) value[31] = legal;
        reg_expect(KKP_R_ZONE_W0 + 12'(4 * w), value, $sformatf("entry %0d word %0d", index, w));
      end
    end

    $display("%s: ZONE_CMD write %0d to %0d clk cycles (expected %0d), read back %0d to %0d (expected %0d)",
             mode, write_spans.min()[0], write_spans.max()[0],
             reg_span + ZONE_WRITE_CYCLES - REG_CYCLES, read_spans.min()[0], read_spans.max()[0],
             reg_span + ZONE_READ_CYCLES - REG_CYCLES);

    reg_read(KKP_R_ZONE_VLD0, valid_bits[31:0]);
    reg_read(KKP_R_ZONE_VLD1, valid_bits[63:32]);
    foreach (cases[i]) begin
      int index;
      index = (cases[i].entry + 11 * m) % 64;
      check_eq($sformatf("entry %0d valid", index), valid_bits[index], zone_valid[index]);
    end
  end

  release pclk;
  repeat (40) @(posedge clk);
  reg_expect(KKP_R_SKEW, cfg_word[6], "SKEW with free-running pclk");
endtask

// -----------------------------------------------------------------------------
// Zone-table writes against a clk reset and a dispatch
// -----------------------------------------------------------------------------
// Clock periods of this testbench, which meet in phase every 60 time units
localparam int CLK_PERIOD = 6;
localparam int PCLK_PERIOD = 20;
localparam int PHASE_PERIOD = 60;
localparam int PHASE_PCLK = 10;

// Resets and samples fall 2 time units after a clk edge, where no pclk edge
// falls, so that a reset never shares a time step with the edge of pready.
localparam int RESET_DELAY = 2;

// Port default after a clk reset: step 8,388,608, budget 1, ratio 2^23
localparam logic [255:0] ZONE_DEFAULT = {224'd0, 8'h01, 24'd8388608};
localparam logic [23:0] RATIO_DEFAULT = 24'h80_0000;

logic [255:0] held_zone;
logic [ 23:0] held_ratio;
bit           hold_zone = 0;

always @(posedge clk) begin
  if (hold_zone && rst_n && (ctl_zone !== held_zone || ctl_ratio !== held_ratio))
    fail("ctl_zone or ctl_ratio changed while its command was active");
end

// Start every timed access at one phase of clk against pclk, so that an
// offset in clk cycles names the same cycle of the access in every run.
task automatic align_clocks();
  do @(posedge pclk); while (($time - PHASE_PCLK) % PHASE_PERIOD != 0);
endtask

// clk cycles after the setup edge in which the access is still pending
task automatic measure_access(input logic [11:0] addr, input logic [31:0] value,
                              output int pending_cycles);
  logic [31:0] data;
  bit err;
  bit done;
  done = 0;
  pending_cycles = 0;
  align_clocks();
  fork
    begin
      apb_access(1, addr, value, 4'hF, data, err);
      done = 1;
    end
    begin
      @(posedge pclk);
      forever begin
        @(posedge clk);
        #RESET_DELAY;
        if (done || !psel || pready) break;
        pending_cycles++;
      end
    end
  join
  check_eq($sformatf("timed write of %h PSLVERR", addr), err, 0);
endtask

function automatic bit within_crossing(int cycles, int expected);
  int error;
  error = (cycles - expected) * CLK_PERIOD;
  return error <= PCLK_PERIOD + CLK_PERIOD && error >= -(PCLK_PERIOD + CLK_PERIOD);
endfunction

task automatic clk_reset_pulse();
  rst_n = 0;
  model_reset_clk();
  repeat (4) @(posedge clk);
  #1;
  rst_n = 1;
endtask

// The clk side takes accesses again 3 clk plus 6 pclk cycles after the release
task automatic wait_clk_ready();
  repeat (4) @(posedge clk);
  repeat (7) @(posedge pclk);
endtask

task automatic zone_read_back(int index, output logic [255:0] entry);
  logic [31:0] word;
  reg_write(KKP_R_ZONE_CMD, 32'h100 | index);
  for (int w = 0; w < 8; w++) begin
    reg_read(KKP_R_ZONE_W0 + 12'(4 * w), word);
    entry[w*32+:32] = word;
  end
endtask

function automatic logic [255:0] as_read_back(logic [255:0] entry, bit valid);
  logic [255:0] shown;
  shown = entry;
  shown[KKP_Z_VALID] = valid;
  return shown;
endfunction

task automatic expect_zone_port(logic [255:0] entry, string what);
  for (int q = 0; q < 4; q++)
    check_eq($sformatf("%s ctl_zone word %0d", what, q), ctl_zone[q*64+:64], entry[q*64+:64]);
  check_eq({what, " ctl_ratio"}, ctl_ratio, zone_ratio(entry[23:0]));
endtask

task automatic test_zone_rst();
  logic [31:0] data;
  logic [255:0] old_entry;
  logic [255:0] new_entry;
  logic [255:0] last_entry;
  logic [255:0] shown;
  int plain_cycles;
  int write_cycles;
  int read_cycles;
  int span;
  int setup_cycle;
  int ready_cycle;
  int kept_old;
  int kept_new;
  int steps[$];
  bit err;
  bit pending;

  // Access times against a plain register
  measure_access(KKP_R_SNR_THR, 32'h0000_0042, plain_cycles);
  old_entry = make_entry(1, 6000000, 5, 1);
  for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), old_entry[w*32+:32]);
  measure_access(KKP_R_ZONE_CMD, 32'd2, write_cycles);
  zone_words[2] = old_entry;
  zone_known[2] = 1;
  zone_valid[2] = 1;
  measure_access(KKP_R_ZONE_CMD, 32'h102, read_cycles);
  $display("pending clk cycles: register %0d, zone write %0d, zone read-back %0d", plain_cycles,
           write_cycles, read_cycles);

  // 26 and 2 clk cycles more than a plain register, within one pclk and one
  // clk period of crossing jitter
  check_eq("zone write time", within_crossing(write_cycles - plain_cycles, 26), 1);
  check_eq("zone read-back time", within_crossing(read_cycles - plain_cycles, 2), 1);
  span = write_cycles;
  check_eq("zone write spans its 28 clk-side cycles", span >= 28, 1);

  steps = '{KKP_STEP_MIN, KKP_STEP_MAX, KKP_STEP_MAX - 1, 6990507};
  kept_old = 0;
  kept_new = 0;
  for (int offset = 1; offset <= span; offset++) begin
    int zone;
    int step;
    zone = (5 + 7 * offset) % 64;
    step = (offset <= steps.size()) ? steps[offset-1] : rand_range(KKP_STEP_MIN, KKP_STEP_MAX);
    old_entry = make_entry(1, rand_range(KKP_STEP_MIN, KKP_STEP_MAX), rand_range(1, 15), offset);
    new_entry = make_entry(1, rand_range(KKP_STEP_MIN, KKP_STEP_MAX), rand_range(1, 15), offset);
    last_entry = make_entry(1, step, rand_range(1, 15), offset + 1000);
    zone_write(zone, old_entry);
    for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), new_entry[w*32+:32]);

    // Reset asserted offset clk cycles after the setup edge
    align_clocks();
    pending = 0;
    fork
      apb_access(1, KKP_R_ZONE_CMD, 32'(zone), 4'hF, data, err);
      begin
        @(posedge pclk);
        setup_cycle = cycle;
        repeat (offset) @(posedge clk);
        #RESET_DELAY;
        pending = psel && !pready;
        clk_reset_pulse();
      end
      begin
        wait (psel && penable && pready);
        ready_cycle = cycle;
      end
    join
    if (!pending) fail($sformatf("reset in cycle %0d fell after the zone write completed", offset));
    check_eq($sformatf("zone write with a reset in cycle %0d PSLVERR", offset), err, 1);
    wait_clk_ready();

    // Every entry not valid, the entry itself old or new but whole
    check_zone_valid_regs();
    zone_read_back(zone, shown);
    checks++;
    if (shown === as_read_back(old_entry, 0)) kept_old++;
    else if (shown === as_read_back(new_entry, 0)) kept_new++;
    else fail($sformatf("entry %0d after a reset in cycle %0d: %h", zone, offset, shown));
    $display("reset in cycle %0d: pready in cycle %0d, PSLVERR %0b, entry kept %s", offset,
             ready_cycle - setup_cycle, err, shown === as_read_back(new_entry, 0) ? "new" : "old");

    // A new value, its read-back and a read dispatched on it
    zone_write(zone, last_entry);
    check_zone_valid_regs();
    zone_read_back(zone, shown);
    for (int w = 0; w < 8; w++)
      check_eq($sformatf("entry %0d word %0d after the reset", zone, w), shown[w*32+:32],
               last_entry[w*32+:32]);
    check_eq("step read back", shown[23:0], step);
    send_rw(0, zone, 1, 0, 0, 0, 48'h7_0000 + offset);
    wait_words_taken();
    run_all_fragments();
    wait_quiet();
    expect_zone_port(last_entry, $sformatf("reset in cycle %0d", offset));
    check_eq("ctl_ratio against the step", ctl_ratio, 24'((64'd1 << 46) / step));
  end
  $display("resets in %0d cycles of a zone write: entry kept old %0d, new %0d", span, kept_old,
           kept_new);
  check_error_counters();
endtask

task automatic test_zone_race();
  localparam int ZONE = 21;
  localparam int OTHER = 22;
  logic [255:0] old_entry;
  logic [255:0] new_entry;
  logic [255:0] seen_entry;
  logic [ 23:0] seen_ratio;
  logic [ 31:0] data;
  int setup_cycle;
  int ready_cycle;
  int fall_cycle;
  int offset;
  int last_old;
  int first_new;
  int old_count;
  int new_count;
  bit err;
  bit is_old;
  bit is_new;

  zone_write(OTHER, make_entry(1, 7500000, 3, 2200));

  // A read at another step waits 32 cycles after the previous gate
  gap_min = 40;
  gap_max = 40;
  last_old = -1000;
  first_new = 1000;
  old_count = 0;
  new_count = 0;

  for (int length = 3; length < 120; length++) begin
    old_entry = make_entry(1, rand_range(KKP_STEP_MIN, KKP_STEP_MAX), rand_range(1, 7), length);
    new_entry = make_entry(1, rand_range(KKP_STEP_MIN, KKP_STEP_MAX), rand_range(8, 15), length);
    if (new_entry[23:0] == old_entry[23:0]) new_entry[23:0] = old_entry[23:0] ^ 24'h1;
    zone_write(ZONE, old_entry);
    for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), new_entry[w*32+:32]);
    send_rw(0, OTHER, 1, 0, 0, 0, 48'h8_0000 + 2 * length);
    send_rw(0, ZONE, 1, 0, 0, 0, 48'h8_0001 + 2 * length);
    wait_words_taken();

    // The first read's gate falls length + 1 clk cycles after the aligned
    // edge, and the zone write starts three pclk cycles after it
    align_clocks();
    fork
      begin
        repeat (2) @(posedge pclk);
        apb_access(1, KKP_R_ZONE_CMD, ZONE, 4'hF, data, err);
        zone_words[ZONE] = new_entry;
        zone_valid[ZONE] = 1;
      end
      gate_fragment(0, length);
      begin
        wait (psel);
        setup_cycle = cycle;
        wait (psel && penable && pready);
        ready_cycle = cycle;
      end
      begin
        wait (rd_gate);
        wait (!rd_gate);
        fall_cycle = cycle;
        // Dispatch is done before a gate four low cycles later may be passed
        repeat (5) @(posedge clk);
        #1;
        held_zone  = ctl_zone;
        held_ratio = ctl_ratio;
        hold_zone  = 1;
      end
    join
    check_eq("zone write during a dispatch PSLVERR", err, 0);

    // Old or new pair, never mixed
    seen_entry = held_zone;
    seen_ratio = held_ratio;
    is_old = seen_entry === old_entry && seen_ratio === zone_ratio(old_entry[23:0]);
    is_new = seen_entry === new_entry && seen_ratio === zone_ratio(new_entry[23:0]);
    offset = fall_cycle - setup_cycle;
    checks++;
    if (!is_old && !is_new)
      fail($sformatf("gate fall at %0d: step %0d with ratio %h, old step %0d, new step %0d",
                     offset, seen_entry[23:0], seen_ratio, old_entry[23:0], new_entry[23:0]));

    // Dispatch first in a shared cycle, so the new pair only once the write
    // can have completed, and for good once it was seen
    checks++;
    if (is_new && offset <= 0) fail($sformatf("new entry for a gate fall at %0d", offset));
    checks++;
    if (is_old && fall_cycle > ready_cycle)
      fail($sformatf("old entry for a gate fall %0d cycles after pready", fall_cycle - ready_cycle));
    checks++;
    if (is_old && new_count > 0)
      fail($sformatf("old entry at %0d after the new one at %0d", offset, first_new));
    if (is_old) begin
      old_count++;
      last_old = offset;
    end else if (is_new) begin
      new_count++;
      if (offset < first_new) first_new = offset;
    end

    // Run the queued read on the pair it took
    if (is_old || is_new) begin
      cmds[active].entry = seen_entry;
      model_ctl_zone = seen_entry;
    end
    gate_fragment(0, 5);
    wait_quiet();
    hold_zone = 0;
    if (fall_cycle > ready_cycle + 4) break;
  end
  gap_min = 6;
  gap_max = 20;

  $display("gate falls against the zone write: %0d old, last at %0d, %0d new, first at %0d",
           old_count, last_old, new_count, first_new);
  check_eq("old pair seen", old_count > 0, 1);
  check_eq("new pair seen", new_count > 0, 1);
  check_eq("sweep reaches past pready", fall_cycle > ready_cycle + 4, 1);
  // The clk side needs 28 cycles, and the dispatch follows the fall by at
  // most four
  check_eq("new pair no earlier than the write's clk-side time", first_new >= 24, 1);
  check_error_counters();
endtask

task automatic test_zone_rst_read();
  localparam int ZONE = 9;
  logic [255:0] first_entry;
  logic [255:0] second_entry;
  logic [255:0] shown;
  logic [ 31:0] data;

  first_entry  = make_entry(1, 5500000, 6, 901);
  second_entry = make_entry(1, 4600000, 11, 902);
  reg_write(KKP_R_IRQ_EN, 32'h1F);
  zone_write(ZONE, first_entry);
  send_rw(0, ZONE, 2, 0, 0, 0, 48'h9_0000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();
  expect_zone_port(first_entry, "before the reset");
  check_eq("ratio of step 5,500,000", ctl_ratio, 24'd12794317);

  // Reset of clk, and the port at its default
  @(posedge clk);
  #1;
  clk_reset_pulse();
  wait_clk_ready();
  for (int q = 0; q < 4; q++)
    check_eq($sformatf("default ctl_zone word %0d", q), ctl_zone[q*64+:64], ZONE_DEFAULT[q*64+:64]);
  check_eq("default ctl_ratio", ctl_ratio, RATIO_DEFAULT);
  check_zone_valid_regs();
  zone_read_back(ZONE, shown);
  for (int w = 0; w < 8; w++)
    check_eq($sformatf("kept entry word %0d", w), shown[w*32+:32],
             as_read_back(first_entry, 0) [w*32+:32]);

  // A read naming the entry is illegal and leaves the default
  send_rw(0, ZONE, 2, 0, 0, 0, 48'hA_0000);
  wait_words_taken();
  for (int k = 0; k < 2; k++) begin
    fork
      gate_fragment(0, 8);
      begin
        repeat (4) @(posedge clk);
        #1;
        for (int q = 0; q < 4; q++)
          check_eq($sformatf("ctl_zone word %0d in the illegal read", q), ctl_zone[q*64+:64],
                   ZONE_DEFAULT[q*64+:64]);
        check_eq("ctl_ratio in the illegal read", ctl_ratio, RATIO_DEFAULT);
      end
    join
  end
  wait_quiet();
  check_eq("ctl_ratio after the illegal read", ctl_ratio, RATIO_DEFAULT);
  reg_read(KKP_R_IRQ_STAT, data);
  check_eq("IRQ_STAT.CMD after the illegal read", data[1], 1);
  check_error_counters();

  // Written again, the entry is read with its own ratio
  zone_write(ZONE, second_entry);
  check_zone_valid_regs();
  send_rw(0, ZONE, 1, 0, 0, 0, 48'hB_0000);
  wait_words_taken();
  run_all_fragments();
  wait_quiet();
  expect_zone_port(second_entry, "after the entry is written again");
  check_eq("ratio of step 4,600,000", ctl_ratio, 24'd15297553);
  check_error_counters();
endtask
