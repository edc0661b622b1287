// ============================================================================
// tb_kkp_ldet.sv : loop detector testbench against the C reference model
// ============================================================================

module tb_kkp_ldet_core #(
    parameter int LANES = 8
);

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle ldet_ref_new(input int lanes);
  import "DPI-C" function void ldet_ref_free(input chandle h);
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
  import "DPI-C" function int ldet_ref_out_yg(
    input chandle h,
    input int lane,
    input int j
  );

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic [         3:0] eq_cnt = '0;
  logic [ LANES*8-1:0] eq_smp = '0;
  logic [   LANES-1:0] eq_era = '0;
  logic                eq_sof = 1'b0;
  logic                eq_sof_cmd = 1'b0;
  logic                eq_eof = 1'b0;
  logic [        23:0] eq_tgt = '0;
  wire  [         3:0] ld_cnt;
  wire  [ LANES*8-1:0] ld_smp;
  wire  [   LANES-1:0] ld_dec;
  wire  [ LANES*8-1:0] ld_ideal;
  wire  [LANES*48-1:0] ld_yg;
  wire  [   LANES-1:0] ld_era;
  wire                 ld_sof;
  wire                 ld_sof_cmd;
  wire                 ld_eof;

  kkp_ldet #(
      .LANES(LANES)
  ) dut (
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
  // Stimulus state
  // ---------------------------------------------------------------------------
  localparam int NB = 1 << 20;

  int     cycles;
  int     errors;
  longint checks;
  longint lanes_checked;
  int     cnt_seen      [0:LANES];
  int     frag_left;
  int     gap_left;
  int     frag_id;
  int     sigma;
  int     era_rate;
  bit     in_frag;
  bit     first_baud;
  bit     extreme;
  int     g             [      3];
  chandle mdl;

  // true symbols and fragment of every baud sent, for the error-rate check
  bit     true_bit      [     NB];
  int     baud_frag     [     NB];
  bit     baud_era      [     NB];
  int     baud_sigma    [     NB];
  longint nbaud;
  longint quiet_bauds;
  longint quiet_errors;

  function automatic int ix(longint n);
    return int'(n % longint'(NB));
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Roughly Gaussian noise with the given standard deviation
  function automatic int noise(int sd);
    int acc;
    acc = 0;
    for (int u = 0; u < 4; u++) acc += rnd(-1000, 1000);
    return (acc * sd) / 1155;
  endfunction

  function automatic int sat8(int v);
    return v > 127 ? 127 : (v < -128 ? -128 : v);
  endfunction

  task automatic new_fragment();
    in_frag    = 1'b1;
    first_baud = 1'b1;
    frag_id++;
    frag_left = rnd(30, 700);
    case (rnd(
        0, 4
    ))
      0: sigma = 0;
      1: sigma = 2;
      2: sigma = 6;
      3: sigma = 16;
      default: sigma = 40;
    endcase
    era_rate = (rnd(0, 3) == 0) ? 15 : 0;
    g[0] = rnd(24, 48);
    g[1] = rnd(-g[0], g[0]);
    g[2] = rnd(-g[0] / 2, g[0] / 2);
    if (rnd(0, 9) == 0) begin
      // extreme target, saturating the ideal values
      g[0] = rnd(-128, 127);
      g[1] = rnd(-128, 127);
      g[2] = rnd(-128, 127);
      extreme = 1'b1;
    end else begin
      extreme = 1'b0;
    end
  endtask

  task automatic drive_cycle();
    int cnt;
    cnt        = 0;
    eq_sof     = 1'b0;
    eq_sof_cmd = 1'b0;
    eq_eof     = 1'b0;
    if (!in_frag) begin
      if (gap_left > 0) gap_left--;
      else new_fragment();
    end
    if (in_frag) begin
      cnt = (first_baud || ($urandom % 6) != 0) ? rnd(1, LANES) : 0;
      if (cnt > frag_left) cnt = frag_left;
      if (first_baud && cnt > 0) begin
        eq_sof     = 1'b1;
        eq_sof_cmd = ($urandom % 3) == 0;
        eq_tgt     = {8'(g[2]), 8'(g[1]), 8'(g[0])};
        first_baud = 1'b0;
      end
      frag_left -= cnt;
      if (frag_left == 0) begin
        eq_eof   = 1'b1;
        in_frag  = 1'b0;
        gap_left = (rnd(0, 3) == 0) ? 0 : rnd(1, 10);
      end
    end
    eq_cnt = 4'(cnt);
    cnt_seen[cnt]++;

    for (int l = 0; l < LANES; l++) begin
      int a0, a1, a2, y;
      bit bitv, era;
      bitv = 1'($urandom);
      era  = (era_rate != 0) && (rnd(0, 99) < era_rate);
      if (l < cnt) begin
        true_bit[ix(nbaud)] = bitv;
        baud_frag[ix(nbaud)] = frag_id;
        baud_era[ix(nbaud)] = era;
        baud_sigma[ix(nbaud)] = extreme ? -1 : sigma;
        a0 = bitv ? 1 : -1;
        a1 = (nbaud >= 1 && true_bit[ix(nbaud-1)]) ? 1 : -1;
        a2 = (nbaud >= 2 && true_bit[ix(nbaud-2)]) ? 1 : -1;
        y = era ? rnd(-128, 127) : sat8(g[0] * a0 + g[1] * a1 + g[2] * a2 + noise(sigma));
        nbaud++;
      end else begin
        y = rnd(-128, 127);
      end
      eq_smp[l*8+:8] = 8'(y);
      eq_era[l]      = era;
      ldet_ref_set_lane(mdl, l, y, int'(era));
    end
    ldet_ref_set_cycle(mdl, int'(eq_cnt), int'(eq_sof), int'(eq_sof_cmd), int'(eq_eof),
                       int'(eq_tgt));
  endtask

  task automatic check(input bit ok, input string what, input int got, input int exp);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s got %0d expected %0d", cycles, what, got, exp);
    end
  endtask

  // decided baud of each output lane, counted from reset
  longint ndec;
  int     dec_frag_now;

  task automatic compare_cycle();
    int ecnt;
    ecnt = ldet_ref_out_cnt(mdl);
    check(ld_cnt == 4'(ecnt), "ld_cnt", int'(ld_cnt), ecnt);
    check({ld_eof, ld_sof_cmd, ld_sof} == 3'(ldet_ref_out_marks(mdl)), "markers", int'({
          ld_eof, ld_sof_cmd, ld_sof}), ldet_ref_out_marks(mdl));
    for (int l = 0; l < ecnt && l < LANES; l++) begin
      longint n;
      lanes_checked++;
      check(ld_dec[l] == 1'(ldet_ref_out_dec(mdl, l)), $sformatf("ld_dec[%0d]", l), int'(ld_dec[l]),
            ldet_ref_out_dec(mdl, l));
      check(int'($signed(ld_smp[l*8+:8])) == ldet_ref_out_smp(mdl, l), $sformatf("ld_smp[%0d]", l),
            int'($signed(ld_smp[l*8+:8])), ldet_ref_out_smp(mdl, l));
      check(ld_era[l] == 1'(ldet_ref_out_era(mdl, l)), $sformatf("ld_era[%0d]", l), int'(ld_era[l]),
            ldet_ref_out_era(mdl, l));
      check(int'($signed(ld_ideal[l*8+:8])) == ldet_ref_out_ideal(mdl, l), $sformatf(
            "ld_ideal[%0d]", l), int'($signed(ld_ideal[l*8+:8])), ldet_ref_out_ideal(mdl, l));
      for (int j = 0; j < 3; j++) begin
        check(int'($signed(ld_yg[(3*l+j)*16+:16])) == ldet_ref_out_yg(mdl, l, j), $sformatf(
              "ld_yg[%0d][%0d]", l, j), int'($signed(ld_yg[(3*l+j)*16+:16])), ldet_ref_out_yg(
              mdl, l, j));
      end

      // error rate against the true symbols, away from fragment edges and erasures
      n = ndec - 8 + 3;
      if (n >= 6 && ld_sof == 1'b0) begin
        bit clean;
        clean = 1'b1;
        for (longint k = n - 6; k <= n + 5; k++) begin
          if (baud_frag[ix(k)] != baud_frag[ix(n)] || baud_era[ix(k)]) clean = 1'b0;
        end
        if (clean && baud_frag[ix(n)] == dec_frag_now && baud_sigma[ix(n)] == 0) begin
          quiet_bauds++;
          if (ld_dec[l] != true_bit[ix(n)]) quiet_errors++;
        end
      end
      ndec++;
    end
  endtask

  // fragment whose target the decisions of this cycle used (three cycles back)
  int frag_dly[3];

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    int reset_at;
    if (!$value$plusargs("cycles=%d", total)) total = 20000;
    reset_at = total / 2 + rnd(0, 100);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    mdl   = ldet_ref_new(LANES);
    for (cycles = 0; cycles < total; cycles++) begin
      @(negedge clk);
      if (cycles == reset_at) begin
        rst_n = 1'b0;
        repeat (3) begin
          @(negedge clk);
          check(ld_cnt == 4'd0 && !ld_sof && !ld_eof, "quiet in reset", int'(ld_cnt), 0);
        end
        rst_n = 1'b1;
        ldet_ref_free(mdl);
        mdl      = ldet_ref_new(LANES);
        in_frag  = 1'b0;
        gap_left = 0;
        nbaud    = 0;
        ndec     = 0;
        frag_dly = '{0, 0, 0};
        for (int k = 0; k < 64; k++) baud_frag[NB-1-k] = -1;
      end
      drive_cycle();
      ldet_ref_step(mdl);
      dec_frag_now = frag_dly[2];
      frag_dly[2]  = frag_dly[1];
      frag_dly[1]  = frag_dly[0];
      frag_dly[0]  = in_frag || eq_eof ? frag_id : -1;
      compare_cycle();
    end

    for (int c = 0; c <= LANES; c++) begin
      if (cnt_seen[c] == 0) begin
        errors++;
        $error("count %0d never driven", c);
      end
    end
    if (lanes_checked < 1000 || quiet_bauds < 1000) begin
      errors++;
      $error("too little checked: lanes %0d, noiseless bauds %0d", lanes_checked, quiet_bauds);
    end
    // independent sanity check: a noiseless target-shaped stream is decided correctly
    if (quiet_errors * 1000 > quiet_bauds) begin
      errors++;
      $error("noiseless error rate too high: %0d of %0d", quiet_errors, quiet_bauds);
    end
    $display("ldet L%0d: %0d cycles, %0d checks, %0d lanes, noiseless errors %0d of %0d", LANES,
             total, checks, lanes_checked, quiet_errors, quiet_bauds);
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

module tb_kkp_ldet_large;
  tb_kkp_ldet_core #(.LANES(8)) u_tb ();
endmodule

module tb_kkp_ldet_small;
  tb_kkp_ldet_core #(.LANES(4)) u_tb ();
endmodule
