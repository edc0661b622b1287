// ============================================================================
// kkp_servo.v : servo demodulator
// ============================================================================

module kkp_servo #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    // reader 0 at the ADC port
    input wire [LANES*8-1:0] adc_smp0,

    // servo commands and gate
    input  wire        ctl_sv_cmd_vld,
    output wire        ctl_sv_cmd_rdy,
    input  wire [15:0] ctl_sv_cmd_wedge,
    input  wire        ctl_sv_level,

    // registers
    /* verilator lint_off UNUSEDSIGNAL */  // reserved bits are ignored
    input wire [31:0] cfg_sv_sam,
    input wire [31:0] cfg_sv_win,
    input wire [31:0] cfg_sv_fmt,
    input wire [31:0] cfg_sv_burst,
    input wire [31:0] cfg_sv_rro,
    input wire [31:0] cfg_sv_rwin,
    input wire [31:0] cfg_sv_rmark,
    /* verilator lint_on UNUSEDSIGNAL */

    // result words
    output wire        m_servo_tvalid,
    input  wire        m_servo_tready,
    output wire [63:0] m_servo_tdata,
    output wire        m_servo_tlast
);

  `include "kkp_regs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer IW = 16;
  localparam integer C2_ROWS = 4;
  localparam integer GD_ROWS = 5;
  localparam integer C2_SAMPLES = C2_ROWS * LANES;
  localparam integer GD_SAMPLES = GD_ROWS * LANES;
  localparam [IW-1:0] ROW_STEP = LANES[IW-1:0];
  localparam [IW-1:0] C2_BACK = C2_SAMPLES[IW-1:0];
  localparam [IW-1:0] GD_BACK = GD_SAMPLES[IW-1:0];
  // Stages behind D see negative sample indices between wedges
  localparam [IW-1:0] BASE_IDLE = 16'hC000;
  localparam [4:0] RRO_BITS_MAX = 5'd16;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SEARCH = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_RRO = 2'd3;

  // ---------------------------------------------------------------------------
  // Command and wedge settings
  // ---------------------------------------------------------------------------
  reg         rdy_q;
  wire        take;
  reg  [15:0] wedge_q;
  reg  [15:0] pattern_q;
  reg  [15:0] threshold_q;
  reg  [11:0] win_start_q;
  reg  [11:0] win_end_q;
  reg  [ 4:0] gray_bits_q;
  reg  [ 1:0] period_q;
  reg  [ 7:0] conf_thr_q;
  reg  [ 7:0] gain_q;
  reg  [11:0] burst_offset_q;
  reg  [ 7:0] burst_length_q;
  reg  [ 8:0] burst_spacing_q;
  reg         rro_enable_q;
  reg  [ 4:0] rro_bits_q;
  reg  [15:0] rro_threshold_q;
  reg  [11:0] rro_start_q;
  reg  [11:0] rro_end_q;
  reg  [ 7:0] rro_pattern_q;
  wire        take_rro;
  wire [ 4:0] rro_bits_in;

  assign take = ctl_sv_cmd_vld && rdy_q;
  assign ctl_sv_cmd_rdy = rdy_q;
  assign take_rro = cfg_sv_rro[KKP_SV_RRO_EN];
  assign rro_bits_in = cfg_sv_rro[KKP_SV_RBITS_LSB+:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wedge_q         <= 16'd0;
      pattern_q       <= 16'd0;
      threshold_q     <= 16'd0;
      win_start_q     <= 12'd0;
      win_end_q       <= 12'd0;
      gray_bits_q     <= 5'd0;
      period_q        <= 2'd0;
      conf_thr_q      <= 8'd0;
      gain_q          <= 8'd0;
      burst_offset_q  <= 12'd0;
      burst_length_q  <= 8'd0;
      burst_spacing_q <= 9'd0;
      rro_enable_q    <= 1'b0;
      rro_bits_q      <= 5'd0;
      rro_threshold_q <= 16'd0;
      rro_start_q     <= 12'd0;
      rro_end_q       <= 12'd0;
      rro_pattern_q   <= 8'd0;
    end else if (take) begin
      wedge_q         <= ctl_sv_cmd_wedge;
      pattern_q       <= cfg_sv_sam[KKP_SV_PATTERN_LSB+:16];
      threshold_q     <= cfg_sv_sam[KKP_SV_THR_LSB+:16];
      win_start_q     <= cfg_sv_win[KKP_SV_START_LSB+:12];
      win_end_q       <= cfg_sv_win[KKP_SV_END_LSB+:12];
      gray_bits_q     <= cfg_sv_fmt[KKP_SV_GRAY_LSB+:5];
      period_q        <= cfg_sv_fmt[KKP_SV_PERIOD_LSB+:2];
      conf_thr_q      <= cfg_sv_fmt[KKP_SV_CONF_LSB+:8];
      gain_q          <= cfg_sv_fmt[KKP_SV_GAIN_LSB+:8];
      burst_offset_q  <= cfg_sv_burst[KKP_SV_BOFF_LSB+:12];
      burst_length_q  <= cfg_sv_burst[KKP_SV_BLEN_LSB+:8];
      burst_spacing_q <= cfg_sv_burst[KKP_SV_BSP_LSB+:9];
      rro_enable_q    <= take_rro;
      rro_threshold_q <= cfg_sv_rro[KKP_SV_RTHR_LSB+:16];
      rro_start_q     <= cfg_sv_rwin[KKP_SV_RSTART_LSB+:12];
      rro_end_q       <= cfg_sv_rwin[KKP_SV_REND_LSB+:12];
      rro_pattern_q   <= cfg_sv_rmark[KKP_SV_RPAT_LSB+:8];
      if (rro_bits_in == 5'd0) begin
        rro_bits_q <= 5'd1;
      end else if (rro_bits_in > RRO_BITS_MAX) begin
        rro_bits_q <= RRO_BITS_MAX;
      end else begin
        rro_bits_q <= rro_bits_in;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input, symbols and mark search
  // ---------------------------------------------------------------------------
  wire [     LANES*10-1:0] g_z;
  wire [     LANES*18-1:0] c2_corr;
  wire [     LANES*14-1:0] gd_dibit;
  wire [(56+LANES)*13-1:0] s_recent;
  reg  [           IW-1:0] base_q;
  wire [           IW-1:0] c2_base;
  wire [           IW-1:0] gd_base;
  reg  [              1:0] state_q;
  wire                     mark_found;
  wire                     mark_missing;
  wire [           IW-1:0] mark_position;

  assign c2_base = base_q - C2_BACK;
  assign gd_base = base_q - GD_BACK;

  kkp_servo_in #(
      .LANES(LANES)
  ) u_in (
      .clk     (clk),
      .rst_n   (rst_n),
      .adc_smp0(adc_smp0),
      .start   (take),
      .gain    (gain_q),
      .g_z     (g_z)
  );

  kkp_servo_sym #(
      .LANES(LANES)
  ) u_sym (
      .clk     (clk),
      .rst_n   (rst_n),
      .g_z     (g_z),
      .pattern (pattern_q),
      .c2_corr (c2_corr),
      .gd_dibit(gd_dibit),
      .s_recent(s_recent)
  );

  kkp_servo_mark #(
      .LANES(LANES)
  ) u_mark (
      .clk      (clk),
      .rst_n    (rst_n),
      .c2_corr  (c2_corr),
      .c2_base  (c2_base),
      .win_start({4'd0, win_start_q}),
      .win_end  ({4'd0, win_end_q}),
      .threshold(threshold_q),
      .start    (take),
      .searching(state_q == ST_SEARCH),
      .found    (mark_found),
      .missing  (mark_missing),
      .position (mark_position)
  );

  // ---------------------------------------------------------------------------
  // Gray code and bursts
  // ---------------------------------------------------------------------------
  reg  [IW-1:0] position_q;
  reg           load_q;
  wire [  15:0] track;
  wire [   7:0] confidence;
  wire          low_conf;
  wire          acc_done;
  wire [   1:0] acc_burst;
  wire [  24:0] acc_i;
  wire [  24:0] acc_q;
  wire          amp_vld;
  wire [   1:0] amp_burst;
  wire [  25:0] amp;

  kkp_servo_gray #(
      .LANES(LANES)
  ) u_gray (
      .clk       (clk),
      .rst_n     (rst_n),
      .gd_dibit  (gd_dibit),
      .gd_base   (gd_base),
      .start     (take),
      .enable    (state_q == ST_DATA),
      .position  (position_q),
      .gray_bits (gray_bits_q),
      .conf_thr  (conf_thr_q),
      .track     (track),
      .confidence(confidence),
      .low_conf  (low_conf)
  );

  kkp_servo_dft #(
      .LANES(LANES)
  ) u_dft (
      .clk          (clk),
      .rst_n        (rst_n),
      .g_z          (g_z),
      .d_base       (base_q),
      .start        (take),
      .load         (load_q),
      .position     (position_q),
      .burst_offset (burst_offset_q),
      .burst_length (burst_length_q),
      .burst_spacing(burst_spacing_q),
      .period       (period_q),
      .acc_done     (acc_done),
      .acc_burst    (acc_burst),
      .acc_i        (acc_i),
      .acc_q        (acc_q)
  );

  kkp_servo_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_vld   (acc_done),
      .in_burst (acc_burst),
      .in_i     (acc_i),
      .in_q     (acc_q),
      .out_vld  (amp_vld),
      .out_burst(amp_burst),
      .out_amp  (amp)
  );

  // ---------------------------------------------------------------------------
  // RRO field
  // ---------------------------------------------------------------------------
  wire        rro_open;
  wire        rro_ending;
  wire        rro_vld;
  wire [63:0] rro_word;

  kkp_servo_rro #(
      .LANES(LANES)
  ) u_rro (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_recent     (s_recent),
      .c2_base      (c2_base),
      .gd_dibit     (gd_dibit),
      .gd_base      (gd_base),
      .start        (take),
      .start_open   (take_rro),
      .load         (load_q),
      .position     (position_q),
      .servo_missing(mark_missing),
      .gate_level   (ctl_sv_level),
      .bits         (rro_bits_q),
      .threshold    (rro_threshold_q),
      .win_start    (rro_start_q),
      .win_end      (rro_end_q),
      .pattern      (rro_pattern_q),
      .conf_thr     (conf_thr_q),
      .wedge        (wedge_q),
      .open         (rro_open),
      .ending       (rro_ending),
      .word_vld     (rro_vld),
      .word         (rro_word)
  );

  // ---------------------------------------------------------------------------
  // Wedge control
  // ---------------------------------------------------------------------------
  // The PES part of a wedge ends with the mark missing or with burst D's
  // amplitude. An RRO field still open then keeps the wedge in ST_RRO.
  wire       last_amp;
  wire       inject;
  wire       room_next;
  reg  [1:0] state_next;

  assign last_amp = amp_vld && (amp_burst == 2'd3) && (state_q == ST_DATA);
  assign inject   = mark_missing || last_amp;

  always @(*) begin
    state_next = state_q;
    case (state_q)
      ST_IDLE: begin
        if (take) begin
          state_next = ST_SEARCH;
        end
      end
      ST_SEARCH: begin
        if (mark_found) begin
          state_next = ST_DATA;
        end else if (mark_missing) begin
          state_next = ST_IDLE;
        end
      end
      ST_DATA: begin
        if (last_amp) begin
          state_next = (rro_open && !rro_ending) ? ST_RRO : ST_IDLE;
        end
      end
      ST_RRO: begin
        if (rro_ending) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      base_q     <= BASE_IDLE;
      position_q <= {IW{1'b0}};
      load_q     <= 1'b0;
      rdy_q      <= 1'b0;
    end else begin
      state_q <= state_next;
      load_q  <= mark_found;
      rdy_q   <= (state_next == ST_IDLE) && room_next;
      if (take) begin
        base_q <= {IW{1'b0}};
      end else if (state_next == ST_IDLE) begin
        base_q <= BASE_IDLE;
      end else begin
        base_q <= base_q + ROW_STEP;
      end
      if (mark_found) begin
        position_q <= mark_position;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PES and result queue
  // ---------------------------------------------------------------------------
  wire        pes_vld;
  wire [63:0] pes_word;
  wire        pes_last;

  kkp_servo_pes u_pes (
      .clk         (clk),
      .rst_n       (rst_n),
      .amp_vld     (amp_vld),
      .amp_burst   (amp_burst),
      .amp         (amp),
      .inject      (inject),
      .tok_missing (mark_missing),
      .tok_wedge   (wedge_q),
      .tok_track   (track),
      .tok_conf    (confidence),
      .tok_low_conf(low_conf),
      .tok_last    (!rro_enable_q),
      .word_vld    (pes_vld),
      .word        (pes_word),
      .word_last   (pes_last)
  );

  kkp_servo_outq u_outq (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .pes_vld       (pes_vld),
      .pes_word      (pes_word),
      .pes_last      (pes_last),
      .rro_vld       (rro_vld),
      .rro_word      (rro_word),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready),
      .m_servo_tdata (m_servo_tdata),
      .m_servo_tlast (m_servo_tlast),
      .room_next     (room_next)
  );

endmodule
