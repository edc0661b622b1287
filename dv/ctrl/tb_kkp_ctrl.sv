// ============================================================================
// tb_kkp_ctrl.sv : control unit testbench with read and write path models
// ============================================================================

module tb_kkp_ctrl;

  `include "kkp_defs.vh"
  `include "kkp_regs.vh"

  localparam int QDEPTH = 8;
  localparam int SQDEPTH = 4;
  localparam logic [255:0] ZONE_IDLE = {224'd0, 4'd0, 4'd1, KKP_STEP_MAX};

  // ===========================================================================
  // Clocks, resets and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;

  always #3 clk = ~clk;
  always #10 pclk = ~pclk;

  logic [ 11:0] paddr = '0;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 31:0] pwdata = '0;
  logic [  3:0] pstrb = '0;
  logic [  2:0] pprot = '0;
  wire  [ 31:0] prdata;
  wire          pready;
  wire          pslverr;

  logic         s_cmd_tvalid = 1'b0;
  wire          s_cmd_tready;
  logic [ 63:0] s_cmd_tdata = '0;
  wire          m_stat_tvalid;
  logic         m_stat_tready = 1'b0;
  wire  [ 63:0] m_stat_tdata;
  wire  [  7:0] m_stat_tuser;
  logic         rd_gate = 1'b0;
  logic         wr_gate = 1'b0;
  logic         servo_gate = 1'b0;
  wire          irq;
  wire          ctl_rd_gate;
  wire          ctl_rd_cmd_first;
  wire  [255:0] ctl_zone;
  wire  [ 23:0] ctl_ratio;
  wire          ctl_fd_vld;
  logic         ctl_fd_rdy = 1'b0;
  wire  [ 79:0] ctl_fd_data;
  logic         sb_stat_vld = 1'b0;
  wire          sb_stat_rdy;
  logic [ 63:0] sb_stat_data = '0;
  logic [  7:0] sb_stat_user = '0;
  wire          av_clr;
  logic [  3:0] av_reads = '0;
  logic [ 47:0] av_lba = '0;
  logic         av_clr_pend = 1'b0;
  wire          ctl_wr_gate;
  wire          ctl_wr_cmd_first;
  wire          ctl_wd_vld;
  logic         ctl_wd_rdy = 1'b0;
  wire  [ 63:0] ctl_wd_data;
  logic         wr_stat_vld = 1'b0;
  wire          wr_stat_rdy;
  logic [ 63:0] wr_stat_data = '0;
  wire          ctl_sv_gate;
  wire          ctl_sv_cmd_vld;
  logic         ctl_sv_cmd_rdy = 1'b1;
  wire  [ 15:0] ctl_sv_cmd_wedge;
  logic         eq_mse_vld = 1'b0;
  logic [ 15:0] eq_mse = '0;
  wire  [ 31:0] cfg_word              [17];
  wire          cfg_np_wr;
  wire  [ 31:0] cfg_np_idx;
  wire  [ 31:0] cfg_np_data;

  kkp_ctrl #(
      .READERS(2),
      .LANES  (8),
      .SLOTS  (4),
      .QDEPTH (QDEPTH),
      .SQDEPTH(SQDEPTH)
  ) u_dut (
      .clk             (clk),
      .arst_n          (rst_n),
      .rst_n           (rst_n),
      .pclk            (pclk),
      .presetn         (presetn),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .s_cmd_tvalid    (s_cmd_tvalid),
      .s_cmd_tready    (s_cmd_tready),
      .s_cmd_tdata     (s_cmd_tdata),
      .m_stat_tvalid   (m_stat_tvalid),
      .m_stat_tready   (m_stat_tready),
      .m_stat_tdata    (m_stat_tdata),
      .m_stat_tuser    (m_stat_tuser),
      .rd_gate         (rd_gate),
      .wr_gate         (wr_gate),
      .servo_gate      (servo_gate),
      .irq             (irq),
      .ctl_rd_gate     (ctl_rd_gate),
      .ctl_rd_cmd_first(ctl_rd_cmd_first),
      .ctl_zone        (ctl_zone),
      .ctl_ratio       (ctl_ratio),
      .ctl_fd_vld      (ctl_fd_vld),
      .ctl_fd_rdy      (ctl_fd_rdy),
      .ctl_fd_data     (ctl_fd_data),
      .sb_stat_vld     (sb_stat_vld),
      .sb_stat_rdy     (sb_stat_rdy),
      .sb_stat_data    (sb_stat_data),
      .sb_stat_user    (sb_stat_user),
      .av_clr          (av_clr),
      .av_reads        (av_reads),
      .av_lba          (av_lba),
      .av_clr_pend     (av_clr_pend),
      .ctl_wr_gate     (ctl_wr_gate),
      .ctl_wr_cmd_first(ctl_wr_cmd_first),
      .ctl_wd_vld      (ctl_wd_vld),
      .ctl_wd_rdy      (ctl_wd_rdy),
      .ctl_wd_data     (ctl_wd_data),
      .wr_stat_vld     (wr_stat_vld),
      .wr_stat_rdy     (wr_stat_rdy),
      .wr_stat_data    (wr_stat_data),
      .ctl_sv_gate     (ctl_sv_gate),
      .ctl_sv_cmd_vld  (ctl_sv_cmd_vld),
      .ctl_sv_cmd_rdy  (ctl_sv_cmd_rdy),
      .ctl_sv_cmd_wedge(ctl_sv_cmd_wedge),
      .eq_mse_vld      (eq_mse_vld),
      .eq_mse          (eq_mse),
      .cfg_ta_thr      (cfg_word[0]),
      .cfg_ta_guard    (cfg_word[1]),
      .cfg_sm_cfg      (cfg_word[2]),
      .cfg_sm_win      (cfg_word[3]),
      .cfg_loop_gain   (cfg_word[4]),
      .cfg_lms_gain    (cfg_word[5]),
      .cfg_skew        (cfg_word[6]),
      .cfg_dec_cfg     (cfg_word[7]),
      .cfg_fe_cfg      (cfg_word[8]),
      .cfg_pcomp       (cfg_word[9]),
      .cfg_np_wr       (cfg_np_wr),
      .cfg_np_idx      (cfg_np_idx),
      .cfg_np_data     (cfg_np_data),
      .cfg_sv_sam      (cfg_word[10]),
      .cfg_sv_win      (cfg_word[11]),
      .cfg_sv_fmt      (cfg_word[12]),
      .cfg_sv_burst    (cfg_word[13]),
      .cfg_sv_rro      (cfg_word[14]),
      .cfg_sv_rwin     (cfg_word[15]),
      .cfg_sv_rmark    (cfg_word[16])
  );

  localparam logic [11:0] CFG_ADDR[17] = '{
      KKP_R_TA_THR,
      KKP_R_TA_GUARD,
      KKP_R_SM_CFG,
      KKP_R_SM_WIN,
      KKP_R_LOOP_GAIN,
      KKP_R_LMS_GAIN,
      KKP_R_SKEW,
      KKP_R_DEC_CFG,
      KKP_R_FE_CFG,
      KKP_R_PCOMP,
      KKP_R_SV_SAM,
      KKP_R_SV_WIN,
      KKP_R_SV_FMT,
      KKP_R_SV_BURST,
      KKP_R_SV_RRO,
      KKP_R_SV_RWIN,
      KKP_R_SV_RMARK
  };

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  // One generator for every process, seeded by +seed, so that a seed changes
  // the whole run in any simulator.
  logic [31:0] rng_state = 32'h1234_5678;

  function automatic logic [31:0] rand_word();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand_word() % (high - low + 1));
  endfunction

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int errors = 0;
  int checks = 0;
  string test_name;

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  function automatic void check_eq(string what, longint got, longint expected);
    checks++;
    if (got != expected) fail($sformatf("%s: got %0h expected %0h", what, got, expected));
  endfunction

  // ===========================================================================
  // Reference model: zone table
  // ===========================================================================
  logic [255:0] zone_words                 [64];
  bit           zone_known                 [64];
  bit           zone_valid                 [64];
  logic [255:0] model_ctl_zone = ZONE_IDLE;

  // Ratio the control unit keeps with a legal entry, floor(2^46 / step)
  function automatic logic [23:0] zone_ratio(logic [23:0] step);
    return 24'((longint'(1) << 46) / longint'(step));
  endfunction

  function automatic bit entry_legal(logic [255:0] entry);
    return entry[KKP_Z_VALID] && entry[23:0] >= KKP_STEP_MIN && entry[23:0] <= KKP_STEP_MAX &&
        entry[27:24] != 0;
  endfunction

  function automatic logic [255:0] make_entry(bit valid, int step, int budget, int seed);
    logic [255:0] entry;
    entry = {
      rand_word() ^ 32'(seed), rand_word(), rand_word(), rand_word(), rand_word(), rand_word(), rand_word(), 32'd0
    };
    entry[23:0] = step[23:0];
    entry[27:24] = budget[3:0];
    entry[28] = seed[0];
    entry[30:29] = 2'b00;
    entry[31] = valid;
    return entry;
  endfunction

  // ===========================================================================
  // Reference model: commands
  // ===========================================================================
  typedef struct {
    bit           write;
    int           zone;
    int           count;
    bit           split;
    int           ssect;
    int           sbytes;
    longint       lba;
    bit           keep;
    bit           avg;
    bit           illegal;
    logic [255:0] entry;
    bit           budget_known;
    int           sector;
    bit           second;
    bit           first;
    bit           done;
  } cmd_t;

  cmd_t cmds[$];
  int active = -1;
  int next_dispatch = 0;
  bit aborted_sector[longint];
  int model_outstanding = 0;
  int model_servo_pending = 0;
  int stat_cmd = 0;
  int stat_sector = 0;
  logic [15:0] servo_expect[$];
  logic [79:0] fd_expect[$];
  logic [63:0] wd_expect[$];
  bit fd_budget_known[$];
  bit wd_budget_known[$];
  int gate_err_rw = 0;
  int gate_err_servo = 0;
  int cmd_err = 0;
  int opcode_err = 0;
  int aborted_count = 0;
  int timeout_count = 0;
  int stat_ok = 0;
  int stat_fail = 0;
  int stat_hist[16];
  int read_statuses = 0;
  int write_statuses = 0;
  int descriptors = 0;
  int wevents = 0;
  int keep_descriptors = 0;
  int avg_descriptors = 0;
  int user_statuses = 0;
  int model_wevents = 0;

  function automatic int split_target(cmd_t c);
    return (c.ssect < c.count) ? c.ssect : c.count - 1;
  endfunction

  // keep and avg are fields of a read only, and limit it to one sector
  function automatic bit cmd_illegal(cmd_t c);
    return !zone_valid[c.zone] || c.count == 0 || c.count > 256 ||
        (c.split && (c.ssect >= c.count || c.sbytes < 256 || c.sbytes > 4352)) ||
        (!c.write && (c.keep || c.avg) && c.count != 1);
  endfunction

  // A command becomes active when the previous one has ended
  function automatic void model_dispatch();
    if (active < 0 && next_dispatch < cmds.size()) begin
      active = next_dispatch;
      next_dispatch++;
      cmds[active].illegal = cmd_illegal(cmds[active]);
      cmds[active].entry = zone_words[cmds[active].zone];
      cmds[active].budget_known = zone_known[cmds[active].zone];
      if (cmds[active].illegal) cmd_err++;
      if (zone_valid[cmds[active].zone]) model_ctl_zone = zone_words[cmds[active].zone];
      if (cmds[active].count == 0) begin
        cmds[active].done = 1;
        active = -1;
        model_dispatch();
      end
    end
  endfunction

  function automatic logic [79:0] descriptor(cmd_t c, int k, bit second, bit split, bit nocap);
    logic [79:0] d;
    logic [47:0] lba;
    lba = 48'(c.lba + k);
    d = '0;
    d[31:0] = lba[31:0];
    d[79:64] = lba[47:32];
    d[56] = !c.write && c.keep;
    d[57] = !c.write && c.avg;
    d[44:32] = split ? c.sbytes[12:0] : 13'd0;
    d[45] = split;
    d[46] = second;
    d[47] = c.illegal && !nocap;
    d[48] = nocap;
    d[49] = c.illegal;
    d[50] = nocap;
    d[54:51] = c.entry[27:24];
    d[55] = c.first;
    return d;
  endfunction

  // Write event: the sector's full LBA and the wevent bit, nothing else
  function automatic logic [79:0] write_event(cmd_t c, int k);
    logic [79:0] d;
    logic [47:0] lba;
    lba = 48'(c.lba + k);
    d = '0;
    d[31:0] = lba[31:0];
    d[58] = 1'b1;
    d[79:64] = lba[47:32];
    return d;
  endfunction

  function automatic void push_expect(bit write, logic [79:0] d, bit budget_known);
    if (write) begin
      // The write port carries 64 bits, with no LBA bits 47:32
      if (d[58:56] != 0) $fatal(1, "write descriptor model with read fields");
      wd_expect.push_back(d[63:0]);
      wd_budget_known.push_back(budget_known);
    end else begin
      fd_expect.push_back(d);
      fd_budget_known.push_back(budget_known);
    end
  endfunction

  // Abort: every sector not yet started, of the active and queued commands
  // Only the commands before index upto are aborted, when it is given
  function automatic void model_abort(bit by_timeout, int upto = -1);
    int target;
    int last;
    last = (upto < 0) ? cmds.size() : upto;
    if (by_timeout) timeout_count++;
    if (active < 0) model_dispatch();
    while (active >= 0) begin
      target = split_target(cmds[active]);
      while (cmds[active].sector < cmds[active].count) begin
        if (cmds[active].second) begin
          push_expect(cmds[active].write, descriptor(cmds[active], cmds[active].sector, 1, 1, 1),
                      cmds[active].budget_known);
        end else begin
          push_expect(cmds[active].write, descriptor(cmds[active], cmds[active].sector, 0, 0, 1),
                      cmds[active].budget_known);
        end
        aborted_sector[longint'(active)*1024+cmds[active].sector] = 1;
        aborted_count++;
        cmds[active].first  = 0;
        cmds[active].second = 0;
        cmds[active].sector++;
      end
      cmds[active].done = 1;
      active = -1;
      if (next_dispatch < last) model_dispatch();
    end
  endfunction

  // Status the read and write path models give a sector
  function automatic logic [63:0] sector_status(bit write, logic [31:0] lba, bit illegal,
                                                bit aborted);
    logic [63:0] s;
    int h;
    bit ok;
    h = int'((lba * 32'h9E37_79B1) >> 7);
    ok = !illegal && !aborted && (h % 7 != 0);
    s = '0;
    s[63:60] = write ? KKP_ST_WRITE : KKP_ST_READ;
    s[59] = ok;
    s[48+KKP_F_ILLEGAL] = illegal;
    s[48+KKP_F_ABORTED] = aborted;
    s[48+KKP_F_FORCED] = !ok && !illegal && !aborted && !write;
    s[47:44] = (illegal || aborted || write) ? 4'd0 : 4'(1 + (h % 15));
    s[43:32] = ok ? 12'd0 : 12'(h);
    s[31:0] = lba;
    return s;
  endfunction

  // User field the read path model gives a sector, never zero, so that a
  // status merged with the wrong user field or with none is seen
  function automatic logic [7:0] sector_user(bit write, logic [31:0] lba);
    logic [31:0] h;
    if (write) return 8'd0;
    h = (lba ^ 32'h5A17_C3E9) * 32'h85EB_CA6B;
    return (h[31:24] == 8'd0) ? 8'h80 : h[31:24];
  endfunction

  // ===========================================================================
  // APB master
  // ===========================================================================
  bit apb_busy = 0;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int wait_cycles;
    apb_busy = 1;
    @(posedge pclk);
    #1;
    psel = 1;
    penable = 0;
    paddr = addr;
    pwrite = write;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    @(posedge pclk);
    #1;
    penable = 1;
    wait_cycles = 0;
    forever begin
      @(posedge pclk);
      if (pready || !presetn) break;
      wait_cycles++;
      if (wait_cycles > 5000) $fatal(1, "APB access to %h never completed", addr);
    end
    rdata = prdata;
    err   = pslverr;
    #1;
    psel = 0;
    penable = 0;
    apb_busy = 0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, 4'hF, unused, err);
    if (err) fail($sformatf("write to %h answered with PSLVERR", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_access(0, addr, 0, 4'h0, data, err);
    if (err) fail($sformatf("read of %h answered with PSLVERR", addr));
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    check_eq(what, data, expected);
  endtask

  task automatic zone_write(int index, logic [255:0] entry);
    for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), entry[w*32+:32]);
    reg_write(KKP_R_ZONE_CMD, 32'(index));
    zone_words[index] = entry;
    zone_known[index] = 1;
    zone_valid[index] = entry_legal(entry);
  endtask

  // ===========================================================================
  // Formatter: command words
  // ===========================================================================
  logic [63:0] word_q[$];
  bit second_word = 0;
  logic [63:0] first_word;
  bit after_reset = 0;

  function automatic logic [63:0] rw_word(bit write, int zone, int count, bit split, int ssect,
                                          int sbytes, bit keep = 0, bit avg = 0);
    logic [63:0] w;
    w = '0;
    w[63:60] = write ? KKP_OP_WRITE : KKP_OP_READ;
    w[59:54] = zone[5:0];
    w[53:45] = count[8:0];
    w[44] = split;
    w[43:36] = ssect[7:0];
    w[35:23] = sbytes[12:0];
    w[KKP_C_KEEP] = keep;
    w[KKP_C_AVG] = avg;
    return w;
  endfunction

  task automatic send_rw(bit write, int zone, int count, bit split, int ssect, int sbytes,
                         longint lba, bit keep = 0, bit avg = 0);
    word_q.push_back(rw_word(write, zone, count, split, ssect, sbytes, keep, avg));
    word_q.push_back({16'd0, lba[47:0]});
  endtask

  task automatic send_servo(int wedge);
    logic [63:0] w;
    w = '0;
    w[63:60] = KKP_OP_SERVO;
    w[59:44] = wedge[15:0];
    word_q.push_back(w);
  endtask

  task automatic wait_words_taken();
    int n;
    n = 0;
    while (word_q.size() != 0 || s_cmd_tvalid) begin
      @(posedge clk);
      n++;
      if (n > 200000)
        $fatal(1, "command words never taken: %0d left, %0d outstanding, %0d servo waiting",
               word_q.size(), model_outstanding, model_servo_pending);
    end
    repeat (8) @(posedge clk);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_reset <= 1'b1;
      second_word = 0;
    end else begin
      after_reset <= 1'b0;
      if (s_cmd_tvalid && s_cmd_tready) begin
        void'(word_q.pop_front());
        if (!second_word) begin
          if (s_cmd_tdata[63:60] == KKP_OP_READ || s_cmd_tdata[63:60] == KKP_OP_WRITE) begin
            second_word = 1;
            first_word  = s_cmd_tdata;
          end else if (s_cmd_tdata[63:60] == KKP_OP_SERVO) begin
            servo_expect.push_back(s_cmd_tdata[59:44]);
            model_servo_pending++;
          end else begin
            opcode_err++;
          end
        end else begin
          cmd_t c;
          second_word = 0;
          c.write = first_word[63:60] == KKP_OP_WRITE;
          c.zone = first_word[59:54];
          c.count = first_word[53:45];
          c.split = first_word[44];
          c.ssect = first_word[43:36];
          c.sbytes = first_word[35:23];
          c.lba = s_cmd_tdata[47:0];
          c.keep = first_word[KKP_C_KEEP];
          c.avg = first_word[KKP_C_AVG];
          c.illegal = 0;
          c.entry = '0;
          c.budget_known = 0;
          c.sector = 0;
          c.second = 0;
          c.first = 1;
          c.done = 0;
          cmds.push_back(c);
          model_outstanding++;
          if (active < 0) model_dispatch();
        end
      end else if (s_cmd_tvalid && !s_cmd_tready && !after_reset) begin
        // Within the limits the port never holds off
        if (second_word ? (model_outstanding < QDEPTH) : (model_servo_pending < SQDEPTH))
          fail($sformatf("s_cmd held off with %0d outstanding", model_outstanding));
      end
      // The head word stays on the port until it is taken
      s_cmd_tvalid <= (word_q.size() > 0);
      if (word_q.size() > 0) s_cmd_tdata <= word_q[0];
    end
  end

  // ===========================================================================
  // Formatter: gates
  // ===========================================================================
  int gap_min = 6;
  int gap_max = 20;

  task automatic gate_fragment(bit write, int length);
    bit expect_claim;
    bit expect_first;
    int target;
    int index;
    index = -1;
    expect_claim = 0;
    expect_first = 0;
    if (active < 0) model_dispatch();
    if (active >= 0 && cmds[active].write == write && cmds[active].sector < cmds[active].count) begin
      int k;
      bit split;
      expect_claim = 1;
      index = active;
      expect_first = cmds[active].first;
      k = cmds[active].sector;
      target = split_target(cmds[active]);
      split = cmds[active].split && k == target;
      push_expect(write, descriptor(cmds[active], k, cmds[active].second, split, 0),
                  cmds[active].budget_known);
      if (write && !cmds[active].illegal && !cmds[active].second) begin
        push_expect(0, write_event(cmds[active], k), 1);
        model_wevents++;
      end
      cmds[active].first = 0;
      if (split && !cmds[active].second) begin
        cmds[active].second = 1;
      end else begin
        cmds[active].second = 0;
        cmds[active].sector++;
      end
    end else begin
      gate_err_rw++;
    end

    @(posedge clk);
    #1;
    if (write) wr_gate = 1;
    else rd_gate = 1;
    @(posedge clk);
    #1;
    // Registered one cycle behind the input gate
    checks++;
    if ((write ? ctl_wr_gate : ctl_rd_gate) !== expect_claim)
      fail($sformatf(
           "%s gate passed=%0b expected %0b",
           write ? "write" : "read",
           write ? ctl_wr_gate : ctl_rd_gate,
           expect_claim
           ));
    if (expect_claim && ((write ? ctl_wr_cmd_first : ctl_rd_cmd_first) !== expect_first))
      fail("cmd_first flag wrong");
    if (expect_claim) begin
      for (int q = 0; q < 4; q++)
      check_eq($sformatf("ctl_zone word %0d", q), ctl_zone[q*64+:64], model_ctl_zone[q*64+:64]);
      checks++;
      if (ctl_ratio !== zone_ratio(model_ctl_zone[23:0]))
        fail($sformatf("ctl_ratio %h, expected %h for step %0d", ctl_ratio,
                       zone_ratio(model_ctl_zone[23:0]), model_ctl_zone[23:0]));
    end
    repeat (length - 1) @(posedge clk);
    #1;
    if (write) wr_gate = 0;
    else rd_gate = 0;
    if (expect_claim && active == index && cmds[index].sector == cmds[index].count) begin
      cmds[index].done = 1;
      active = -1;
      model_dispatch();
    end
    repeat (rand_range(gap_min, gap_max)) @(posedge clk);
  endtask

  task automatic servo_wedge(int length);
    bit expect_take;
    expect_take = model_servo_pending > 0 && !ctl_sv_cmd_vld;
    if (!expect_take) gate_err_servo++;
    @(posedge clk);
    #1;
    servo_gate = 1;
    @(posedge clk);
    #1;
    checks++;
    if (ctl_sv_gate !== expect_take)
      fail($sformatf("servo gate passed=%0b expected %0b", ctl_sv_gate, expect_take));
    repeat (length - 1) @(posedge clk);
    #1;
    servo_gate = 0;
    repeat (rand_range(gap_min, gap_max)) @(posedge clk);
  endtask

  // Every fragment of every accepted command, in order
  task automatic run_all_fragments();
    int n;
    n = 0;
    forever begin
      if (active < 0) model_dispatch();
      if (active < 0) break;
      gate_fragment(cmds[active].write, rand_range(3, 12));
      n++;
      if (n > 100000) $fatal(1, "fragment loop");
    end
  endtask

  // ===========================================================================
  // Servo demodulator model
  // ===========================================================================
  logic sv_gate_seen = 1'b0;

  always @(posedge clk) begin
    sv_gate_seen <= ctl_sv_gate;
    if (rst_n && ctl_sv_cmd_vld && ctl_sv_cmd_rdy) begin
      if (servo_expect.size() == 0) fail("servo command with none expected");
      else check_eq("servo wedge", ctl_sv_cmd_wedge, servo_expect.pop_front());
      model_servo_pending--;
      if (!ctl_sv_gate || sv_gate_seen) fail("servo command not presented with its gate");
    end
  end

  // ===========================================================================
  // Read and write path models
  // ===========================================================================
  int fd_ready_pct = 70;
  int stat_ready_pct = 70;
  logic [63:0] rd_sector_q[$];
  logic [63:0] wr_sector_q[$];
  bit rd_hold_split = 0;
  bit wr_hold_split = 0;
  logic [63:0] rd_split_first;
  logic [63:0] wr_split_first;

  function automatic void take_descriptor(bit write, logic [79:0] d);
    logic [79:0] expected;
    bit known;
    descriptors++;
    if (write ? wd_expect.size() == 0 : fd_expect.size() == 0) begin
      fail($sformatf("%s descriptor %h with none expected", write ? "write" : "read", d));
      return;
    end
    expected = write ? {16'd0, wd_expect.pop_front()} : fd_expect.pop_front();
    known = write ? wd_budget_known.pop_front() : fd_budget_known.pop_front();
    // Budget of a zone entry never written since reset
    if (!known) expected[54:51] = d[54:51];
    check_eq(write ? "write descriptor" : "read descriptor low", d[63:0], expected[63:0]);
    check_eq(write ? "write descriptor high" : "read descriptor LBA high", d[79:64],
             expected[79:64]);
    if (!write && d[58]) wevents++;
    if (!write && d[56]) keep_descriptors++;
    if (!write && d[57]) avg_descriptors++;
  endfunction

  // Sector completes at its last descriptor; a status follows in order
  function automatic void sector_from(bit write, logic [79:0] d);
    bit hold;
    // A write event has no sector and no status on the read side
    if (!write && d[58]) return;
    hold = write ? wr_hold_split : rd_hold_split;
    if (d[45] && !d[46] && !d[48]) begin
      if (hold) fail("split sector started twice");
      if (write) begin
        wr_hold_split  = 1;
        wr_split_first = d;
      end else begin
        rd_hold_split  = 1;
        rd_split_first = d;
      end
      return;
    end
    if (d[46]) begin
      if (!hold) fail("second fragment without its first");
      if ((write ? wr_split_first[31:0] : rd_split_first[31:0]) != d[31:0])
        fail("second fragment of another sector");
      if (write) wr_hold_split = 0;
      else rd_hold_split = 0;
    end else if (hold) begin
      fail("split sector left without its second fragment");
    end
    if (write) wr_sector_q.push_back(sector_status(1, d[31:0], d[49], d[50]));
    else rd_sector_q.push_back(sector_status(0, d[31:0], d[49], d[50]));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_fd_rdy  <= 1'b0;
      ctl_wd_rdy  <= 1'b0;
      sb_stat_vld <= 1'b0;
      wr_stat_vld <= 1'b0;
      rd_sector_q.delete();
      wr_sector_q.delete();
      rd_hold_split = 0;
      wr_hold_split = 0;
    end else begin
      if (ctl_fd_vld && ctl_fd_rdy) begin
        take_descriptor(0, ctl_fd_data);
        sector_from(0, ctl_fd_data);
      end
      if (ctl_wd_vld && ctl_wd_rdy) begin
        take_descriptor(1, {16'd0, ctl_wd_data});
        sector_from(1, {16'd0, ctl_wd_data});
      end
      ctl_fd_rdy <= (rand_range(1, 100) <= fd_ready_pct);
      ctl_wd_rdy <= (rand_range(1, 100) <= fd_ready_pct);

      if (sb_stat_vld && sb_stat_rdy) void'(rd_sector_q.pop_front());
      if (wr_stat_vld && wr_stat_rdy) void'(wr_sector_q.pop_front());
      if (!(sb_stat_vld && !sb_stat_rdy)) begin
        sb_stat_vld <= (rd_sector_q.size() > 0) && (rand_range(1, 100) <= 60);
        if (rd_sector_q.size() > 0) begin
          sb_stat_data <= rd_sector_q[0];
          sb_stat_user <= sector_user(0, rd_sector_q[0][31:0]);
        end else begin
          sb_stat_user <= 8'(rand_word());
        end
      end
      if (!(wr_stat_vld && !wr_stat_rdy)) begin
        wr_stat_vld <= (wr_sector_q.size() > 0) && (rand_range(1, 100) <= 60);
        if (wr_sector_q.size() > 0) wr_stat_data <= wr_sector_q[0];
      end
    end
  end

  // ===========================================================================
  // Status scoreboard
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_stat_tready <= 1'b0;
    end else begin
      if (m_stat_tvalid && m_stat_tready) begin
        logic [63:0] expected;
        while (stat_cmd < cmds.size() && cmds[stat_cmd].count == 0 && cmds[stat_cmd].done) begin
          stat_cmd++;
          model_outstanding--;
        end
        if (stat_cmd >= cmds.size()) begin
          fail($sformatf("status %h with no sector expected", m_stat_tdata));
        end else begin
          expected = sector_status(
            cmds[stat_cmd].write,
            32'(cmds[stat_cmd].lba + stat_sector),
            cmds[stat_cmd].illegal,
            aborted_sector.exists(
              longint'(stat_cmd) * 1024 + stat_sector)
          );
          check_eq($sformatf("status of command %0d sector %0d", stat_cmd, stat_sector),
                   m_stat_tdata, expected);
          check_eq($sformatf("user field of command %0d sector %0d", stat_cmd, stat_sector),
                   m_stat_tuser, sector_user(cmds[stat_cmd].write, expected[31:0]));
          if (m_stat_tuser != 8'd0) user_statuses++;
          if (!cmds[stat_cmd].write) begin
            read_statuses++;
            if (expected[59]) stat_ok++;
            else stat_fail++;
            stat_hist[expected[47:44]]++;
          end else begin
            write_statuses++;
          end
          stat_sector++;
          if (stat_sector == cmds[stat_cmd].count) begin
            stat_sector = 0;
            stat_cmd++;
            model_outstanding--;
          end
        end
      end
      m_stat_tready <= (rand_range(1, 100) <= stat_ready_pct);
    end
  end

  // Count-zero commands leave the order without a status
  always @(posedge clk) begin
    if (rst_n && stat_cmd < cmds.size() && cmds[stat_cmd].count == 0 && cmds[stat_cmd].done &&
        stat_sector == 0) begin
      stat_cmd++;
      model_outstanding--;
    end
  end

  task automatic wait_quiet();
    int n;
    n = 0;
    while (stat_cmd < cmds.size() || fd_expect.size() != 0 || wd_expect.size() != 0) begin
      @(posedge clk);
      n++;
      if (n > 200000) begin
        fail($sformatf(
             "statuses missing: command %0d of %0d, sector %0d", stat_cmd, cmds.size(), stat_sector
             ));
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // ===========================================================================
  // Register checks shared by the tests
  // ===========================================================================
  task automatic check_error_counters();
    reg_expect(KKP_R_ERR_GATE, {16'(gate_err_servo), 16'(gate_err_rw)}, "ERR_GATE");
    reg_expect(KKP_R_ERR_CMD, {16'(opcode_err), 16'(cmd_err)}, "ERR_CMD");
    reg_expect(KKP_R_ERR_ABORT, {16'(timeout_count), 16'(aborted_count)}, "ERR_ABORT");
  endtask

  function automatic logic [15:0] snr_margin(logic [15:0] mse, logic [15:0] thr);
    int lead;
    int frac;
    int log2_q4;
    int db_q4;
    int margin;
    lead = 0;
    for (int b = 15; b >= 1; b--) begin
      if (mse[b]) begin
        lead = b;
        break;
      end
    end
    frac = (lead >= 4) ? (mse >> (lead - 4)) & 15 : (mse << (4 - lead)) & 15;
    log2_q4 = 16 * lead + frac;
    db_q4 = 3 * log2_q4 + log2_q4 / 64;
    margin = int'($signed(thr)) - db_q4;
    if (margin < -32768) margin = -32768;
    return 16'(margin);
  endfunction

  task automatic check_statistics(logic [15:0] thr, logic [15:0] mse_values[$]);
    logic [15:0] last;
    logic signed [15:0] minimum;
    reg_write(KKP_R_STAT_SNAP, 0);
    reg_expect(KKP_R_STAT_OK, stat_ok, "STAT_OK");
    reg_expect(KKP_R_STAT_FAIL, stat_fail, "STAT_FAIL");
    for (int b = 0; b < 16; b++)
      reg_expect(KKP_R_STAT_HIST + 12'(4 * b), stat_hist[b], $sformatf("STAT_HIST[%0d]", b));
    last = 0;
    minimum = 16'sh7FFF;
    foreach (mse_values[i]) begin
      last = snr_margin(mse_values[i], thr);
      if ($signed(last) < minimum) minimum = $signed(last);
    end
    reg_expect(KKP_R_STAT_SNR, {minimum, last}, "STAT_SNR");
  endtask

  task automatic drive_mse(logic [15:0] value);
    @(posedge clk);
    #1;
    eq_mse_vld = 1;
    eq_mse = value;
    @(posedge clk);
    #1;
    eq_mse_vld = 0;
  endtask

  task automatic setup_zones();
    for (int z = 0; z < 8; z++) begin
      zone_write(z, make_entry(
                 1, rand_range(KKP_STEP_MIN, KKP_STEP_MAX), rand_range(1, 15), z + 100));
    end
    zone_write(63, make_entry(1, KKP_STEP_MIN, 15, 163));
    zone_write(40, make_entry(0, 6000000, 3, 140));
    zone_write(41, make_entry(1, KKP_STEP_MIN - 1, 3, 141));
    zone_write(42, make_entry(1, KKP_STEP_MAX + 1, 3, 142));
    zone_write(43, make_entry(1, 6000000, 0, 143));
  endtask

  `include "tb_kkp_ctrl_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h1234_5678 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 32'h1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cmd";
    foreach (zone_known[z]) begin
      zone_known[z] = 0;
      zone_valid[z] = 0;
      zone_words[z] = '0;
    end
    foreach (stat_hist[b]) stat_hist[b] = 0;
    #1;
    rst_n   = 0;
    presetn = 0;
    repeat (5) @(posedge pclk);
    #1;
    presetn = 1;
    rst_n   = 1;
    repeat (10) @(posedge pclk);

    case (test_name)
      "apb":           test_apb();
      "reset":         test_reset();
      "cmd":           test_cmd();
      "illegal":       test_illegal();
      "abort":         test_abort();
      "timeout_edge":  test_timeout_edge();
      "limit":         test_limit();
      "zone":          test_zone();
      "avg":           test_avg();
      "regs":          test_regs();
      "gates":         test_gates();
      "zone_time":     test_zone_time();
      "zone_rst":      test_zone_rst();
      "zone_race":     test_zone_race();
      "zone_rst_read": test_zone_rst_read();
      default:         fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d checks, %0d descriptors, %0d read and %0d write statuses, %0d errors",
             test_name, checks, descriptors, read_statuses, write_statuses, errors);
    $display("%s: %0d write events, %0d keep and %0d avg descriptors, %0d user fields",
             test_name, wevents, keep_descriptors, avg_descriptors, user_statuses);
    if (errors == 0 && checks >= 20) $display("TEST PASSED");
    else if (checks < 20) $error("too few checks");
    $finish;
  end

  initial begin
    #(200 * 1000000);
    $fatal(1, "watchdog");
  end

endmodule
