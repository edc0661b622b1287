// ============================================================================
// kkp_fe.v : front end of one reader
// ============================================================================

module kkp_fe #(
    parameter integer LANES = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                adc_vld,
    input  wire [ LANES*8-1:0] adc_smp,
    input  wire                ctl_rd_gate,
    input  wire                ctl_rd_cmd_first,
    /* verilator lint_off UNUSEDSIGNAL */  // registers arrive whole and the unit reads only its fields
    input  wire [        31:0] cfg_ta_thr,
    input  wire [        31:0] cfg_ta_guard,
    input  wire [        31:0] cfg_fe_cfg,
    input  wire [        31:0] cfg_loop_gain,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        13:0] itr_acq_dc,
    input  wire                itr_acq_dc_ok,
    input  wire [        15:0] itr_acq_gain,
    input  wire                itr_acq_gain_ok,
    input  wire [        11:0] itr_gerr,
    input  wire [        11:0] itr_berr,
    input  wire                itr_trk,
    output wire                fe_vld,
    output wire [LANES*10-1:0] fe_smp,
    output wire [   LANES-1:0] fe_era,
    output wire                fe_sof,
    output wire                fe_sof_cmd,
    output wire                fe_eof,
    output wire                fe_sof_next,
    output wire [ LANES*8-1:0] fe_raw_smp,
    output wire [   LANES-1:0] fe_raw_ext,
    output wire                fe_raw_sof,
    output wire                fe_raw_gate
);

  `include "kkp_defs.vh"

  localparam integer DLY = KKP_DLY_SAMPLES / LANES + KKP_DLY_EXTRA;

  // --------------------------------------------------------------------------
  // R: input registers and fragment start
  // --------------------------------------------------------------------------
  reg [LANES*8-1:0] smp_r;
  reg               vld_r;
  reg               gate_r;
  reg               cmd_r;
  reg               gate_prev;

  always @(posedge clk) begin
    smp_r <= adc_smp;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_r     <= 1'b0;
      gate_r    <= 1'b0;
      cmd_r     <= 1'b0;
      gate_prev <= 1'b0;
    end else begin
      vld_r     <= adc_vld;
      gate_r    <= ctl_rd_gate;
      cmd_r     <= ctl_rd_cmd_first;
      gate_prev <= gate_r;
    end
  end

  wire sof_r = gate_r & ~gate_prev;

  // --------------------------------------------------------------------------
  // T1 to A: asperity detector
  // --------------------------------------------------------------------------
  wire [3:0] side_a;
  wire [8:0] ta_span = {1'b0, cfg_ta_guard[7:0]} + {4'd0, cfg_ta_guard[12:8]};

  kkp_fe_ta #(
      .LANES (LANES),
      .SIDE_W(4)
  ) u_ta (
      .clk    (clk),
      .rst_n  (rst_n),
      .r_smp  (smp_r),
      .r_side ({vld_r, cmd_r & sof_r, sof_r, gate_r}),
      .ta_thr (cfg_ta_thr[10:0]),
      .ta_span(ta_span),
      .a_smp  (fe_raw_smp),
      .a_side (side_a),
      .a_ext  (fe_raw_ext)
  );

  assign fe_raw_gate = side_a[0];
  assign fe_raw_sof  = side_a[1];

  // --------------------------------------------------------------------------
  // D: delay line
  // --------------------------------------------------------------------------
  wire [LANES*8-1:0] d_smp;
  wire [  LANES-1:0] d_era;
  wire               d_gate;
  wire               d_sof;
  wire               d_cmd;
  wire               d_eof;
  wire               d_vld;

  kkp_fe_dly #(
      .LANES(LANES),
      .DLY  (DLY)
  ) u_dly (
      .clk   (clk),
      .rst_n (rst_n),
      .a_smp (fe_raw_smp),
      .a_ext (fe_raw_ext),
      .a_gate(side_a[0]),
      .a_sof (side_a[1]),
      .a_cmd (side_a[2]),
      .a_vld (side_a[3]),
      .ta_gb (cfg_ta_guard[12:8]),
      .d_smp (d_smp),
      .d_era (d_era),
      .d_gate(d_gate),
      .d_sof (d_sof),
      .d_cmd (d_cmd),
      .d_eof (d_eof),
      .d_vld (d_vld)
  );

  // --------------------------------------------------------------------------
  // F1 to F7: corrections
  // --------------------------------------------------------------------------
  kkp_fe_corr #(
      .LANES(LANES)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .d_smp      (d_smp),
      .d_era      (d_era),
      .d_gate     (d_gate),
      .d_sof      (d_sof),
      .d_cmd      (d_cmd),
      .d_eof      (d_eof),
      .d_vld      (d_vld),
      .asym       (cfg_fe_cfg[7:0]),
      .kdc        (cfg_fe_cfg[11:8]),
      .kbl        (cfg_fe_cfg[15:12]),
      .kg         (itr_trk ? cfg_loop_gain[27:24] : cfg_loop_gain[23:20]),
      .acq_dc     (itr_acq_dc),
      .acq_dc_ok  (itr_acq_dc_ok),
      .acq_gain   (itr_acq_gain),
      .acq_gain_ok(itr_acq_gain_ok),
      .gerr       (itr_gerr),
      .berr       (itr_berr),
      .fe_vld     (fe_vld),
      .fe_smp     (fe_smp),
      .fe_era     (fe_era),
      .fe_sof     (fe_sof),
      .fe_sof_cmd (fe_sof_cmd),
      .fe_eof     (fe_eof),
      .fe_sof_next(fe_sof_next)
  );

endmodule
