// ============================================================================
// itr_chain.sv : front ends, timing recovery, detector and gearbox
// ============================================================================

module itr_chain #(
    parameter int READERS = 2,
    parameter int LANES   = 8,
    parameter bit REAL_EQ = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [READERS*LANES*8-1:0] adc_smp,
    input  logic                       gate,
    input  logic                       cmd_first,
    input  logic [               31:0] cfg_ta_thr,
    input  logic [               31:0] cfg_ta_guard,
    input  logic [               31:0] cfg_fe_cfg,
    input  logic [               31:0] cfg_loop_gain,
    input  logic [               31:0] cfg_skew,
    input  logic [              255:0] zone,
    input  logic [               23:0] ratio,
    input  logic                       sm_track,
    input  logic                       sm_align
);

  import "DPI-C" function real src_eq_tap(input int k);
  import "DPI-C" function int src_eq_target_code(input int k);

  localparam int EQ_TAPS = 12;
  localparam int LD_CYCLES = READERS == 1 ? 4 : 5;  // 1 or 2 equalizer + 3 detector cycles
  localparam int LD_BAUDS = 8;  // 3 precursor + 5 look-ahead bauds
  localparam int DEPTH = 8192;

  // --------------------------------------------------------------------------
  // Front ends
  // --------------------------------------------------------------------------
  logic [READERS*LANES*10-1:0] fe_smp;
  logic [   READERS*LANES-1:0] fe_era;
  logic [READERS*LANES*8-1:0] fe_raw_smp;
  logic [   READERS*LANES-1:0] fe_raw_ext;
  logic [READERS-1:0] fe_vld, fe_sof, fe_sof_cmd, fe_eof, fe_sof_next, fe_raw_sof, fe_raw_gate;
  logic [READERS*14-1:0] acq_dc;
  logic [READERS-1:0] acq_dc_ok, acq_gain_ok;
  logic [READERS*16-1:0] acq_gain;
  logic acq_rdy, itr_trk;
  logic [11:0] gerr, berr;

  for (genvar r = 0; r < READERS; r++) begin : g_fe
    kkp_fe #(
        .LANES(LANES)
    ) u_fe (
        .clk             (clk),
        .rst_n           (rst_n),
        .adc_vld         (1'b1),
        .adc_smp         (adc_smp[r*LANES*8+:LANES*8]),
        .ctl_rd_gate     (gate),
        .ctl_rd_cmd_first(cmd_first),
        .cfg_ta_thr      (cfg_ta_thr),
        .cfg_ta_guard    (cfg_ta_guard),
        .cfg_fe_cfg      (cfg_fe_cfg),
        .cfg_loop_gain   (cfg_loop_gain),
        .itr_acq_dc      (acq_dc[r*14+:14]),
        .itr_acq_dc_ok   (acq_dc_ok[r]),
        .itr_acq_gain    (acq_gain[r*16+:16]),
        .itr_acq_gain_ok (acq_gain_ok[r]),
        .itr_gerr        (gerr),
        .itr_berr        (berr),
        .itr_trk         (itr_trk),
        .fe_vld          (fe_vld[r]),
        .fe_smp          (fe_smp[r*LANES*10+:LANES*10]),
        .fe_era          (fe_era[r*LANES+:LANES]),
        .fe_sof          (fe_sof[r]),
        .fe_sof_cmd      (fe_sof_cmd[r]),
        .fe_eof          (fe_eof[r]),
        .fe_sof_next     (fe_sof_next[r]),
        .fe_raw_smp      (fe_raw_smp[r*LANES*8+:LANES*8]),
        .fe_raw_ext      (fe_raw_ext[r*LANES+:LANES]),
        .fe_raw_sof      (fe_raw_sof[r]),
        .fe_raw_gate     (fe_raw_gate[r])
    );
  end

  // --------------------------------------------------------------------------
  // Timing recovery
  // --------------------------------------------------------------------------
  logic [3:0] bd_cnt;
  logic [READERS*LANES*10-1:0] bd_smp;
  logic [LANES-1:0] bd_era;
  logic bd_sof, bd_sof_cmd, bd_eof;

  logic [3:0] ld_cnt;
  logic [LANES*8-1:0] ld_smp, ld_ideal;
  logic [LANES-1:0] ld_dec, ld_era;
  logic [LANES*48-1:0] ld_yg;
  logic ld_sof, ld_sof_cmd, ld_eof;

  kkp_itr #(
      .READERS(READERS),
      .LANES  (LANES)
  ) u_itr (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_zone       (zone),
      .ctl_ratio      (ratio),
      .cfg_loop_gain  (cfg_loop_gain),
      .cfg_skew       (cfg_skew),
      .cfg_fe_cfg     (cfg_fe_cfg),
      .cfg_ta_guard   (cfg_ta_guard),
      .fe_smp         (fe_smp),
      .fe_era         (fe_era),
      .fe_sof         (fe_sof[0]),
      .fe_sof_cmd     (fe_sof_cmd[0]),
      .fe_eof         (fe_eof[0]),
      .fe_sof_next    (fe_sof_next[0]),
      .fe_raw_smp     (fe_raw_smp),
      .fe_raw_ext     (fe_raw_ext),
      .fe_raw_sof     (fe_raw_sof[0]),
      .fe_raw_gate    (fe_raw_gate[0]),
      .ld_cnt         (ld_cnt),
      .ld_smp         (ld_smp),
      .ld_dec         (ld_dec),
      .ld_ideal       (ld_ideal),
      .ld_yg          (ld_yg),
      .ld_era         (ld_era),
      .ld_sof         (ld_sof),
      .ld_eof         (ld_eof),
      .sm_track       (sm_track),
      .sm_align       (sm_align),
      .bd_cnt         (bd_cnt),
      .bd_smp         (bd_smp),
      .bd_era         (bd_era),
      .bd_sof         (bd_sof),
      .bd_sof_cmd     (bd_sof_cmd),
      .bd_eof         (bd_eof),
      .itr_acq_dc     (acq_dc),
      .itr_acq_dc_ok  (acq_dc_ok),
      .itr_acq_gain   (acq_gain),
      .itr_acq_gain_ok(acq_gain_ok),
      .itr_acq_rdy    (acq_rdy),
      .itr_gerr       (gerr),
      .itr_berr       (berr),
      .itr_trk        (itr_trk)
  );

  // --------------------------------------------------------------------------
  // Equalizer and loop detector: the units themselves, or a stand-in
  // --------------------------------------------------------------------------
  // Counts and markers leave LD_CYCLES after the baud stream, and the bauds
  // lag by LD_BAUDS, as the decision stream does.
  real eq_tap[EQ_TAPS];
  real bval[DEPTH];
  bit  bera[DEPTH];
  int  bdec[DEPTH];
  longint nin, nout;
  int  dly_cnt[LD_CYCLES-1];
  bit  dly_sof[LD_CYCLES-1], dly_cmd[LD_CYCLES-1], dly_eof[LD_CYCLES-1];
  int  decided;

  function automatic real baud_at(longint m);
    if (m < 0) return 0.0;
    return bval[m%DEPTH];
  endfunction

  function automatic int sat8(real v);
    int q = int'(v);
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    return q;
  endfunction

  logic [255:0] eq_zone;
  logic [3:0] eq_cnt;
  logic [LANES*8-1:0] eq_smp;
  logic [LANES-1:0] eq_era;
  logic eq_sof, eq_sof_cmd, eq_eof, eq_mse_vld;
  logic [23:0] eq_tgt;
  logic [15:0] eq_mse;

  // Seeds from the least-squares design and its target, adaptation frozen,
  // so the real units stand where the stand-in did
  function automatic logic [7:0] seed_code(int k);
    int q;
    q = $rtoi($floor(64.0 * src_eq_tap(k) / READERS + 0.5));
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    return 8'(q);
  endfunction

  always_comb begin
    eq_zone = zone;
    eq_zone[28] = 1'b1;
    eq_zone[32+:24] = {8'(src_eq_target_code(2)), 8'(src_eq_target_code(1)), 8'(src_eq_target_code(0))};
    for (int r = 0; r < READERS; r++)
      for (int k = 0; k < EQ_TAPS; k++) eq_zone[(r!=0?160 : 64)+8*k+:8] = seed_code(k);
  end

  if (REAL_EQ) begin : g_real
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
        .ctl_zone    (eq_zone),
        .ctl_rd_gate (gate),
        .ctl_rd_cmd_first(cmd_first),
        .cfg_lms_gain(32'd0),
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
  end else begin : g_standin
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < EQ_TAPS; k++) eq_tap[k] = src_eq_tap(k);
        nin  = 0;
        nout = -LD_BAUDS;
        decided = 0;
        for (int k = 0; k < LD_CYCLES - 1; k++) begin
          dly_cnt[k] = 0;
          dly_sof[k] = 0;
          dly_cmd[k] = 0;
          dly_eof[k] = 0;
        end
        ld_cnt     <= '0;
        ld_smp     <= '0;
        ld_ideal   <= '0;
        ld_dec     <= '0;
        ld_era     <= '0;
        ld_yg      <= '0;
        ld_sof     <= 1'b0;
        ld_sof_cmd <= 1'b0;
        ld_eof     <= 1'b0;
      end else begin
        int n;
        logic [3:0] cnt_o;
        logic [LANES*8-1:0] smp_o, ideal_o;
        logic [LANES-1:0] dec_o, era_o;
        logic [LANES*48-1:0] yg_o;

        // bauds in
        for (int k = 0; k < LANES; k++) begin
          if (k < bd_cnt) begin
            real v;
            bit e;
            v = 0.0;
            e = bd_era[k];
            for (int r = 0; r < READERS; r++) v += $signed(bd_smp[(r*LANES+k)*10+:10]);
            bval[nin%DEPTH] = v / READERS;
            bera[nin%DEPTH] = e;
            nin++;
          end
        end

        // decided bauds out
        n = dly_cnt[LD_CYCLES-2];
        cnt_o = 4'(n);
        smp_o = '0;
        ideal_o = '0;
        dec_o = '0;
        era_o = '0;
        yg_o = '0;
        for (int k = 0; k < n; k++) begin
          longint m;
          real y;
          int yq, a, a2, ideal;
          m = nout;
          y = 0.0;
          for (int i = 0; i < EQ_TAPS; i++) y += eq_tap[i] * baud_at(m + 3 - i);
          yq = sat8(y);
          a2 = (m >= 2) ? bdec[(m-2)%DEPTH] : -1;
          if (yq > 32) a = 1;
          else if (yq < -32) a = -1;
          else a = a2;
          if (m >= 0) bdec[m%DEPTH] = a;
          ideal = 32 * (a - a2);
          smp_o[k*8+:8] = 8'(yq);
          ideal_o[k*8+:8] = 8'(ideal);
          dec_o[k] = (a > 0);
          era_o[k] = (m >= 0) ? bera[m%DEPTH] : 1'b0;
          yg_o[k*48+:16] = 16'(yq * 32);
          yg_o[k*48+16+:16] = 16'(0);
          yg_o[k*48+32+:16] = 16'(-yq * 32);
          nout++;
          decided++;
        end
        ld_cnt     <= cnt_o;
        ld_smp     <= smp_o;
        ld_ideal   <= ideal_o;
        ld_dec     <= dec_o;
        ld_era     <= era_o;
        ld_yg      <= yg_o;
        ld_sof     <= dly_sof[LD_CYCLES-2];
        ld_sof_cmd <= dly_cmd[LD_CYCLES-2];
        ld_eof     <= dly_eof[LD_CYCLES-2];

        for (int k = LD_CYCLES - 2; k > 0; k--) begin
          dly_cnt[k] = dly_cnt[k-1];
          dly_sof[k] = dly_sof[k-1];
          dly_cmd[k] = dly_cmd[k-1];
          dly_eof[k] = dly_eof[k-1];
        end
        dly_cnt[0] = bd_cnt;
        dly_sof[0] = bd_sof;
        dly_cmd[0] = bd_sof_cmd;
        dly_eof[0] = bd_eof;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gearbox
  // --------------------------------------------------------------------------
  logic pk_vld, pk_sof, pk_sof_cmd, pk_eof;
  logic [3:0] pk_cnt;
  logic [LANES*8-1:0] pk_smp;
  logic [LANES-1:0] pk_dec, pk_era;

  kkp_gbox #(
      .LANES(LANES)
  ) u_gbox (
      .clk       (clk),
      .rst_n     (rst_n),
      .ld_cnt    (ld_cnt),
      .ld_smp    (ld_smp),
      .ld_dec    (ld_dec),
      .ld_era    (ld_era),
      .ld_sof    (ld_sof),
      .ld_sof_cmd(ld_sof_cmd),
      .ld_eof    (ld_eof),
      .pk_vld    (pk_vld),
      .pk_cnt    (pk_cnt),
      .pk_smp    (pk_smp),
      .pk_dec    (pk_dec),
      .pk_era    (pk_era),
      .pk_sof    (pk_sof),
      .pk_sof_cmd(pk_sof_cmd),
      .pk_eof    (pk_eof)
  );

endmodule
