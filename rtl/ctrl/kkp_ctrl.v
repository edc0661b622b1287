// ============================================================================
// kkp_ctrl.v : control unit, registers, commands and statistics
// ============================================================================

module kkp_ctrl #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer SLOTS   = 4,
    parameter integer QDEPTH  = 8,
    parameter integer SQDEPTH = 4
) (
    input  wire         clk,
    input  wire         arst_n,
    input  wire         rst_n,
    // APB4
    input  wire         pclk,
    input  wire         presetn,
    input  wire [ 11:0] paddr,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 31:0] pwdata,
    input  wire [  3:0] pstrb,
    input  wire [  2:0] pprot,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    // Commands and statuses
    input  wire         s_cmd_tvalid,
    output wire         s_cmd_tready,
    input  wire [ 63:0] s_cmd_tdata,
    output wire         m_stat_tvalid,
    input  wire         m_stat_tready,
    output wire [ 63:0] m_stat_tdata,
    output wire [  7:0] m_stat_tuser,
    // Gates
    input  wire         rd_gate,
    input  wire         wr_gate,
    input  wire         servo_gate,
    output wire         irq,
    // Read path
    output wire         ctl_rd_gate,
    output wire         ctl_rd_cmd_first,
    output wire [255:0] ctl_zone,
    output wire [ 23:0] ctl_ratio,
    output wire         ctl_fd_vld,
    input  wire         ctl_fd_rdy,
    output wire [ 79:0] ctl_fd_data,
    input  wire         sb_stat_vld,
    output wire         sb_stat_rdy,
    input  wire [ 63:0] sb_stat_data,
    input  wire [  7:0] sb_stat_user,
    // Averaging store
    output wire         av_clr,
    input  wire [  3:0] av_reads,
    input  wire [ 47:0] av_lba,
    input  wire         av_clr_pend,
    // Write path
    output wire         ctl_wr_gate,
    output wire         ctl_wr_cmd_first,
    output wire         ctl_wd_vld,
    input  wire         ctl_wd_rdy,
    output wire [ 63:0] ctl_wd_data,
    input  wire         wr_stat_vld,
    output wire         wr_stat_rdy,
    input  wire [ 63:0] wr_stat_data,
    // Servo demodulator
    output wire         ctl_sv_gate,
    output wire         ctl_sv_level,
    output wire         ctl_sv_cmd_vld,
    input  wire         ctl_sv_cmd_rdy,
    output wire [ 15:0] ctl_sv_cmd_wedge,
    // Equalizer statistics
    input  wire         eq_mse_vld,
    input  wire [ 15:0] eq_mse,
    // Configuration
    output wire [ 31:0] cfg_ta_thr,
    output wire [ 31:0] cfg_ta_guard,
    output wire [ 31:0] cfg_sm_cfg,
    output wire [ 31:0] cfg_sm_win,
    output wire [ 31:0] cfg_loop_gain,
    output wire [ 31:0] cfg_lms_gain,
    output wire [ 31:0] cfg_skew,
    output wire [ 31:0] cfg_dec_cfg,
    output wire [ 31:0] cfg_fe_cfg,
    output wire [ 31:0] cfg_pcomp,
    output wire         cfg_np_wr,
    output wire [ 31:0] cfg_np_idx,
    output wire [ 31:0] cfg_np_data,
    output wire [ 31:0] cfg_sv_sam,
    output wire [ 31:0] cfg_sv_win,
    output wire [ 31:0] cfg_sv_fmt,
    output wire [ 31:0] cfg_sv_burst,
    output wire [ 31:0] cfg_sv_rro,
    output wire [ 31:0] cfg_sv_rwin,
    output wire [ 31:0] cfg_sv_rmark
);

  // ===========================================================================
  // Internal connections
  // ===========================================================================
  wire         reg_start;
  wire [ 46:0] reg_req;
  wire         reg_done;
  wire [ 32:0] reg_rsp;

  wire         zone_req;
  wire [  5:0] zone_idx;
  wire [255:0] zone_rdata;
  wire         zone_ok;
  wire [ 23:0] zone_ratio;

  wire         ord_vld;
  wire         ord_write;
  wire [  8:0] ord_count;
  wire         ord_pop;
  wire         ord_zero_done;

  wire         abort_req;
  wire [ 31:0] timeout_cycles;
  wire [ 15:0] snr_thr;
  wire         stat_clr;
  wire         stat_snap;

  wire [  1:0] ev_gate_rw;
  wire         ev_gate_servo;
  wire         ev_cmd_illegal;
  wire         ev_opcode;
  wire         ev_timeout;
  wire         ev_aborted_sector;
  wire         ev_abort_done;
  wire         ev_fail;
  wire [  3:0] st_outstanding;
  wire [  3:0] st_queued;
  wire [  2:0] st_servo;
  wire         st_active;
  wire         st_active_write;
  wire         st_aborting;

  wire [ 31:0] snap_ok;
  wire [ 31:0] snap_fail;
  wire [ 31:0] snap_snr;
  wire [511:0] snap_hist;

  // ===========================================================================
  // APB bridge
  // ===========================================================================
  kkp_ctrl_apb u_apb (
      .pclk     (pclk),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .clk      (clk),
      .arst_n   (arst_n),
      .rst_n    (rst_n),
      .reg_start(reg_start),
      .reg_req  (reg_req),
      .reg_done (reg_done),
      .reg_rsp  (reg_rsp)
  );

  // ===========================================================================
  // Register file and zone table
  // ===========================================================================
  kkp_ctrl_regs #(
      .READERS(READERS),
      .LANES  (LANES),
      .SLOTS  (SLOTS),
      .QDEPTH (QDEPTH)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_start        (reg_start),
      .reg_req          (reg_req),
      .reg_done         (reg_done),
      .reg_rsp          (reg_rsp),
      .zone_req         (zone_req),
      .zone_idx         (zone_idx),
      .zone_rdata       (zone_rdata),
      .zone_ok          (zone_ok),
      .zone_ratio       (zone_ratio),
      .cfg_ta_thr       (cfg_ta_thr),
      .cfg_ta_guard     (cfg_ta_guard),
      .cfg_sm_cfg       (cfg_sm_cfg),
      .cfg_sm_win       (cfg_sm_win),
      .cfg_loop_gain    (cfg_loop_gain),
      .cfg_lms_gain     (cfg_lms_gain),
      .cfg_skew         (cfg_skew),
      .cfg_dec_cfg      (cfg_dec_cfg),
      .cfg_fe_cfg       (cfg_fe_cfg),
      .cfg_pcomp        (cfg_pcomp),
      .cfg_np_wr        (cfg_np_wr),
      .cfg_np_idx       (cfg_np_idx),
      .cfg_np_data      (cfg_np_data),
      .cfg_sv_sam       (cfg_sv_sam),
      .cfg_sv_win       (cfg_sv_win),
      .cfg_sv_fmt       (cfg_sv_fmt),
      .cfg_sv_burst     (cfg_sv_burst),
      .cfg_sv_rro       (cfg_sv_rro),
      .cfg_sv_rwin      (cfg_sv_rwin),
      .cfg_sv_rmark     (cfg_sv_rmark),
      .abort_req        (abort_req),
      .timeout_cycles   (timeout_cycles),
      .snr_thr          (snr_thr),
      .stat_clr         (stat_clr),
      .stat_snap        (stat_snap),
      .av_clr           (av_clr),
      .ev_gate_rw       (ev_gate_rw),
      .ev_gate_servo    (ev_gate_servo),
      .ev_cmd_illegal   (ev_cmd_illegal),
      .ev_opcode        (ev_opcode),
      .ev_timeout       (ev_timeout),
      .ev_aborted_sector(ev_aborted_sector),
      .ev_abort_done    (ev_abort_done),
      .ev_fail          (ev_fail),
      .st_outstanding   (st_outstanding),
      .st_queued        (st_queued),
      .st_servo         (st_servo),
      .st_active        (st_active),
      .st_active_write  (st_active_write),
      .st_aborting      (st_aborting),
      .snap_ok          (snap_ok),
      .snap_fail        (snap_fail),
      .snap_snr         (snap_snr),
      .snap_hist        (snap_hist),
      .av_reads         (av_reads),
      .av_lba           (av_lba),
      .av_clr_pend      (av_clr_pend),
      .irq              (irq)
  );

  // ===========================================================================
  // Commands, dispatch and gates
  // ===========================================================================
  kkp_ctrl_cmd #(
      .QDEPTH (QDEPTH),
      .SQDEPTH(SQDEPTH)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cmd_tvalid     (s_cmd_tvalid),
      .s_cmd_tready     (s_cmd_tready),
      .s_cmd_tdata      (s_cmd_tdata),
      .rd_gate          (rd_gate),
      .wr_gate          (wr_gate),
      .servo_gate       (servo_gate),
      .ctl_rd_gate      (ctl_rd_gate),
      .ctl_rd_cmd_first (ctl_rd_cmd_first),
      .ctl_zone         (ctl_zone),
      .ctl_ratio        (ctl_ratio),
      .ctl_fd_vld       (ctl_fd_vld),
      .ctl_fd_rdy       (ctl_fd_rdy),
      .ctl_fd_data      (ctl_fd_data),
      .ctl_wr_gate      (ctl_wr_gate),
      .ctl_wr_cmd_first (ctl_wr_cmd_first),
      .ctl_wd_vld       (ctl_wd_vld),
      .ctl_wd_rdy       (ctl_wd_rdy),
      .ctl_wd_data      (ctl_wd_data),
      .ctl_sv_gate      (ctl_sv_gate),
      .ctl_sv_level     (ctl_sv_level),
      .ctl_sv_cmd_vld   (ctl_sv_cmd_vld),
      .ctl_sv_cmd_rdy   (ctl_sv_cmd_rdy),
      .ctl_sv_cmd_wedge (ctl_sv_cmd_wedge),
      .zone_req         (zone_req),
      .zone_idx         (zone_idx),
      .zone_rdata       (zone_rdata),
      .zone_ok          (zone_ok),
      .zone_ratio       (zone_ratio),
      .ord_vld          (ord_vld),
      .ord_write        (ord_write),
      .ord_count        (ord_count),
      .ord_pop          (ord_pop),
      .ord_zero_done    (ord_zero_done),
      .abort_req        (abort_req),
      .timeout_cycles   (timeout_cycles),
      .ev_gate_rw       (ev_gate_rw),
      .ev_gate_servo    (ev_gate_servo),
      .ev_cmd_illegal   (ev_cmd_illegal),
      .ev_opcode        (ev_opcode),
      .ev_timeout       (ev_timeout),
      .ev_aborted_sector(ev_aborted_sector),
      .ev_abort_done    (ev_abort_done),
      .st_outstanding   (st_outstanding),
      .st_queued        (st_queued),
      .st_servo         (st_servo),
      .st_active        (st_active),
      .st_active_write  (st_active_write),
      .st_aborting      (st_aborting)
  );

  // ===========================================================================
  // Status merge and statistics
  // ===========================================================================
  kkp_ctrl_stat u_stat (
      .clk          (clk),
      .rst_n        (rst_n),
      .ord_vld      (ord_vld),
      .ord_write    (ord_write),
      .ord_count    (ord_count),
      .ord_pop      (ord_pop),
      .ord_zero_done(ord_zero_done),
      .sb_stat_vld  (sb_stat_vld),
      .sb_stat_rdy  (sb_stat_rdy),
      .sb_stat_data (sb_stat_data),
      .sb_stat_user (sb_stat_user),
      .wr_stat_vld  (wr_stat_vld),
      .wr_stat_rdy  (wr_stat_rdy),
      .wr_stat_data (wr_stat_data),
      .m_stat_tvalid(m_stat_tvalid),
      .m_stat_tready(m_stat_tready),
      .m_stat_tdata (m_stat_tdata),
      .m_stat_tuser (m_stat_tuser),
      .eq_mse_vld   (eq_mse_vld),
      .eq_mse       (eq_mse),
      .snr_thr      (snr_thr),
      .stat_clr     (stat_clr),
      .stat_snap    (stat_snap),
      .snap_ok      (snap_ok),
      .snap_fail    (snap_fail),
      .snap_snr     (snap_snr),
      .snap_hist    (snap_hist),
      .ev_fail      (ev_fail)
  );

endmodule
