// ============================================================================
// tb_kkp_eqdet_model.sv : equalizer, loop and sync-mark detectors on the model
// ============================================================================

module tb_kkp_eqdet_model_core #(
    parameter int    READERS = 2,
    parameter int    LANES   = 8,
    parameter int    SLOTS   = 4,
    parameter string CASE    = "dv/tests/cases/eqdet_model_large.cmd"
);

  // ---------------------------------------------------------------------------
  // Reference model of the whole block
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle kkp_model_new(
    input int readers,
    input int lanes,
    input int slots
  );
  import "DPI-C" function void kkp_model_free(input chandle m);
  import "DPI-C" function int kkp_model_file(
    input chandle m,
    input string  path
  );
  import "DPI-C" function int kkp_model_line(
    input chandle m,
    input string  line
  );
  import "DPI-C" function string kkp_model_error(input chandle m);
  import "DPI-C" function int kkp_model_next(
    input chandle m,
    output int kind,
    output longint a,
    output longint b
  );
  import "DPI-C" function int kkp_model_step(
    input chandle m,
    input int accepted,
    output bit [127:0] adc,
    output int gates
  );
  import "DPI-C" function void kkp_model_watch(
    input chandle m,
    input int streams
  );
  import "DPI-C" function int kkp_model_exp_stream(
    input chandle m,
    input int stream,
    output bit [2047:0] rec
  );

  localparam int ST_BD = 1;
  localparam int ST_EQ = 2;
  localparam int ST_LD = 3;
  localparam int ST_PK = 4;
  localparam int ST_SM = 5;
  localparam int ACT_APB_WRITE = 1;

  localparam logic [11:0] R_SM_CFG = 12'h048;
  localparam logic [11:0] R_SM_WIN = 12'h04C;
  localparam logic [11:0] R_LMS_GAIN = 12'h054;
  localparam logic [11:0] R_ZONE_CMD = 12'h080;
  localparam logic [11:0] R_ZONE_W0 = 12'h0A0;

  // ---------------------------------------------------------------------------
  // DUTs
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
  bit                          first_gate_seen;
  logic [                31:0] cfg_lms_gain = '0;
  logic [                31:0] cfg_sm_cfg = '0;
  logic [                31:0] cfg_sm_win = '0;
  logic                        pk_vld = 1'b0;
  logic [                 3:0] pk_cnt = '0;
  logic [           LANES-1:0] pk_dec = '0;
  logic                        pk_sof = 1'b0;
  logic                        pk_eof = 1'b0;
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
  wire                         sm_pre;
  wire                         sm_track;
  wire                         sm_align;
  wire  [                15:0] sm_align_idx;
  wire                         sm_align_rec;
  wire                         sm_fail;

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

  kkp_smd #(
      .LANES(LANES)
  ) u_smd (
      .clk         (clk),
      .rst_n       (rst_n),
      .pk_vld      (pk_vld),
      .pk_cnt      (pk_cnt),
      .pk_dec      (pk_dec),
      .pk_sof      (pk_sof),
      .pk_eof      (pk_eof),
      .cfg_sm_cfg  (cfg_sm_cfg),
      .cfg_sm_win  (cfg_sm_win),
      .sm_pre      (sm_pre),
      .sm_track    (sm_track),
      .sm_align    (sm_align),
      .sm_align_idx(sm_align_idx),
      .sm_align_rec(sm_align_rec),
      .sm_fail     (sm_fail)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  localparam int EQ_BITS = 4 + 9 * LANES + 3 + 24;
  localparam int LD_BITS = 4 + 66 * LANES + 3;
  localparam int SM_BITS = 21;

  int            cycles;
  int            errors;
  longint        checks;
  int            eq_recs;
  int            ld_recs;
  int            sm_recs;
  int            aligns;
  int            fails;
  int            recovers;
  logic   [23:0] first_tgt;
  bit            tgt_moved;
  chandle        mdl;

  function automatic logic [EQ_BITS-1:0] eq_record();
    logic [EQ_BITS-1:0] r;
    r = '0;
    r[3:0] = eq_cnt;
    for (int l = 0; l < LANES; l++) begin
      if (l < eq_cnt) begin
        r[4+8*l+:8]    = eq_smp[8*l+:8];
        r[4+8*LANES+l] = eq_era[l];
      end
    end
    r[4+9*LANES+:3]  = {eq_eof, eq_sof_cmd, eq_sof};
    r[7+9*LANES+:24] = eq_tgt;
    return r;
  endfunction

  function automatic logic [LD_BITS-1:0] ld_record();
    logic [LD_BITS-1:0] r;
    r = '0;
    r[3:0] = ld_cnt;
    for (int l = 0; l < LANES; l++) begin
      if (l < ld_cnt) begin
        r[4+8*l+:8]            = ld_smp[8*l+:8];
        r[4+8*LANES+l]         = ld_dec[l];
        r[4+9*LANES+8*l+:8]    = ld_ideal[8*l+:8];
        r[4+17*LANES+48*l+:48] = ld_yg[48*l+:48];
        r[4+65*LANES+l]        = ld_era[l];
      end
    end
    r[4+66*LANES+:3] = {ld_eof, ld_sof_cmd, ld_sof};
    return r;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycles, what);
    end
  endtask

  // Registers and zone from the model's register writes
  logic [31:0] staged[8];
  task automatic take_actions();
    int kind;
    longint a, b;
    while (kkp_model_next(
        mdl, kind, a, b
    ) == 1) begin
      if (kind == ACT_APB_WRITE) begin
        case (12'(a))
          R_SM_CFG:   cfg_sm_cfg = 32'(b);
          R_SM_WIN:   cfg_sm_win = 32'(b);
          R_LMS_GAIN: cfg_lms_gain = 32'(b);
          R_ZONE_CMD: for (int w = 0; w < 8; w++) ctl_zone[32*w+:32] = staged[w];
          default: begin
            if (12'(a) >= R_ZONE_W0 && 12'(a) < R_ZONE_W0 + 12'd32)
              staged[(12'(a)-R_ZONE_W0)/4] = 32'(b);
          end
        endcase
      end
    end
  endtask

  // One cycle: the model's upstream streams in, its downstream streams compared
  task automatic run_cycle();
    bit [ 127:0] adc;
    bit [2047:0] rec;
    int          gates;
    void'(kkp_model_step(mdl, 1000, adc, gates));
    // The script holds one read command, so only its first gate starts a
    // command.
    ctl_rd_gate = gates[0];
    ctl_rd_cmd_first = ctl_rd_gate && !first_gate_seen;
    if (ctl_rd_gate) first_gate_seen = 1'b1;

    bd_cnt = '0;
    bd_sof = 1'b0;
    bd_sof_cmd = 1'b0;
    bd_eof = 1'b0;
    if (kkp_model_exp_stream(mdl, ST_BD, rec) == 1) begin
      bd_cnt = rec[3:0];
      bd_smp = rec[4+:READERS*LANES*10];
      bd_era = rec[4+READERS*LANES*10+:LANES];
      {bd_eof, bd_sof_cmd, bd_sof} = rec[4+READERS*LANES*10+LANES+:3];
    end
    pk_vld = 1'b0;
    pk_sof = 1'b0;
    pk_eof = 1'b0;
    if (kkp_model_exp_stream(mdl, ST_PK, rec) == 1) begin
      pk_vld = rec[0];
      pk_cnt = rec[4:1];
      pk_dec = rec[5+8*LANES+:LANES];
      pk_sof = rec[5+10*LANES];
      pk_eof = rec[7+10*LANES];
    end

    if (kkp_model_exp_stream(mdl, ST_EQ, rec) == 1) begin
      eq_recs++;
      if (eq_recs == 1) first_tgt = eq_tgt;
      if (eq_tgt != first_tgt) tgt_moved = 1'b1;
      if (eq_sof)
        $display(
            "cycle %0d: fragment start, target %06h, zone freeze %0d", cycles, eq_tgt, ctl_zone[28]
        );
      check(eq_record() == rec[EQ_BITS-1:0], "equalized stream differs from the model");
    end else begin
      check(eq_cnt == 4'd0 && !eq_sof && !eq_eof, "equalized stream active, model idle");
    end
    if (kkp_model_exp_stream(mdl, ST_LD, rec) == 1) begin
      ld_recs++;
      check(ld_record() == rec[LD_BITS-1:0], "decision stream differs from the model");
    end else begin
      check(ld_cnt == 4'd0 && !ld_sof && !ld_eof, "decision stream active, model idle");
    end
    if (kkp_model_exp_stream(mdl, ST_SM, rec) == 1) begin
      sm_recs++;
      check({sm_fail, sm_align_rec, sm_align_idx, sm_align, sm_track, sm_pre} == rec[SM_BITS-1:0],
            $sformatf(
            "sync events %0h, model %0h",
            {
              sm_fail, sm_align_rec, sm_align_idx, sm_align, sm_track, sm_pre
            },
            rec[SM_BITS-1:0]
            ));
      aligns += int'(rec[2]);
      recovers += (rec[2] && rec[19]) ? 1 : 0;
      fails += int'(rec[20]);
    end else begin
      check(!sm_pre && !sm_track && !sm_align && !sm_fail, "sync event, model has none");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string srcdir;
    string read_line;
    if (!$value$plusargs("srcdir=%s", srcdir)) srcdir = ".";
    if (!$value$plusargs("read=%s", read_line)) read_line = "read zone=14 count=2 lba=100";
    mdl = kkp_model_new(READERS, LANES, SLOTS);
    if (mdl == null) $fatal(1, "no model");
    if (kkp_model_file(mdl, {srcdir, "/", CASE}) != 0)
      $fatal(1, "settings rejected: %s", kkp_model_error(mdl));
    if (kkp_model_line(mdl, "channel snr=30 jitter=0") != 0) $fatal(1, "%s", kkp_model_error(mdl));
    if ($test$plusargs("asperity")) begin
      if (kkp_model_line(mdl, "asperity sector=1 start=120 len=48 amp=6") != 0) begin
        $fatal(1, "%s", kkp_model_error(mdl));
      end
    end
    if (kkp_model_line(mdl, read_line) != 0) $fatal(1, "%s", kkp_model_error(mdl));
    kkp_model_watch(mdl, (1 << ST_BD) | (1 << ST_EQ) | (1 << ST_LD) | (1 << ST_PK) | (1 << ST_SM));
    take_actions();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (cycles = 0; cycles < 40000; cycles++) begin
      @(negedge clk);
      run_cycle();
    end

    if (!tgt_moved) begin
      errors++;
      $error("the target never adapted, so its snapshot was not exercised");
    end
    if ($test$plusargs("asperity") && recovers == 0) begin
      errors++;
      $error("no sector recovered through SM2");
    end
    if (eq_recs < 1000 || ld_recs < 1000 || aligns < 2) begin
      errors++;
      $error("too little compared: %0d equalized, %0d decision records, %0d alignments", eq_recs,
             ld_recs, aligns);
    end
    $display(
        "eqdet on the model R%0d L%0d: %0d checks, %0d equalized and %0d decision records, %0d sync records (%0d aligned, %0d through SM2, %0d failed), target adapted %0d",
        READERS, LANES, checks, eq_recs, ld_recs, sm_recs, aligns, recovers, fails, tgt_moved);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    kkp_model_free(mdl);
    $finish;
  end

  initial begin
    repeat (45000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

module tb_kkp_eqdet_model_large;
  tb_kkp_eqdet_model_core #(
      .READERS(2),
      .LANES  (8),
      .SLOTS  (4),
      .CASE   ("dv/tests/cases/eqdet_model_large.cmd")
  ) u_tb ();
endmodule

module tb_kkp_eqdet_model_small;
  tb_kkp_eqdet_model_core #(
      .READERS(1),
      .LANES  (4),
      .SLOTS  (2),
      .CASE   ("dv/tests/cases/eqdet_model_small.cmd")
  ) u_tb ();
endmodule
