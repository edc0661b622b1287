// ============================================================================
// tb_kkp_top_stray.svh : stray gate rises meeting in one cycle
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  // A plan is a list of gate groups, each a set of letters (r for rd_gate, w
  // for wr_gate, s for servo_gate) with a repeat count, such as "rw:4/rws:2".
  // The gates of a group rise at one clk edge. stray_idle groups rise after
  // the last episode with no command outstanding, one every STRAY_SPACING
  // cycles. stray_on_rd groups rise with the gates of the episode's first
  // read fragments, one group a fragment, and stray_on_wr groups with those
  // of its first write fragments.
  // The testbench's own read-end times and write-fragment count see a stray
  // rd_gate or wr_gate as a fragment, so a case with played groups holds
  // reads only or writes only.
  localparam int STRAY_RD       = 0;
  localparam int STRAY_WR       = 1;
  localparam int STRAY_SV       = 2;
  localparam int STRAY_SPACING  = 40;
  localparam int STRAY_HOLD_MIN = 6;
  localparam int STRAY_HOLD_MAX = 15;

  bit [2:0] stray_idle_plan[$];
  bit [2:0] stray_rd_plan  [$];
  bit [2:0] stray_wr_plan  [$];
  bit       stray_check;
  int       stray_planned  [8];  // edges at which each gate set must rise together
  int       stray_seen     [8];  // the same, seen at the ports
  int       stray_left     [3];  // cycles each stray gate stays high
  bit [2:0] stray_request;
  int       stray_rw_count;      // stray rises of rd_gate and wr_gate raised so far
  int       stray_sv_count;      // stray rises of servo_gate
  kkp_rand  rnd_stray;

  function automatic void stray_parse(input string name, input string text, ref bit [2:0] plan[$],
                                      input bit [2:0] played);
    int       i;
    int       count;
    bit [2:0] group;
    i = 0;
    while (i < text.len()) begin
      group = 3'b000;
      while (i < text.len() && text[i] != ":" && text[i] != "/") begin
        case (text[i])
          "r":     group[STRAY_RD] = 1'b1;
          "w":     group[STRAY_WR] = 1'b1;
          "s":     group[STRAY_SV] = 1'b1;
          default: tb_fail($sformatf("+%s=%s: unknown gate '%s'", name, text, text.substr(i, i)));
        endcase
        i++;
      end
      count = 1;
      if (i < text.len() && text[i] == ":") begin
        i++;
        count = 0;
        while (i < text.len() && text[i] >= 8'h30 && text[i] <= 8'h39) begin
          count = 10 * count + int'(text[i]) - 48;
          i++;
        end
      end
      if (i < text.len() && text[i] == "/") i++;
      if (group == 3'b000 || (group & played) != 3'b000)
        tb_fail($sformatf("+%s=%s: a group needs gates other than the played one", name, text));
      repeat (count) begin
        plan.push_back(group);
        stray_planned[group|played]++;
      end
    end
  endfunction

  initial begin
    string text;
    rnd_stray = new(tb_seed * 11 + 5);
    if ($value$plusargs("stray_idle=%s", text)) stray_parse("stray_idle", text, stray_idle_plan, 3'b000);
    if ($value$plusargs("stray_on_rd=%s", text)) stray_parse("stray_on_rd", text, stray_rd_plan, 3'b001);
    if ($value$plusargs("stray_on_wr=%s", text)) stray_parse("stray_on_wr", text, stray_wr_plan, 3'b010);
    stray_check = stray_idle_plan.size() + stray_rd_plan.size() + stray_wr_plan.size() != 0;
  end

  // ==========================================================================
  // Driver
  // ==========================================================================
  // Called at every clk edge after the model's gates are assigned, so that a
  // group and a played gate rise at the same edge. played is set when the
  // model stepped at this edge.
  function automatic void stray_edge(input bit played);
    bit [2:0] group;
    bit       rd_rise;
    bit       wr_rise;
    rd_rise = played && (gate_word & GATE_RD) != 0 && rd_gate !== 1'b1;
    wr_rise = played && (gate_word & GATE_WR) != 0 && wr_gate !== 1'b1;
    group   = 3'b000;
    if (rd_rise && stray_rd_plan.size() != 0) begin
      group = stray_rd_plan.pop_front();
    end else if (wr_rise && stray_wr_plan.size() != 0) begin
      group = stray_wr_plan.pop_front();
    end else if (!rd_rise && !wr_rise && stray_request != 3'b000) begin
      group         = stray_request;
      stray_request = 3'b000;
    end

    // A servo command of the episode would take the gate. With no command
    // the status register is read before the groups.
    if (group[STRAY_SV] && (rd_rise || wr_rise) && servo_due != 0)
      tb_fail($sformatf("stray servo gate raised with %0d servo commands accepted", servo_due));
    for (int g = 0; g < 3; g++) begin
      if (group[g]) begin
        if (stray_left[g] != 0) tb_fail("stray gate raised while still high");
        stray_left[g] = STRAY_HOLD_MIN + rnd_stray.below(STRAY_HOLD_MAX - STRAY_HOLD_MIN + 1);
        if (g == STRAY_SV) stray_sv_count++;
        else stray_rw_count++;
      end
    end

    if (stray_left[STRAY_RD] != 0) rd_gate <= 1'b1;
    if (stray_left[STRAY_WR] != 0) wr_gate <= 1'b1;
    if (stray_left[STRAY_SV] != 0) servo_gate <= 1'b1;
    for (int g = 0; g < 3; g++) if (stray_left[g] != 0) stray_left[g]--;
  endfunction

  // ==========================================================================
  // Port monitor
  // ==========================================================================
  // Gate sets that the block samples rising at the same clk edge
  bit [2:0] stray_gates_was;

  always @(posedge clk) begin
    bit [2:0] gates_now;
    bit [2:0] rises;
    gates_now = {servo_gate === 1'b1, wr_gate === 1'b1, rd_gate === 1'b1};
    rises     = gates_now & ~stray_gates_was;
    if (rst_n === 1'b1 && rises != 3'b000 && (rises & (rises - 3'b001)) != 3'b000)
      stray_seen[rises]++;
    stray_gates_was = gates_now;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic string stray_set_text(input bit [2:0] gates);
    string text;
    text = "";
    if (gates[STRAY_RD]) text = {text, " rd_gate"};
    if (gates[STRAY_WR]) text = {text, " wr_gate"};
    if (gates[STRAY_SV]) text = {text, " servo_gate"};
    return text;
  endfunction

  // ERR_GATE must have grown by the stray rises since the last reading, and
  // IRQ_STAT.GATE must be set exactly when there was one
  bit [31:0] stray_err_last;
  int        stray_rw_last;
  int        stray_sv_last;

  task automatic stray_errors_expect(input string what);
    bit [31:0] data;
    bit [15:0] rw_grown;
    bit [15:0] sv_grown;
    reg_read(KKP_R_ERR_GATE, data);
    rw_grown = data[15:0] - stray_err_last[15:0];
    sv_grown = data[31:16] - stray_err_last[31:16];
    $display("[tb] %s: ERR_GATE 0x%08h, grown by %0d read and write and %0d servo gate edges, expected %0d and %0d",
             what, data, rw_grown, sv_grown, stray_rw_count - stray_rw_last,
             stray_sv_count - stray_sv_last);
    if (rw_grown != 16'(stray_rw_count - stray_rw_last) ||
        sv_grown != 16'(stray_sv_count - stray_sv_last))
      tb_fail($sformatf("%s: ERR_GATE grew by %0d in [15:0] and %0d in [31:16], the specification counts %0d and %0d",
                        what, rw_grown, sv_grown, stray_rw_count - stray_rw_last,
                        stray_sv_count - stray_sv_last));
    reg_read(KKP_R_IRQ_STAT, data);
    if (data[0] !== (stray_rw_count + stray_sv_count != stray_rw_last + stray_sv_last))
      tb_fail($sformatf("%s: IRQ_STAT 0x%08h, GATE expected %0b", what, data,
                        stray_rw_count + stray_sv_count != stray_rw_last + stray_sv_last));
    reg_write(KKP_R_IRQ_STAT, 32'h1);
    reg_read(KKP_R_IRQ_STAT, data);
    if (data[0] !== 1'b0) tb_fail($sformatf("%s: IRQ_STAT 0x%08h after GATE was cleared", what, data));
    reg_read(KKP_R_ERR_GATE, stray_err_last);
    stray_rw_last = stray_rw_count;
    stray_sv_last = stray_sv_count;
  endtask

  task automatic stray_gates_check();
    bit [2:0] group;
    int       run;
    if (!stray_check) return;
    if (stray_rd_plan.size() != 0 || stray_wr_plan.size() != 0)
      tb_fail($sformatf("%0d stray groups planned with read fragments and %0d with write fragments never raised",
                        stray_rd_plan.size(), stray_wr_plan.size()));
    stray_err_last = 32'h0;
    stray_errors_expect("gates raised with the episode's fragments");

    // No command outstanding, queued or waiting for a servo gate
    reg_expect(KKP_R_STATUS, 32'h0);
    while (stray_idle_plan.size() != 0) begin
      group = stray_idle_plan[0];
      run   = 0;
      while (stray_idle_plan.size() != 0 && stray_idle_plan[0] == group) begin
        @(negedge clk);
        stray_request = stray_idle_plan.pop_front();
        run++;
        repeat (STRAY_SPACING) @(posedge clk);
      end
      stray_errors_expect($sformatf("%0d groups of%s with no command", run, stray_set_text(group)));
    end

    // Every planned meeting happened at the ports, and no other
    for (int set = 3; set < 8; set++) begin
      if (set == 4 || (stray_planned[set] == 0 && stray_seen[set] == 0)) continue;
      $display("[tb] case reached:%s rising at one clk edge %0d times, the test needs %0d",
               stray_set_text(3'(set)), stray_seen[set], stray_planned[set]);
      if (stray_seen[set] != stray_planned[set])
        tb_fail($sformatf("gates%s rose together at %0d clk edges, the test needs exactly %0d",
                          stray_set_text(3'(set)), stray_seen[set], stray_planned[set]));
    end
  endtask
