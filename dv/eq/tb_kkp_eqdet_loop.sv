// ============================================================================
// tb_kkp_eqdet_loop.sv : equalizer and loop detector in their closed loop
// ============================================================================

module tb_kkp_eqdet_loop_core #(
    parameter int READERS = 2,
    parameter int LANES   = 8
);

  // ---------------------------------------------------------------------------
  // Reference models
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle eq_ref_new(
    input int readers,
    input int lanes
  );
  import "DPI-C" function void eq_ref_set_baud(
    input chandle h,
    input int r,
    input int lane,
    input int v
  );
  import "DPI-C" function void eq_ref_set_ld(
    input chandle h,
    input int lane,
    input int smp,
    input int dec,
    input int era
  );
  import "DPI-C" function void eq_ref_set_zone(
    input chandle h,
    input int word,
    input int v
  );
  import "DPI-C" function void eq_ref_set_gain(
    input chandle h,
    input int v
  );
  import "DPI-C" function void eq_ref_set_gate(
    input chandle h,
    input int gate,
    input int cmd_first
  );
  import "DPI-C" function void eq_ref_set_cycle(
    input chandle h,
    input int bd_cnt,
    input int bd_era,
    input int sof,
    input int sof_cmd,
    input int eof,
    input int ld_cnt,
    input int ld_sof,
    input int ld_eof
  );
  import "DPI-C" function void eq_ref_begin(input chandle h);
  import "DPI-C" function void eq_ref_finish(input chandle h);
  import "DPI-C" function int eq_ref_out_cnt(input chandle h);
  import "DPI-C" function int eq_ref_out_marks(input chandle h);
  import "DPI-C" function int eq_ref_out_smp(
    input chandle h,
    input int lane
  );
  import "DPI-C" function int eq_ref_out_era(
    input chandle h,
    input int lane
  );
  import "DPI-C" function int eq_ref_out_tgt(input chandle h);
  import "DPI-C" function int eq_ref_out_mse_vld(input chandle h);
  import "DPI-C" function int eq_ref_out_mse(input chandle h);

  import "DPI-C" function chandle ldet_ref_new(input int lanes);
  import "DPI-C" function void ldet_ref_set_lane(
    input chandle h,
    input int lane,
    input int smp,
    input int era
  );
  import "DPI-C" function void ldet_ref_set_cycle(
    input chandle h,
    input int cnt,
    input int sof,
    input int sof_cmd,
    input int eof,
    input int tgt
  );
  import "DPI-C" function void ldet_ref_step(input chandle h);
  import "DPI-C" function int ldet_ref_out_cnt(input chandle h);
  import "DPI-C" function int ldet_ref_out_marks(input chandle h);
  import "DPI-C" function int ldet_ref_out_dec(
    input chandle h,
    input int lane
  );
  import "DPI-C" function int ldet_ref_out_smp(
    input chandle h,
    input int lane
  );
  import "DPI-C" function int ldet_ref_out_era(
    input chandle h,
    input int lane
  );
  import "DPI-C" function int ldet_ref_out_ideal(
    input chandle h,
    input int lane
  );

  // ---------------------------------------------------------------------------
  // DUT: equalizer feeding the loop detector, decisions back to the LMS
  // ---------------------------------------------------------------------------
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [                 3:0] bd_cnt = '0;
  logic [READERS*LANES*10-1:0] bd_smp = '0;
  logic [           LANES-1:0] bd_era = '0;
  logic                        bd_sof = 1'b0;
  logic                        bd_sof_cmd = 1'b0;
  logic                        bd_eof = 1'b0;
  logic [               255:0] ctl_zone = '0;
  logic                        ctl_rd_gate = 1'b0;
  logic                        ctl_rd_cmd_first = 1'b0;
  logic [                31:0] cfg_lms_gain = '0;
  wire  [                 3:0] eq_cnt;
  wire  [         LANES*8-1:0] eq_smp;
  wire  [           LANES-1:0] eq_era;
  wire                         eq_sof;
  wire                         eq_sof_cmd;
  wire                         eq_eof;
  wire  [                23:0] eq_tgt;
  wire                         eq_mse_vld;
  wire  [                15:0] eq_mse;
  wire  [                 3:0] ld_cnt;
  wire  [         LANES*8-1:0] ld_smp;
  wire  [           LANES-1:0] ld_dec;
  wire  [         LANES*8-1:0] ld_ideal;
  wire  [        LANES*48-1:0] ld_yg;
  wire  [           LANES-1:0] ld_era;
  wire                         ld_sof;
  wire                         ld_sof_cmd;
  wire                         ld_eof;

  kkp_eq #(
      .READERS(READERS),
      .LANES  (LANES)
  ) u_eq (
      .clk         (clk),
      .rst_n       (rst_n),
      .bd_cnt      (bd_cnt),
      .bd_smp      (bd_smp),
      .bd_era      (bd_era),
      .bd_sof      (bd_sof),
      .bd_sof_cmd  (bd_sof_cmd),
      .bd_eof      (bd_eof),
      .ctl_zone    (ctl_zone),
      .ctl_rd_gate (ctl_rd_gate),
      .ctl_rd_cmd_first(ctl_rd_cmd_first),
      .cfg_lms_gain(cfg_lms_gain),
      .ld_cnt      (ld_cnt),
      .ld_smp      (ld_smp),
      .ld_dec      (ld_dec),
      .ld_era      (ld_era),
      .ld_sof      (ld_sof),
      .ld_eof      (ld_eof),
      .eq_cnt      (eq_cnt),
      .eq_smp      (eq_smp),
      .eq_era      (eq_era),
      .eq_sof      (eq_sof),
      .eq_sof_cmd  (eq_sof_cmd),
      .eq_eof      (eq_eof),
      .eq_tgt      (eq_tgt),
      .eq_mse_vld  (eq_mse_vld),
      .eq_mse      (eq_mse)
  );

  kkp_ldet #(
      .LANES(LANES)
  ) u_ldet (
      .clk       (clk),
      .rst_n     (rst_n),
      .eq_cnt    (eq_cnt),
      .eq_smp    (eq_smp),
      .eq_era    (eq_era),
      .eq_sof    (eq_sof),
      .eq_sof_cmd(eq_sof_cmd),
      .eq_eof    (eq_eof),
      .eq_tgt    (eq_tgt),
      .ld_cnt    (ld_cnt),
      .ld_smp    (ld_smp),
      .ld_dec    (ld_dec),
      .ld_ideal  (ld_ideal),
      .ld_yg     (ld_yg),
      .ld_era    (ld_era),
      .ld_sof    (ld_sof),
      .ld_sof_cmd(ld_sof_cmd),
      .ld_eof    (ld_eof)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Channel: target response with residual pre- and postcursor ISI and noise
  // ---------------------------------------------------------------------------
  localparam int NB = 1 << 20;
  localparam int G0 = 32;
  localparam int G1 = 24;
  localparam int G2 = 3;
  localparam int PRE_ISI = 8;
  localparam int POST_ISI = -6;

  int     cycles;
  int     errors;
  longint checks;
  longint lanes_checked;
  int     frag_left;
  int     gap_left;
  int     frag_no;
  bit     gate_given;
  bit     in_frag;
  bit     first_baud;
  bit     era_burst;
  int     era_left;
  int     era_len;
  bit     era_damage;
  chandle eq_mdl;
  chandle ld_mdl;

  bit     true_bit      [NB];
  longint nbaud;
  longint ndec;
  longint dec_total;
  longint dec_wrong;
  int     mse_first;
  int     mse_list      [ $];

  function automatic int ix(longint n);
    return int'(n % longint'(NB));
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int noise(int sd);
    int acc;
    acc = 0;
    for (int u = 0; u < 4; u++) acc += rnd(-1000, 1000);
    return (acc * sd) / 1155;
  endfunction

  function automatic int sym(longint n);
    return (n < 0) ? -1 : (true_bit[ix(n)] ? 1 : -1);
  endfunction

  // Baud n of reader r, drawn once the symbol after it is known
  function automatic int channel(int r, longint n);
    int v;
    v = G0 * sym(n) + G1 * sym(n - 1) + G2 * sym(n - 2) + PRE_ISI * sym(n + 1) +
        POST_ISI * sym(n - 3) + noise(2);
    return v;
  endfunction

  task automatic set_zone(input bit freeze);
    logic [255:0] z;
    z = '0;
    z[28] = freeze;
    z[31] = 1'b1;
    z[32+:24] = {8'(G2), 8'(G1), 8'(G0)};
    for (int r = 0; r < READERS; r++) z[((r!=0)?160 : 64)+8*3+:8] = 8'(64 / READERS);
    ctl_zone = z;
  endtask

  // symbols are drawn one baud ahead, so the precursor term is known
  task automatic drive_cycle();
    int cnt;
    cnt        = 0;
    bd_sof     = 1'b0;
    bd_sof_cmd = 1'b0;
    bd_eof     = 1'b0;
    if (!in_frag) begin
      if (gap_left > 0) begin
        gap_left--;
      end else begin
        in_frag    = 1'b1;
        first_baud = 1'b1;
        frag_left  = rnd(1200, 2400);
        frag_no++;
        gate_given = 1'b0;
      end
    end
    if (in_frag) begin
      cnt = (first_baud || ($urandom % 5) != 0) ? rnd(1, LANES) : 0;
      if (cnt > frag_left) cnt = frag_left;
      if (first_baud && cnt > 0) begin
        bd_sof = 1'b1;
        bd_sof_cmd = (frag_no == 1) || (frag_no == 12) || (frag_no == 18);
        first_baud = 1'b0;
      end
      frag_left -= cnt;
      if (frag_left == 0) begin
        bd_eof   = 1'b1;
        in_frag  = 1'b0;
        gap_left = rnd(0, 6);
      end
    end
    // A gate pulse between fragments stands for the next fragment's gate. The
    // zone of a command is set at its first gate: the second command is
    // frozen, the first and third adapt.
    ctl_rd_gate = 1'b0;
    ctl_rd_cmd_first = 1'b0;
    if (!in_frag && !gate_given) begin
      gate_given = 1'b1;
      ctl_rd_gate = 1'b1;
      ctl_rd_cmd_first = (frag_no + 1 == 1) || (frag_no + 1 == 12) || (frag_no + 1 == 18);
      if (ctl_rd_cmd_first) set_zone(frag_no + 1 == 12);
    end
    bd_cnt = 4'(cnt);
    for (int l = 0; l < LANES; l++) begin
      bd_era[l] = 1'b0;
      if (l < cnt) begin
        true_bit[ix(nbaud+1)] = 1'($urandom);
        // an asperity: flagged with guard spans of 12 bauds around the damaged bauds
        if (era_left == 0 && rnd(0, 999) == 0) begin
          era_len  = rnd(26, 60);
          era_left = era_len;
        end
        if (era_left > 0) begin
          bd_era[l]  = 1'b1;
          era_damage = (era_left <= era_len - 12) && (era_left > 12);
          era_left--;
        end else begin
          era_damage = 1'b0;
        end
      end
      for (int r = 0; r < READERS; r++) begin
        int v;
        v = (l < cnt) ? channel(r, nbaud) : rnd(-300, 300);
        if (era_damage && l < cnt) v = rnd(-511, 511);
        bd_smp[(r*LANES+l)*10+:10] = 10'(v);
        eq_ref_set_baud(eq_mdl, r, l, v);
      end
      if (l < cnt) nbaud++;
    end
    for (int w = 0; w < 8; w++) eq_ref_set_zone(eq_mdl, w, int'(ctl_zone[32*w+:32]));
    eq_ref_set_gain(eq_mdl, int'(cfg_lms_gain));
    eq_ref_set_gate(eq_mdl, int'(ctl_rd_gate), int'(ctl_rd_cmd_first));
  endtask

  task automatic check(input bit ok, input string what, input int got, input int exp);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s got %0d expected %0d", cycles, what, got, exp);
    end
  endtask

  // Both models for one cycle, the decision stream closing the loop
  task automatic model_cycle();
    int ecnt, lcnt;
    eq_ref_begin(eq_mdl);
    ecnt = eq_ref_out_cnt(eq_mdl);
    for (int l = 0; l < LANES; l++) begin
      ldet_ref_set_lane(ld_mdl, l, (l < ecnt) ? eq_ref_out_smp(eq_mdl, l) : 0,
                        (l < ecnt) ? eq_ref_out_era(eq_mdl, l) : 0);
    end
    ldet_ref_set_cycle(ld_mdl, ecnt, eq_ref_out_marks(eq_mdl) & 1, (eq_ref_out_marks(eq_mdl
                       ) >> 1) & 1, (eq_ref_out_marks(eq_mdl) >> 2) & 1, eq_ref_out_tgt(eq_mdl));
    ldet_ref_step(ld_mdl);
    lcnt = ldet_ref_out_cnt(ld_mdl);
    for (int l = 0; l < LANES; l++) begin
      eq_ref_set_ld(eq_mdl, l, (l < lcnt) ? ldet_ref_out_smp(ld_mdl, l) : 0,
                    (l < lcnt) ? ldet_ref_out_dec(ld_mdl, l) : 0, (l < lcnt) ? ldet_ref_out_era(
                    ld_mdl, l) : 0);
    end
    eq_ref_set_cycle(eq_mdl, int'(bd_cnt), int'(bd_era), int'(bd_sof), int'(bd_sof_cmd),
                     int'(bd_eof), lcnt, ldet_ref_out_marks(ld_mdl) & 1, (ldet_ref_out_marks(ld_mdl
                     ) >> 2) & 1);
    eq_ref_finish(eq_mdl);
  endtask

  task automatic compare_cycle();
    int ecnt, lcnt;
    ecnt = eq_ref_out_cnt(eq_mdl);
    lcnt = ldet_ref_out_cnt(ld_mdl);
    check(eq_cnt == 4'(ecnt), "eq_cnt", int'(eq_cnt), ecnt);
    check(eq_tgt == 24'(eq_ref_out_tgt(eq_mdl)), "eq_tgt", int'(eq_tgt), eq_ref_out_tgt(eq_mdl));
    check(eq_mse_vld == 1'(eq_ref_out_mse_vld(eq_mdl)), "eq_mse_vld", int'(eq_mse_vld),
          eq_ref_out_mse_vld(eq_mdl));
    if (eq_mse_vld) begin
      check(eq_mse == 16'(eq_ref_out_mse(eq_mdl)), "eq_mse", int'(eq_mse), eq_ref_out_mse(eq_mdl));
      mse_list.push_back(int'(eq_mse));
    end
    for (int l = 0; l < ecnt && l < LANES; l++) begin
      check(int'($signed(eq_smp[l*8+:8])) == eq_ref_out_smp(eq_mdl, l), $sformatf("eq_smp[%0d]", l),
            int'($signed(eq_smp[l*8+:8])), eq_ref_out_smp(eq_mdl, l));
    end
    check(ld_cnt == 4'(lcnt), "ld_cnt", int'(ld_cnt), lcnt);
    check({ld_eof, ld_sof_cmd, ld_sof} == 3'(ldet_ref_out_marks(ld_mdl)), "ld markers", int'({
          ld_eof, ld_sof_cmd, ld_sof}), ldet_ref_out_marks(ld_mdl));
    for (int l = 0; l < lcnt && l < LANES; l++) begin
      longint n;
      lanes_checked++;
      check(ld_dec[l] == 1'(ldet_ref_out_dec(ld_mdl, l)), $sformatf("ld_dec[%0d]", l),
            int'(ld_dec[l]), ldet_ref_out_dec(ld_mdl, l));
      check(int'($signed(ld_ideal[l*8+:8])) == ldet_ref_out_ideal(ld_mdl, l), $sformatf(
            "ld_ideal[%0d]", l), int'($signed(ld_ideal[l*8+:8])), ldet_ref_out_ideal(ld_mdl, l));
      // decisions lag the baud stream by eight bauds
      n = ndec - 8;
      if (n >= 0 && !ld_era[l]) begin
        dec_total++;
        if (ld_dec[l] != true_bit[ix(n)]) dec_wrong++;
      end
      ndec++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    int adapted;
    int frozen;
    if (!$value$plusargs("cycles=%d", total)) total = 20000;
    cfg_lms_gain = {19'd0, 5'd12, 3'd0, 5'd8};
    true_bit[0]  = 1'($urandom);
    gap_left     = 2;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    eq_mdl = eq_ref_new(READERS, LANES);
    ld_mdl = ldet_ref_new(LANES);
    for (cycles = 0; cycles < total; cycles++) begin
      @(negedge clk);
      drive_cycle();
      model_cycle();
      compare_cycle();
    end

    // the LMS removes residual ISI that the frozen second command keeps
    adapted = 0;
    frozen  = 0;
    if (mse_list.size() >= 17) begin
      for (int k = 3; k < 11; k++) adapted += mse_list[k];
      for (int k = 11; k < 17; k++) frozen += mse_list[k];
      adapted /= 8;
      frozen /= 6;
      if (adapted * 10 > frozen * 6) begin
        errors++;
        $error("error power not reduced by adaptation: adapted %0d, frozen %0d", adapted, frozen);
      end
    end else begin
      errors++;
      $error("only %0d error power reports", mse_list.size());
    end
    if (dec_wrong * 100 > dec_total) begin
      errors++;
      $error("decision error rate too high: %0d of %0d", dec_wrong, dec_total);
    end
    if (lanes_checked < 1000) begin
      errors++;
      $error("too few decisions checked: %0d", lanes_checked);
    end
    $display(
        "eqdet loop R%0d L%0d: %0d cycles, %0d checks, error power adapted %0d frozen %0d, decision errors %0d of %0d",
        READERS, LANES, total, checks, adapted, frozen, dec_wrong, dec_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    repeat (limit + 1000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

module tb_kkp_eqdet_loop_large;
  tb_kkp_eqdet_loop_core #(
      .READERS(2),
      .LANES  (8)
  ) u_tb ();
endmodule

module tb_kkp_eqdet_loop_small;
  tb_kkp_eqdet_loop_core #(
      .READERS(1),
      .LANES  (4)
  ) u_tb ();
endmodule
