// ============================================================================
// kkp_itr.v : interpolated timing recovery for both readers
// ============================================================================

module kkp_itr #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the zone entry and registers arrive whole and the unit reads only its fields
    input  wire [               255:0] ctl_zone,
    input  wire [                23:0] ctl_ratio,
    input  wire [                31:0] cfg_loop_gain,
    input  wire [                31:0] cfg_skew,
    input  wire [                31:0] cfg_fe_cfg,
    input  wire [                31:0] cfg_ta_guard,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [READERS*LANES*10-1:0] fe_smp,
    input  wire [   READERS*LANES-1:0] fe_era,
    input  wire                        fe_sof,
    input  wire                        fe_sof_cmd,
    input  wire                        fe_eof,
    input  wire                        fe_sof_next,
    input  wire [ READERS*LANES*8-1:0] fe_raw_smp,
    input  wire [   READERS*LANES-1:0] fe_raw_ext,
    input  wire                        fe_raw_sof,
    input  wire                        fe_raw_gate,
    input  wire [                 3:0] ld_cnt,
    input  wire [         LANES*8-1:0] ld_smp,
    input  wire [           LANES-1:0] ld_dec,
    input  wire [         LANES*8-1:0] ld_ideal,
    input  wire [        LANES*48-1:0] ld_yg,
    input  wire [           LANES-1:0] ld_era,
    input  wire                        ld_sof,
    input  wire                        ld_eof,
    input  wire                        sm_track,
    input  wire                        sm_align,
    output reg  [                 3:0] bd_cnt,
    output wire [READERS*LANES*10-1:0] bd_smp,
    output wire [           LANES-1:0] bd_era,
    output reg                         bd_sof,
    output reg                         bd_sof_cmd,
    output reg                         bd_eof,
    output wire [      READERS*14-1:0] itr_acq_dc,
    output wire [         READERS-1:0] itr_acq_dc_ok,
    output wire [      READERS*16-1:0] itr_acq_gain,
    output wire [         READERS-1:0] itr_acq_gain_ok,
    output wire                        itr_acq_rdy,
    output wire [                11:0] itr_gerr,
    output wire [                11:0] itr_berr,
    output reg                         itr_trk
);

  wire [23:0] step = ctl_zone[23:0];

  // --------------------------------------------------------------------------
  // Acquisition estimator
  // --------------------------------------------------------------------------
  localparam integer FRAG_W = 5;

  wire [    FRAG_W-1:0] raw_tag;
  wire                  fin_go;
  wire [    FRAG_W-1:0] fin_tag;
  wire                  res_vld;
  wire [    FRAG_W-1:0] res_tag;
  wire [READERS*14-1:0] res_dc;
  wire [   READERS-1:0] res_dc_ok;
  wire [READERS*16-1:0] res_gain;
  wire [   READERS-1:0] res_gain_ok;
  wire [          26:0] res_pos;
  wire [          27:0] res_integ;
  wire                  res_integ_ok;
  wire [          24:0] res_step;
  wire [          10:0] res_centre;
  wire                  res_lead;

  kkp_itr_est #(
      .READERS(READERS),
      .LANES  (LANES),
      .FRAG_W (FRAG_W)
  ) u_est (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .ratio       (ctl_ratio),
      .skew        (cfg_skew[8:0]),
      .ta_gb       (cfg_ta_guard[12:8]),
      .pref        (cfg_fe_cfg[24:16]),
      .raw_smp     (fe_raw_smp),
      .raw_ext     (fe_raw_ext),
      .raw_sof     (fe_raw_sof),
      .raw_gate    (fe_raw_gate),
      .raw_tag     (raw_tag),
      .fin_go      (fin_go),
      .fin_tag     (fin_tag),
      .acq_rdy     (res_vld),
      .acq_tag     (res_tag),
      .acq_dc      (res_dc),
      .acq_dc_ok   (res_dc_ok),
      .acq_gain    (res_gain),
      .acq_gain_ok (res_gain_ok),
      .acq_pos     (res_pos),
      .acq_integ   (res_integ),
      .acq_integ_ok(res_integ_ok),
      .acq_step    (res_step),
      .acq_centre  (res_centre),
      .acq_lead    (res_lead)
  );

  // --------------------------------------------------------------------------
  // Load queue
  // --------------------------------------------------------------------------
  wire [        23:0] step_sof;
  wire [        26:0] acq_pos;
  wire [        27:0] acq_integ;
  wire                acq_integ_ok;
  wire [        24:0] acq_step;
  wire [LANES*28-1:0] acq_mul;
  /* verilator lint_off UNUSEDSIGNAL */  // the warm start counts whole blocks
  wire [        10:0] acq_centre;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                acq_lead;
  wire                acq_nominal;

  kkp_itr_frag #(
      .READERS(READERS),
      .LANES  (LANES),
      .FRAG_W (FRAG_W)
  ) u_frag (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .raw_sof     (fe_raw_sof),
      .raw_tag     (raw_tag),
      .fin_go      (fin_go),
      .fin_tag     (fin_tag),
      .res_vld     (res_vld),
      .res_tag     (res_tag),
      .res_dc      (res_dc),
      .res_dc_ok   (res_dc_ok),
      .res_gain    (res_gain),
      .res_gain_ok (res_gain_ok),
      .res_pos     (res_pos),
      .res_integ   (res_integ),
      .res_integ_ok(res_integ_ok),
      .res_step    (res_step),
      .res_centre  (res_centre),
      .res_lead    (res_lead),
      .fe_sof_next (fe_sof_next),
      .fe_dc       (itr_acq_dc),
      .fe_dc_ok    (itr_acq_dc_ok),
      .fe_gain     (itr_acq_gain),
      .fe_gain_ok  (itr_acq_gain_ok),
      .nco_sr      (step_sof),
      .nco_pos     (acq_pos),
      .nco_integ   (acq_integ),
      .nco_integ_ok(acq_integ_ok),
      .nco_step    (acq_step),
      .nco_mul     (acq_mul),
      .nco_centre  (acq_centre),
      .nco_lead    (acq_lead),
      .nco_nominal (acq_nominal),
      .nco_rdy     (itr_acq_rdy)
  );

  // --------------------------------------------------------------------------
  // Tracking state and loop gains
  // --------------------------------------------------------------------------
  wire [3:0] acq_len = cfg_loop_gain[31:28];
  wire       acq_counted = (acq_len != 4'd0);
  wire       acq_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_trk <= 1'b0;
    end else if (ld_sof) begin
      itr_trk <= 1'b0;
    end else if (acq_counted ? acq_over : sm_track) begin
      itr_trk <= 1'b1;
    end
  end

  wire        [ 4:0] kp = itr_trk ? cfg_loop_gain[14:10] : cfg_loop_gain[4:0];
  wire        [ 4:0] ki = itr_trk ? cfg_loop_gain[19:15] : cfg_loop_gain[9:5];

  // --------------------------------------------------------------------------
  // Reader skew offsets
  // --------------------------------------------------------------------------
  wire        [24:0] nco_step;
  reg         [25:0] back0;
  reg         [25:0] back1;
  reg         [26:0] load_pos;
  wire signed [34:0] skew = (READERS > 1) ? $signed({{26{cfg_skew[8]}}, cfg_skew[8:0]}) : 35'sd0;
  /* verilator lint_off UNUSEDSIGNAL */  // the lag is at most 8 samples and drops the bits below 2^-22
  wire signed [34:0] skew_full = skew * $signed({10'd0, nco_step});
  wire        [28:0] lag = skew_full[34:6];
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [25:0] back0_n = lag[28] ? 26'd0 : lag[25:0];
  wire        [25:0] back1_n = lag[28] ? 26'd0 - lag[25:0] : 26'd0;
  // Interpolator offsets at the same edge: 2^15 and the 11 history samples less b
  wire        [26:0] off0_n = 27'h2C0_8000 - {1'b0, back0_n};
  wire        [26:0] off1_n = 27'h2C0_8000 - {1'b0, back1_n};

  // Position load on the lead reader. A nominal load whose first baud lies
  // past the first block goes to the later reader, so that a fragment of one
  // block still yields a baud.
  localparam [26:0] BLOCK_POS = {LANES[4:0], 22'd0};

  wire [26:0] pos_lead = acq_pos + {1'b0, acq_lead ? back1 : back0};
  wire        pos_late = acq_nominal && (pos_lead >= BLOCK_POS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back0    <= 26'd0;
      back1    <= 26'd0;
      load_pos <= 27'h0C0_0000;
    end else begin
      back0    <= back0_n;
      back1    <= back1_n;
      load_pos <= pos_late ? acq_pos : pos_lead;
    end
  end

  // --------------------------------------------------------------------------
  // Step of the fragment on fe_smp: the step the next fragment to be taken
  // captured at its raw sof, held from fe_sof_next to fe_eof
  // --------------------------------------------------------------------------
  reg         in_frag;
  wire        in_block = fe_sof | in_frag;
  reg  [23:0] step_frag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_frag <= 24'h80_0000;
    end else if (fe_sof_next || !in_block) begin
      step_frag <= step_sof;
    end
  end

  // --------------------------------------------------------------------------
  // Warm start within a command, and the loads held for the fragment
  // --------------------------------------------------------------------------
  localparam integer LANE_BITS = (LANES == 8) ? 3 : 2;
  localparam [11:0] COUNT_MAX = 12'hFFF;

  localparam integer TAKEN_W = 3;

  wire signed [27:0] integ;
  reg [TAKEN_W-1:0] taken;
  wire [TAKEN_W-1:0] taken_next = taken + {{(TAKEN_W - 1) {1'b0}}, fe_sof_next} -
      {{(TAKEN_W - 1) {1'b0}}, ld_sof};
  wire nco_new = taken != {TAKEN_W{1'b0}};
  reg signed [27:0] est_integ;
  reg est_ok;
  reg [7:0] warm_at;
  reg [11:0] frag_count;
  reg warm_go;
  reg signed [27:0] warm;
  reg warm_ok;
  reg sync_seen;

  wire [11:0] count_now = fe_sof ? 12'd0 : frag_count;
  wire go_now = fe_sof ? (!fe_sof_cmd && warm_ok) : warm_go;
  wire at_warm = (count_now == {4'd0, warm_at});
  wire warm_load = go_now && at_warm;
  wire signed [28:0] warm_gap = $signed({est_integ[27], est_integ}) - $signed({warm[27], warm});
  /* verilator lint_off UNUSEDSIGNAL */  // the blend lies between two 28-bit values
  wire signed [28:0] warm_mix = $signed({warm[27], warm}) + (warm_gap >>> 2);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [27:0] warm_integ = est_ok ? $unsigned(warm_mix[27:0]) : $unsigned(warm);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken      <= {TAKEN_W{1'b0}};
      est_integ  <= 28'sd0;
      est_ok     <= 1'b0;
      warm_at    <= 8'd0;
      frag_count <= 12'd0;
      warm_go    <= 1'b0;
      warm       <= 28'sd0;
      warm_ok    <= 1'b0;
      sync_seen  <= 1'b0;
    end else begin
      taken <= taken_next;
      if (fe_sof_next) begin
        est_integ <= $signed(acq_integ);
        est_ok    <= acq_integ_ok;
        warm_at   <= acq_centre[LANE_BITS+7:LANE_BITS];
      end
      frag_count <= (count_now == COUNT_MAX) ? COUNT_MAX : count_now + 12'd1;
      warm_go    <= go_now && !at_warm;
      // A fragment that ends before its own decisions arrive must not take
      // the sync mark of an earlier fragment for its own
      if (fe_eof) begin
        warm    <= integ;
        warm_ok <= (taken_next == {TAKEN_W{1'b0}}) && (sm_align || (sync_seen && !ld_sof));
      end
      sync_seen <= ld_sof ? 1'b0 : (sync_seen | sm_align);
    end
  end

  // --------------------------------------------------------------------------
  // NCO and loop filter
  // --------------------------------------------------------------------------
  wire [        23:0] e_mm;
  /* verilator lint_off UNUSEDSIGNAL */  // the testbench reads the registered positions
  wire [LANES*27-1:0] nco_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*27-1:0] nco_pos_n;
  wire [         3:0] nco_cnt;

  kkp_itr_nco #(
      .LANES(LANES)
  ) u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .step      (step_frag),
      .load      (fe_sof_next),
      .in_block  (in_block),
      .hold      (nco_new),
      .warm_load (warm_load),
      .warm_integ(warm_integ),
      .load_pos  (load_pos),
      .load_integ(acq_integ),
      .load_step (acq_step),
      .load_mul  (acq_mul),
      .e_mm      (e_mm),
      .kp        (kp),
      .ki        (ki),
      .nco_pos   (nco_pos),
      .nco_pos_n (nco_pos_n),
      .nco_cnt   (nco_cnt),
      .nco_step  (nco_step),
      .integ     (integ)
  );

  // --------------------------------------------------------------------------
  // Interpolators
  // --------------------------------------------------------------------------
  wire [READERS*LANES-1:0] era_r;
  reg  [        LANES-1:0] lane_on;

  genvar gr;
  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_reader
      kkp_itr_interp #(
          .LANES(LANES)
      ) u_interp (
          .clk    (clk),
          .fe_smp (fe_smp[gr*LANES*10+:LANES*10]),
          .fe_era (fe_era[gr*LANES+:LANES]),
          .pos_n  (nco_pos_n),
          .off_n  (gr == 0 ? off0_n : off1_n),
          .lane_on(lane_on),
          .bd_smp (bd_smp[gr*LANES*10+:LANES*10]),
          .bd_era (era_r[gr*LANES+:LANES])
      );
    end
  endgenerate

  reg [LANES-1:0] era_any;
  integer r;

  always @(*) begin
    era_any = {LANES{1'b0}};
    for (r = 0; r < READERS; r = r + 1) begin
      era_any = era_any | era_r[r*LANES+:LANES];
    end
  end

  // --------------------------------------------------------------------------
  // Baud stream markers
  // --------------------------------------------------------------------------
  reg        sof_wait;
  reg        cmd_wait;
  reg  [3:0] cnt_s1;
  reg        sof_s1;
  reg        cmd_s1;
  reg        eof_s1;

  wire [3:0] cnt_blk = in_block ? nco_cnt : 4'd0;
  wire       sof_any = fe_sof | sof_wait;
  wire       cmd_any = fe_sof ? fe_sof_cmd : cmd_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frag    <= 1'b0;
      sof_wait   <= 1'b0;
      cmd_wait   <= 1'b0;
      cnt_s1     <= 4'd0;
      sof_s1     <= 1'b0;
      cmd_s1     <= 1'b0;
      eof_s1     <= 1'b0;
      bd_cnt     <= 4'd0;
      bd_sof     <= 1'b0;
      bd_sof_cmd <= 1'b0;
      bd_eof     <= 1'b0;
    end else begin
      in_frag    <= in_block & ~fe_eof;
      sof_wait   <= sof_any & (cnt_blk == 4'd0) & ~fe_eof;
      cmd_wait   <= cmd_any;
      cnt_s1     <= cnt_blk;
      sof_s1     <= sof_any & (cnt_blk != 4'd0);
      cmd_s1     <= sof_any & (cnt_blk != 4'd0) & cmd_any;
      eof_s1     <= fe_eof & in_block;
      bd_cnt     <= cnt_s1;
      bd_sof     <= sof_s1;
      bd_sof_cmd <= cmd_s1;
      bd_eof     <= eof_s1;
    end
  end

  integer l;

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      lane_on[l] <= (l[3:0] < cnt_blk);
    end
  end

  // The interpolators mask their own output registers, so that the baud
  // outputs leave registers within the unit's output allowance.
  assign bd_era = era_any;

  // --------------------------------------------------------------------------
  // Loop errors from the decision stream
  // --------------------------------------------------------------------------
  kkp_itr_mm #(
      .LANES(LANES)
  ) u_mm (
      .clk     (clk),
      .rst_n   (rst_n),
      .disarm  (ld_eof),
      .hold    (nco_new),
      .acq_len (acq_len),
      .ld_cnt  (ld_cnt),
      .ld_smp  (ld_smp),
      .ld_dec  (ld_dec),
      .ld_ideal(ld_ideal),
      .ld_yg   (ld_yg),
      .ld_era  (ld_era),
      .ld_sof  (ld_sof),
      .e_mm    (e_mm),
      .gerr    (itr_gerr),
      .berr    (itr_berr),
      .acq_over(acq_over)
  );

endmodule
