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

    // servo commands
    input  wire        ctl_sv_cmd_vld,
    output wire        ctl_sv_cmd_rdy,
    input  wire [15:0] ctl_sv_cmd_wedge,

    // registers
    /* verilator lint_off UNUSEDSIGNAL */  // reserved bits are ignored
    input wire [31:0] cfg_sv_sam,
    input wire [31:0] cfg_sv_win,
    input wire [31:0] cfg_sv_fmt,
    input wire [31:0] cfg_sv_burst,
    /* verilator lint_on UNUSEDSIGNAL */

    // result words
    output wire        m_servo_tvalid,
    input  wire        m_servo_tready,
    output wire [63:0] m_servo_tdata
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
  localparam [1:0] OUT_MAX = 2'd2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SEARCH = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;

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

  assign take = ctl_sv_cmd_vld && rdy_q;
  assign ctl_sv_cmd_rdy = rdy_q;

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
    end
  end

  // ---------------------------------------------------------------------------
  // Input, symbols and mark search
  // ---------------------------------------------------------------------------
  wire [LANES*10-1:0] g_z;
  wire [LANES*18-1:0] c2_corr;
  wire [LANES*14-1:0] gd_dibit;
  reg  [      IW-1:0] base_q;
  wire [      IW-1:0] c2_base;
  wire [      IW-1:0] gd_base;
  reg  [         1:0] state_q;
  wire                mark_found;
  wire                mark_missing;
  wire [      IW-1:0] mark_position;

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
      .gd_dibit(gd_dibit)
  );

  kkp_servo_mark #(
      .LANES(LANES)
  ) u_mark (
      .clk      (clk),
      .rst_n    (rst_n),
      .c2_corr  (c2_corr),
      .c2_base  (c2_base),
      .win_start(win_start_q),
      .win_end  (win_end_q),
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
  // Wedge control
  // ---------------------------------------------------------------------------
  wire       last_amp;
  wire       inject;
  wire       pop;
  reg  [1:0] state_next;
  reg  [1:0] out_cnt_q;
  wire [1:0] out_cnt_next;

  assign last_amp = amp_vld && (amp_burst == 2'd3) && (state_q == ST_DATA);
  assign inject = mark_missing || last_amp;
  assign out_cnt_next = out_cnt_q + {1'b0, inject} - {1'b0, pop};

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
      out_cnt_q  <= 2'd0;
      rdy_q      <= 1'b0;
    end else begin
      state_q   <= state_next;
      load_q    <= mark_found;
      out_cnt_q <= out_cnt_next;
      rdy_q     <= (state_next == ST_IDLE) && (out_cnt_next < OUT_MAX);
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
  wire        word_vld;
  wire [63:0] word;
  /* verilator lint_off UNUSEDSIGNAL */  // the credit count keeps the queue from filling
  wire        queue_rdy;
  wire [ 1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .word_vld    (word_vld),
      .word        (word)
  );

  kkp_fifo #(
      .WIDTH(64),
      .DEPTH(2)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (word_vld),
      .in_rdy  (queue_rdy),
      .in_data (word),
      .out_vld (m_servo_tvalid),
      .out_rdy (m_servo_tready),
      .out_data(m_servo_tdata),
      .level   (queue_level)
  );

  assign pop = m_servo_tvalid && m_servo_tready;

endmodule
