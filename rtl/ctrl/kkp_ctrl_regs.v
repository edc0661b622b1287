// ============================================================================
// kkp_ctrl_regs.v : register file, zone table and interrupt
// ============================================================================

module kkp_ctrl_regs #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer SLOTS   = 4,
    parameter integer QDEPTH  = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    // Register access from the bridge
    input  wire         reg_start,
    input  wire [ 46:0] reg_req,
    output reg          reg_done,
    output reg  [ 32:0] reg_rsp,
    // Zone table read for dispatch
    input  wire         zone_req,
    input  wire [  5:0] zone_idx,
    output wire [255:0] zone_rdata,
    output reg          zone_ok,
    output wire [ 23:0] zone_ratio,
    // Configuration to the units
    output reg  [ 31:0] cfg_ta_thr,
    output reg  [ 31:0] cfg_ta_guard,
    output reg  [ 31:0] cfg_sm_cfg,
    output reg  [ 31:0] cfg_sm_win,
    output reg  [ 31:0] cfg_loop_gain,
    output reg  [ 31:0] cfg_lms_gain,
    output reg  [ 31:0] cfg_skew,
    output reg  [ 31:0] cfg_dec_cfg,
    output reg  [ 31:0] cfg_fe_cfg,
    output reg  [ 31:0] cfg_pcomp,
    output reg          cfg_np_wr,
    output reg  [ 31:0] cfg_np_idx,
    output reg  [ 31:0] cfg_np_data,
    output reg  [ 31:0] cfg_sv_sam,
    output reg  [ 31:0] cfg_sv_win,
    output reg  [ 31:0] cfg_sv_fmt,
    output reg  [ 31:0] cfg_sv_burst,
    output reg  [ 31:0] cfg_sv_rro,
    output reg  [ 31:0] cfg_sv_rwin,
    output reg  [ 31:0] cfg_sv_rmark,
    // Controls
    output reg          abort_req,
    output reg  [ 31:0] timeout_cycles,
    output reg  [ 15:0] snr_thr,
    output reg          stat_clr,
    output reg          stat_snap,
    output reg          av_clr,
    // Events and state
    input  wire [  1:0] ev_gate_rw,
    input  wire         ev_gate_servo,
    input  wire         ev_cmd_illegal,
    input  wire         ev_opcode,
    input  wire         ev_timeout,
    input  wire         ev_aborted_sector,
    input  wire         ev_abort_done,
    input  wire         ev_fail,
    input  wire [  3:0] st_outstanding,
    input  wire [  3:0] st_queued,
    input  wire [  2:0] st_servo,
    input  wire         st_active,
    input  wire         st_active_write,
    input  wire         st_aborting,
    // Statistics snapshot
    input  wire [ 31:0] snap_ok,
    input  wire [ 31:0] snap_fail,
    input  wire [ 31:0] snap_snr,
    input  wire [511:0] snap_hist,
    // Averaging store
    input  wire [  3:0] av_reads,
    input  wire [ 47:0] av_lba,
    input  wire         av_clr_pend,
    // Interrupt
    output reg          irq
);

  /* verilator lint_off UNUSEDPARAM */  // shared constant files, only some of them are used here
  `include "kkp_defs.vh"
  `include "kkp_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [31:0] ID_VALUE = {KKP_ID_CODE, KKP_RELEASE_MAJOR, KKP_RELEASE_MINOR};
  localparam [31:0] BUILD_VALUE = {QDEPTH[7:0], SLOTS[7:0], LANES[7:0], READERS[7:0]};

  localparam integer IRQ_W = 5;
  localparam integer IRQ_GATE = 0;
  localparam integer IRQ_CMD = 1;
  localparam integer IRQ_TIMEOUT = 2;
  localparam integer IRQ_ABORT = 3;
  localparam integer IRQ_FAIL = 4;

  localparam integer ACC_W = 3;
  localparam [ACC_W-1:0] ACC_IDLE = 3'd0;
  localparam [ACC_W-1:0] ACC_EXEC = 3'd1;
  localparam [ACC_W-1:0] ACC_ZONE = 3'd2;
  localparam [ACC_W-1:0] ACC_ZREAD = 3'd3;
  localparam [ACC_W-1:0] ACC_RATIO = 3'd4;

  // ===========================================================================
  // Access sequencing
  // ===========================================================================
  reg  [ACC_W-1:0] acc_state_q;
  reg              acc_write_q;
  reg  [      9:0] acc_word_q;
  reg  [     31:0] acc_wdata_q;
  reg  [      3:0] acc_strb_q;

  wire [     31:0] byte_mask;
  wire [     31:0] wbits;
  reg              hit;
  reg  [     31:0] rvalue;

  assign byte_mask = {
    {8{acc_strb_q[3]}}, {8{acc_strb_q[2]}}, {8{acc_strb_q[1]}}, {8{acc_strb_q[0]}}
  };
  assign wbits = acc_wdata_q & byte_mask;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_bits;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | new_bits;
    end
  endfunction

  wire exec_write;
  wire zone_cmd_write;

  assign exec_write = (acc_state_q == ACC_EXEC) && acc_write_q;
  assign zone_cmd_write = exec_write && (acc_word_q == KKP_R_ZONE_CMD[11:2]);

  // ===========================================================================
  // Zone table
  // ===========================================================================
  reg  [ 31:0] zone_w_q        [0:7];
  reg  [ 63:0] zone_valid_q;
  reg  [  5:0] zone_cmd_idx_q;
  reg          zone_cmd_read_q;
  wire         ram_en;
  wire         ram_we;
  wire [  5:0] ram_addr;
  wire [255:0] ram_wdata;
  wire         acc_ram;
  wire         entry_ok;

  assign acc_ram = (acc_state_q == ACC_ZONE) && !zone_req;
  assign ram_en = zone_req || acc_ram;
  assign ram_we = !zone_req && !zone_cmd_read_q;
  assign ram_addr = zone_req ? zone_idx : zone_cmd_idx_q;
  assign ram_wdata = {
    zone_w_q[7],
    zone_w_q[6],
    zone_w_q[5],
    zone_w_q[4],
    zone_w_q[3],
    zone_w_q[2],
    zone_w_q[1],
    zone_w_q[0]
  };

  // Valid bit, legal step and a budget are all needed
  assign entry_ok = zone_w_q[0][KKP_Z_VALID] &&
      (zone_w_q[0][KKP_Z_STEP_LSB+:24] >= KKP_STEP_MIN) &&
      (zone_w_q[0][KKP_Z_STEP_LSB+:24] <= KKP_STEP_MAX) &&
      (zone_w_q[0][KKP_Z_BUDGET_LSB+:4] != 4'd0);

  kkp_ram_sp #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_zone_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(zone_rdata)
  );

  // Ratio of each entry, formed before the entry is stored
  wire                   ratio_start;
  wire                   ratio_done;
  wire [KKP_RATIO_W-1:0] ratio_value;

  assign ratio_start = zone_cmd_write && !wbits[8];

  kkp_ctrl_ratio u_ratio (
      .clk  (clk),
      .rst_n(rst_n),
      .start(ratio_start),
      .step (zone_w_q[0][KKP_Z_STEP_LSB+:KKP_STEP_W]),
      .done (ratio_done),
      .ratio(ratio_value)
  );

  kkp_ram_sp #(
      .WIDTH(KKP_RATIO_W),
      .DEPTH(64)
  ) u_ratio_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ratio_value),
      .rdata(zone_ratio)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zone_ok      <= 1'b0;
      zone_valid_q <= 64'd0;
    end else begin
      if (zone_req) begin
        zone_ok <= zone_valid_q[zone_idx];
      end
      if (acc_ram && !zone_cmd_read_q) begin
        zone_valid_q[zone_cmd_idx_q] <= entry_ok;
      end
    end
  end

  // ===========================================================================
  // Access state machine
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q <= ACC_IDLE;
      reg_done    <= 1'b0;
      reg_rsp     <= 33'd0;
    end else begin
      reg_done <= 1'b0;
      case (acc_state_q)
        ACC_IDLE: begin
          if (reg_start) begin
            acc_state_q <= ACC_EXEC;
          end
        end
        ACC_EXEC: begin
          if (ratio_start) begin
            acc_state_q <= ACC_RATIO;
          end else if (zone_cmd_write) begin
            acc_state_q <= ACC_ZONE;
          end else begin
            acc_state_q <= ACC_IDLE;
            reg_done    <= 1'b1;
            reg_rsp     <= {!hit, acc_write_q ? 32'd0 : rvalue};
          end
        end
        ACC_RATIO: begin
          if (ratio_done) begin
            acc_state_q <= ACC_ZONE;
          end
        end
        ACC_ZONE: begin
          if (acc_ram) begin
            if (zone_cmd_read_q) begin
              acc_state_q <= ACC_ZREAD;
            end else begin
              acc_state_q <= ACC_IDLE;
              reg_done    <= 1'b1;
              reg_rsp     <= 33'd0;
            end
          end
        end
        default: begin
          acc_state_q <= ACC_IDLE;
          reg_done    <= 1'b1;
          reg_rsp     <= 33'd0;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (reg_start && (acc_state_q == ACC_IDLE)) begin
      acc_write_q <= reg_req[46];
      acc_word_q  <= reg_req[45:36];
      acc_wdata_q <= reg_req[35:4];
      acc_strb_q  <= reg_req[3:0];
    end
  end

  // ===========================================================================
  // Read decode
  // ===========================================================================
  reg [31:0] irq_stat_q;
  reg [31:0] irq_en_q;
  reg [15:0] err_gate_rw_q;
  reg [15:0] err_gate_servo_q;
  reg [15:0] err_cmd_q;
  reg [15:0] err_opcode_q;
  reg [15:0] err_aborted_q;
  reg [15:0] err_timeout_q;

  integer word;

  always @(*) begin
    hit    = 1'b1;
    rvalue = 32'd0;
    case ({
      acc_word_q, 2'b00
    })
      KKP_R_ID:        rvalue = ID_VALUE;
      KKP_R_BUILD:     rvalue = BUILD_VALUE;
      KKP_R_CTRL:      rvalue = 32'd0;
      KKP_R_STATUS: begin
        rvalue = {
          13'd0, st_aborting, st_active_write, st_active, 5'd0, st_servo, st_queued, st_outstanding
        };
      end
      KKP_R_IRQ_STAT:  rvalue = irq_stat_q;
      KKP_R_IRQ_EN:    rvalue = irq_en_q;
      KKP_R_TIMEOUT:   rvalue = timeout_cycles;
      KKP_R_ERR_GATE:  rvalue = {err_gate_servo_q, err_gate_rw_q};
      KKP_R_ERR_CMD:   rvalue = {err_opcode_q, err_cmd_q};
      KKP_R_ERR_ABORT: rvalue = {err_timeout_q, err_aborted_q};
      KKP_R_SNR_THR:   rvalue = {16'd0, snr_thr};
      KKP_R_AVG_STAT: begin
        rvalue                      = 32'd0;
        rvalue[KKP_AS_READS_LSB+:4] = av_reads;
        rvalue[KKP_AS_CLR_PEND]     = av_clr_pend;
        rvalue[KKP_AS_LBA_LSB+:16]  = av_lba[47:32];
      end
      KKP_R_AVG_LBA:   rvalue = av_lba[31:0];
      KKP_R_TA_THR:    rvalue = cfg_ta_thr;
      KKP_R_TA_GUARD:  rvalue = cfg_ta_guard;
      KKP_R_SM_CFG:    rvalue = cfg_sm_cfg;
      KKP_R_SM_WIN:    rvalue = cfg_sm_win;
      KKP_R_LOOP_GAIN: rvalue = cfg_loop_gain;
      KKP_R_LMS_GAIN:  rvalue = cfg_lms_gain;
      KKP_R_SKEW:      rvalue = cfg_skew;
      KKP_R_DEC_CFG:   rvalue = cfg_dec_cfg;
      KKP_R_FE_CFG:    rvalue = cfg_fe_cfg;
      KKP_R_PCOMP:     rvalue = cfg_pcomp;
      KKP_R_NP_IDX:    rvalue = cfg_np_idx;
      KKP_R_NP_DATA:   rvalue = cfg_np_data;
      KKP_R_SV_SAM:    rvalue = cfg_sv_sam;
      KKP_R_SV_WIN:    rvalue = cfg_sv_win;
      KKP_R_SV_FMT:    rvalue = cfg_sv_fmt;
      KKP_R_SV_BURST:  rvalue = cfg_sv_burst;
      KKP_R_SV_RRO:    rvalue = cfg_sv_rro;
      KKP_R_SV_RWIN:   rvalue = cfg_sv_rwin;
      KKP_R_SV_RMARK:  rvalue = cfg_sv_rmark;
      KKP_R_ZONE_CMD:  rvalue = {23'd0, zone_cmd_read_q, 2'd0, zone_cmd_idx_q};
      KKP_R_ZONE_VLD0: rvalue = zone_valid_q[31:0];
      KKP_R_ZONE_VLD1: rvalue = zone_valid_q[63:32];
      KKP_R_STAT_SNAP: rvalue = 32'd0;
      KKP_R_STAT_OK:   rvalue = snap_ok;
      KKP_R_STAT_FAIL: rvalue = snap_fail;
      KKP_R_STAT_SNR:  rvalue = snap_snr;
      default: begin
        hit = 1'b0;
        for (word = 0; word < 8; word = word + 1) begin
          if (acc_word_q == KKP_R_ZONE_W0[11:2] + word[9:0]) begin
            hit    = 1'b1;
            rvalue = zone_w_q[word];
          end
        end
        for (word = 0; word < 16; word = word + 1) begin
          if (acc_word_q == KKP_R_STAT_HIST[11:2] + word[9:0]) begin
            hit    = 1'b1;
            rvalue = snap_hist[word*32+:32];
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Writable registers
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ta_thr      <= KKP_RST_TA_THR;
      cfg_ta_guard    <= KKP_RST_TA_GUARD;
      cfg_sm_cfg      <= KKP_RST_SM_CFG;
      cfg_sm_win      <= KKP_RST_SM_WIN;
      cfg_loop_gain   <= KKP_RST_LOOP_GAIN;
      cfg_lms_gain    <= KKP_RST_LMS_GAIN;
      cfg_skew        <= KKP_RST_SKEW;
      cfg_dec_cfg     <= KKP_RST_DEC_CFG;
      cfg_fe_cfg      <= KKP_RST_FE_CFG;
      cfg_pcomp       <= KKP_RST_PCOMP;
      cfg_np_idx      <= 32'd0;
      cfg_np_data     <= 32'd0;
      cfg_sv_sam      <= KKP_RST_SV_SAM;
      cfg_sv_win      <= KKP_RST_SV_WIN;
      cfg_sv_fmt      <= KKP_RST_SV_FMT;
      cfg_sv_burst    <= KKP_RST_SV_BURST;
      cfg_sv_rro      <= KKP_RST_SV_RRO;
      cfg_sv_rwin     <= KKP_RST_SV_RWIN;
      cfg_sv_rmark    <= KKP_RST_SV_RMARK;
      cfg_np_wr       <= 1'b0;
      irq_en_q        <= 32'd0;
      timeout_cycles  <= 32'd0;
      snr_thr         <= 16'd0;
      abort_req       <= 1'b0;
      stat_clr        <= 1'b0;
      stat_snap       <= 1'b0;
      av_clr          <= 1'b0;
      zone_cmd_idx_q  <= 6'd0;
      zone_cmd_read_q <= 1'b0;
      for (word = 0; word < 8; word = word + 1) begin
        zone_w_q[word] <= 32'd0;
      end
    end else begin
      cfg_np_wr <= 1'b0;
      abort_req <= 1'b0;
      stat_clr  <= 1'b0;
      stat_snap <= 1'b0;
      av_clr    <= 1'b0;
      if (exec_write) begin
        case ({
          acc_word_q, 2'b00
        })
          KKP_R_TA_THR: cfg_ta_thr <= merge(cfg_ta_thr, wbits, byte_mask);
          KKP_R_TA_GUARD: cfg_ta_guard <= merge(cfg_ta_guard, wbits, byte_mask);
          KKP_R_SM_CFG: cfg_sm_cfg <= merge(cfg_sm_cfg, wbits, byte_mask);
          KKP_R_SM_WIN: cfg_sm_win <= merge(cfg_sm_win, wbits, byte_mask);
          KKP_R_LOOP_GAIN: cfg_loop_gain <= merge(cfg_loop_gain, wbits, byte_mask);
          KKP_R_LMS_GAIN: cfg_lms_gain <= merge(cfg_lms_gain, wbits, byte_mask);
          KKP_R_SKEW: cfg_skew <= merge(cfg_skew, wbits, byte_mask);
          KKP_R_DEC_CFG: cfg_dec_cfg <= merge(cfg_dec_cfg, wbits, byte_mask);
          KKP_R_FE_CFG: cfg_fe_cfg <= merge(cfg_fe_cfg, wbits, byte_mask);
          KKP_R_PCOMP: cfg_pcomp <= merge(cfg_pcomp, wbits, byte_mask);
          KKP_R_SV_SAM: cfg_sv_sam <= merge(cfg_sv_sam, wbits, byte_mask);
          KKP_R_SV_WIN: cfg_sv_win <= merge(cfg_sv_win, wbits, byte_mask);
          KKP_R_SV_FMT: cfg_sv_fmt <= merge(cfg_sv_fmt, wbits, byte_mask);
          KKP_R_SV_BURST: cfg_sv_burst <= merge(cfg_sv_burst, wbits, byte_mask);
          KKP_R_SV_RRO: cfg_sv_rro <= merge(cfg_sv_rro, wbits, byte_mask);
          KKP_R_SV_RWIN: cfg_sv_rwin <= merge(cfg_sv_rwin, wbits, byte_mask);
          KKP_R_SV_RMARK: cfg_sv_rmark <= merge(cfg_sv_rmark, wbits, byte_mask);
          KKP_R_NP_IDX: cfg_np_idx <= merge(cfg_np_idx, wbits, byte_mask);
          KKP_R_NP_DATA: begin
            cfg_np_data <= merge(cfg_np_data, wbits, byte_mask);
            cfg_np_wr   <= 1'b1;
          end
          KKP_R_IRQ_EN:
          irq_en_q <= merge(irq_en_q, wbits, byte_mask) & {{(32 - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}};
          KKP_R_TIMEOUT: timeout_cycles <= merge(timeout_cycles, wbits, byte_mask);
          KKP_R_SNR_THR: snr_thr <= (snr_thr & ~byte_mask[15:0]) | wbits[15:0];
          KKP_R_CTRL: begin
            abort_req <= wbits[KKP_CTRL_ABORT];
            stat_clr  <= wbits[KKP_CTRL_STAT_CLR];
            av_clr    <= wbits[KKP_CTRL_AVG_CLR];
          end
          KKP_R_ZONE_CMD: begin
            zone_cmd_idx_q  <= wbits[5:0];
            zone_cmd_read_q <= wbits[8];
          end
          KKP_R_STAT_SNAP: stat_snap <= 1'b1;
          default: begin
            for (word = 0; word < 8; word = word + 1) begin
              if (acc_word_q == KKP_R_ZONE_W0[11:2] + word[9:0]) begin
                zone_w_q[word] <= merge(zone_w_q[word], wbits, byte_mask);
              end
            end
          end
        endcase
      end

      // Read-back of an entry, with W0 bit 31 showing its validity
      if (acc_state_q == ACC_ZREAD) begin
        for (word = 0; word < 8; word = word + 1) begin
          zone_w_q[word] <= zone_rdata[word*32+:32];
        end
        zone_w_q[0][KKP_Z_VALID] <= zone_valid_q[zone_cmd_idx_q];
      end
    end
  end

  // ===========================================================================
  // Error counters and interrupt
  // ===========================================================================
  wire        err_clr;
  reg  [31:0] irq_set;
  wire [31:0] irq_clr;
  wire [31:0] irq_stat_next;

  assign err_clr = exec_write && (acc_word_q == KKP_R_CTRL[11:2]) && wbits[KKP_CTRL_ERR_CLR];

  // Adds up to two events, because the read and write gates can both rise
  // with no command in one cycle
  function [15:0] bump;
    input [15:0] count;
    input [1:0] events;
    reg [16:0] sum;
    begin
      sum  = {1'b0, count} + {15'd0, events};
      bump = sum[16] ? 16'hFFFF : sum[15:0];
    end
  endfunction

  always @(*) begin
    irq_set              = 32'd0;
    irq_set[IRQ_GATE]    = (ev_gate_rw != 2'd0) || ev_gate_servo;
    irq_set[IRQ_CMD]     = ev_cmd_illegal || ev_opcode;
    irq_set[IRQ_TIMEOUT] = ev_timeout;
    irq_set[IRQ_ABORT]   = ev_abort_done;
    irq_set[IRQ_FAIL]    = ev_fail;
  end
  assign irq_clr = (exec_write && (acc_word_q == KKP_R_IRQ_STAT[11:2])) ? wbits : 32'd0;
  assign irq_stat_next = (irq_stat_q & ~irq_clr) | irq_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_gate_rw_q    <= 16'd0;
      err_gate_servo_q <= 16'd0;
      err_cmd_q        <= 16'd0;
      err_opcode_q     <= 16'd0;
      err_aborted_q    <= 16'd0;
      err_timeout_q    <= 16'd0;
      irq_stat_q       <= 32'd0;
      irq              <= 1'b0;
    end else begin
      if (err_clr) begin
        err_gate_rw_q    <= 16'd0;
        err_gate_servo_q <= 16'd0;
        err_cmd_q        <= 16'd0;
        err_opcode_q     <= 16'd0;
        err_aborted_q    <= 16'd0;
        err_timeout_q    <= 16'd0;
      end else begin
        err_gate_rw_q    <= bump(err_gate_rw_q, ev_gate_rw);
        err_gate_servo_q <= bump(err_gate_servo_q, {1'b0, ev_gate_servo});
        err_cmd_q        <= bump(err_cmd_q, {1'b0, ev_cmd_illegal});
        err_opcode_q     <= bump(err_opcode_q, {1'b0, ev_opcode});
        err_aborted_q    <= bump(err_aborted_q, {1'b0, ev_aborted_sector});
        err_timeout_q    <= bump(err_timeout_q, {1'b0, ev_timeout});
      end
      irq_stat_q <= irq_stat_next;
      irq        <= |(irq_stat_next & irq_en_q);
    end
  end

endmodule
