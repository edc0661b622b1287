// ============================================================================
// tb_kkp_top_take.svh : command-to-gate spacing after a step change
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // need_take is the number of reads that must keep their case's take field
  // exactly and come after a change of the zone step. need_take_load is the
  // number of those whose second command word is taken within LOAD_WINDOW
  // cycles of a completed ZONE_CMD write. zone_unchecked leaves out the
  // validity read after each zone write, which would delay the next command.
  localparam int LOAD_WINDOW = 16;

  int need_take;
  int need_take_load;
  bit zone_unchecked;

  initial begin
    if (!$value$plusargs("need_take=%d", need_take)) need_take = 0;
    if (!$value$plusargs("need_take_load=%d", need_take_load)) need_take_load = 0;
    zone_unchecked = $test$plusargs("zone_unchecked");
  end

  // ==========================================================================
  // Spacing asked for by the case
  // ==========================================================================
  // take=T of each read and write line of the episode, -1 where the line has
  // none, in command order
  int take_want [$];

  function automatic void take_line(input string line);
    int value;
    if (!(line.len() > 5 && (line.substr(0, 4) == "read " || line.substr(0, 5) == "write ")))
      return;
    value = -1;
    for (int i = 0; i + 5 < line.len(); i++)
      if (line.substr(i, i + 5) == " take=")
        if ($sscanf(line.substr(i + 6, line.len() - 1), "%d", value) != 1) value = -1;
    take_want.push_back(value);
  endfunction

  function automatic void take_episode_open();
    take_want.delete();
  endfunction

  // ==========================================================================
  // Spacing seen at the ports
  // ==========================================================================
  // Counted from the edge that takes a read or write command's second word
  // to the first edge that samples its gate high after a low sample. The
  // step before the command is that of the last legal read or write taken,
  // or the default entry's after a clk reset.
  localparam bit [23:0] DEFAULT_STEP = 24'd8388608;
  localparam int        STEP_GAP     = 32;

  bit        take_second;
  bit [63:0] take_first;
  bit [31:0] take_lba;
  bit        take_waiting;
  bit        take_read;
  longint    take_edge;
  int        take_expected;
  bit        take_changed;
  bit [23:0] take_step;
  bit [23:0] take_prev_step;
  bit [23:0] take_step_before;
  longint    take_last_fall;
  bit        take_rd_before;
  bit        take_wr_before;
  int        take_kept;
  int        take_reads;
  int        take_load_kept;
  longint    take_zone_done;    // clk cycle of the last completed ZONE_CMD write
  longint    take_since_load;
  int        take_spacing [$];  // per read sector in command order, -1 when not measured
  longint    take_pushed;       // read sectors taken into take_spacing
  longint    take_popped;
  longint    take_sector;       // first sector of the command waiting for its gate

  function automatic void take_command(input bit [31:0] lba);
    int want;
    want = take_want.size() != 0 ? take_want.pop_front() : -1;
    if (cmd_op(take_first) == 1 || want > 0) begin
      take_read        = cmd_op(take_first) == 1;
      take_waiting     = 1'b1;
      take_edge        = cycle;
      take_expected    = want;
      take_lba         = lba;
      take_step        = zone_table[take_first[59:54]][23:0];
      take_step_before = take_prev_step;
      take_changed     = take_step != take_prev_step;
      take_since_load  = cycle - take_zone_done;
      if (take_read && want > 0) take_reads++;
    end
    if (cmd_op(take_first) == 1) begin
      take_sector = take_pushed;
      for (int k = 0; k < cmd_count(take_first); k++) take_spacing.push_back(-1);
      take_pushed += cmd_count(take_first);
    end

    // An illegal command leaves the zone port as it was
    if (read_legal(take_first)) take_prev_step = zone_table[take_first[59:54]][23:0];
  endfunction

  initial take_zone_done = -1000;

  always @(posedge pclk)
    if (presetn === 1'b1 && psel === 1'b1 && penable === 1'b1 && pready === 1'b1 &&
        pwrite === 1'b1 && paddr == KKP_R_ZONE_CMD)
      take_zone_done = cycle;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      take_second    = 1'b0;
      take_waiting   = 1'b0;
      take_prev_step = DEFAULT_STEP;
      take_last_fall = -1000;
      take_rd_before = 1'b0;
      take_wr_before = 1'b0;
      take_spacing.delete();
      take_pushed = 0;
      take_popped = 0;
    end else begin
      bit gate;

      // First gate after the command
      gate = take_read ? rd_gate === 1'b1 : wr_gate === 1'b1;
      if (take_waiting && gate && !(take_read ? take_rd_before : take_wr_before)) begin
        longint spacing;
        longint after_fall;
        spacing      = cycle - take_edge;
        after_fall   = cycle - take_last_fall;
        take_waiting = 1'b0;
        if (take_read && take_sector >= take_popped && take_sector - take_popped < take_spacing.size())
          take_spacing[take_sector-take_popped] = int'(spacing);
        $display("[tb] %s LBA %0d: gate sampled high %0d cycles after the second command word (case %0d), step %0d after %0d, %0d cycles after the last gate fell, %0d after the last zone write",
                 take_read ? "read" : "write", take_lba, spacing, take_expected, take_step,
                 take_step_before, after_fall, take_since_load);
        if (take_expected > 0) begin
          if (spacing != take_expected)
            tb_fail($sformatf("LBA %0d: gate sampled high %0d cycles after the command, the case asks for %0d",
                              take_lba, spacing, take_expected));
          else if (spacing < 4)
            tb_fail($sformatf("LBA %0d: the case breaks the four-cycle rule", take_lba));
          else if (take_read && take_changed && after_fall < STEP_GAP)
            tb_fail($sformatf("LBA %0d: the gate rises %0d cycles after the last gate fell, the case breaks the rule of %0d after a step change",
                              take_lba, after_fall, STEP_GAP));
          else if (take_read && take_changed) begin
            take_kept++;
            if (take_since_load <= LOAD_WINDOW) take_load_kept++;
          end
        end
      end

      // Outcome of each read sector with its spacing
      if (m_stat_tvalid === 1'b1 && m_stat_tready === 1'b1 && m_stat_tdata[63:60] == 4'h1 &&
          take_spacing.size() != 0) begin
        int spacing;
        spacing = take_spacing.pop_front();
        take_popped++;
        if (spacing >= 0)
          $display("[tb] read taken %0d cycles before its gate: %s", spacing, stat_text(m_stat_tdata));
      end

      // Gate falls
      if (take_rd_before && rd_gate !== 1'b1) take_last_fall = cycle;
      if (take_wr_before && wr_gate !== 1'b1) take_last_fall = cycle;
      take_rd_before = rd_gate === 1'b1;
      take_wr_before = wr_gate === 1'b1;

      // Command words
      if (s_cmd_tvalid === 1'b1 && s_cmd_tready === 1'b1) begin
        if (!take_second) begin
          take_second = cmd_words(s_cmd_tdata) == 2;
          take_first  = s_cmd_tdata;
        end else begin
          take_second = 1'b0;
          take_command(s_cmd_tdata[31:0]);
        end
      end
    end
  end

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int take_cases_missed();
    int missed;
    missed = 0;
    if (need_take != 0) begin
      $display("[tb] case reached: %0d reads kept their spacing after a step change, %0d asked, the test needs %0d",
               take_kept, take_reads, need_take);
      if (take_kept < need_take) begin
        tb_fail($sformatf("%0d reads kept their spacing after a step change, the test needs %0d",
                          take_kept, need_take));
        missed++;
      end
    end
    if (need_take_load != 0) begin
      $display("[tb] case reached: %0d of them taken within %0d cycles of a zone write, the test needs %0d",
               take_load_kept, LOAD_WINDOW, need_take_load);
      if (take_load_kept < need_take_load) begin
        tb_fail($sformatf("%0d reads taken within %0d cycles of a zone write, the test needs %0d",
                          take_load_kept, LOAD_WINDOW, need_take_load));
        missed++;
      end
    end
    return missed;
  endfunction

  // ==========================================================================
  // Episodes after a clk reset
  // ==========================================================================
  // Each part of a case file after a "reset clk" line runs as an episode of
  // its own. The episode before it is closed whole, clk is reset with the
  // block idle, and the part starts with the register settings.
  function automatic int case_parts(input string path);
    int    fd;
    string line;
    int    parts;
    fd = $fopen(path, "r");
    if (fd == 0) return 1;
    parts = 1;
    while ($fgets(line, fd) > 0)
      if (trim(line) == "reset clk") parts++;
    $fclose(fd);
    return parts;
  endfunction

  task automatic episode_after_reset(input string path, input int part);
    episode_close(1'b0);
    $display("[tb] reset of clk between episodes at model cycle %0d", kkp_model_cycle(model));
    cov_reset.sample(0);
    @(posedge clk);
    #(CLK_HALF / 3);
    rst_n = 1'b0;
    cmd_q.delete();
    cmd_pushed = 0;
    cmd_sent   = 0;
    cmd_idle   = 0;
    sb         = null;
    foreach (zone_table[z]) zone_table[z] = '0;

    episode_open(path, 1'b1, part);
    repeat (rst_clk_len) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    adc_run = 1'b1;
    first_access_after_clk_reset();
    run_actions();
    episode_wait_done();
  endtask
