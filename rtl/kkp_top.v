// ============================================================================
// kkp_top.v : Kokopu-RDC read channel top level
// ============================================================================

module kkp_top #(
`ifdef KKP_SMALL
    parameter integer READERS = 1,
    parameter integer LANES   = 4,
    parameter integer SLOTS   = 2
`else
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer SLOTS   = 4
`endif
) (
    // clocks and resets
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           pclk,
    input  wire                           presetn,

    // APB4
    input  wire [11:0]                    paddr,
    input  wire                           psel,
    input  wire                           penable,
    input  wire                           pwrite,
    input  wire [31:0]                    pwdata,
    input  wire [3:0]                     pstrb,
    input  wire [2:0]                     pprot,
    output wire [31:0]                    prdata,
    output wire                           pready,
    output wire                           pslverr,

    // ADC and gates
    input  wire                           adc_vld,
    input  wire [READERS*LANES*8-1:0]     adc_smp,
    input  wire                           rd_gate,
    input  wire                           wr_gate,
    input  wire                           servo_gate,

    // commands and status
    input  wire                           s_cmd_tvalid,
    output wire                           s_cmd_tready,
    input  wire [63:0]                    s_cmd_tdata,
    output wire                           m_stat_tvalid,
    input  wire                           m_stat_tready,
    output wire [63:0]                    m_stat_tdata,
    output wire [7:0]                     m_stat_tuser,

    // read data
    output wire                           m_rdata_tvalid,
    input  wire                           m_rdata_tready,
    output wire [63:0]                    m_rdata_tdata,
    output wire                           m_rdata_tlast,

    // write data and NRZ
    input  wire                           s_wdata_tvalid,
    output wire                           s_wdata_tready,
    input  wire [63:0]                    s_wdata_tdata,
    input  wire                           s_wdata_tlast,
    output wire                           m_nrz_valid,
    input  wire                           m_nrz_ready,
    output wire [7:0]                     m_nrz_data,
    output wire [15:0]                    m_nrz_pcomp,

    // servo result
    output wire                           m_servo_tvalid,
    input  wire                           m_servo_tready,
    output wire [63:0]                    m_servo_tdata,
    output wire                           m_servo_tlast,

    output wire                           irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_n_sync;

  kkp_rst_sync u_rst_sync (
      .clk   (clk),
      .arst_n(rst_n),
      .rst_n (rst_n_sync)
  );

  // ==========================================================================
  // Nets between units
  // ==========================================================================
  // control
  wire                         ctl_rd_gate;
  wire                         ctl_rd_cmd_first;
  wire [255:0]                 ctl_zone;
  wire [23:0]                  ctl_ratio;
  wire                         ctl_fd_vld;
  wire                         ctl_fd_rdy;
  wire [79:0]                  ctl_fd_data;
  wire                         sb_stat_vld;
  wire                         sb_stat_rdy;
  wire [63:0]                  sb_stat_data;
  wire [7:0]                   sb_stat_user;
  wire                         av_clr;
  wire [3:0]                   av_reads;
  wire [47:0]                  av_lba;
  wire                         av_clr_pend;
  wire                         ctl_wr_gate;
  wire                         ctl_wr_cmd_first;
  wire                         ctl_wd_vld;
  wire                         ctl_wd_rdy;
  wire [63:0]                  ctl_wd_data;
  wire                         wr_stat_vld;
  wire                         wr_stat_rdy;
  wire [63:0]                  wr_stat_data;
  wire                         ctl_sv_gate;
  wire                         ctl_sv_level;
  wire                         ctl_sv_cmd_vld;
  wire                         ctl_sv_cmd_rdy;
  wire [15:0]                  ctl_sv_cmd_wedge;
  wire [31:0]                  cfg_ta_thr;
  wire [31:0]                  cfg_ta_guard;
  wire [31:0]                  cfg_sm_cfg;
  wire [31:0]                  cfg_sm_win;
  wire [31:0]                  cfg_loop_gain;
  wire [31:0]                  cfg_lms_gain;
  wire [31:0]                  cfg_skew;
  wire [31:0]                  cfg_dec_cfg;
  wire [31:0]                  cfg_fe_cfg;
  wire [31:0]                  cfg_pcomp;
  wire                         cfg_np_wr;
  wire [31:0]                  cfg_np_idx;
  wire [31:0]                  cfg_np_data;
  wire [31:0]                  cfg_sv_sam;
  wire [31:0]                  cfg_sv_win;
  wire [31:0]                  cfg_sv_fmt;
  wire [31:0]                  cfg_sv_burst;
  wire [31:0]                  cfg_sv_rro;
  wire [31:0]                  cfg_sv_rwin;
  wire [31:0]                  cfg_sv_rmark;

  // front end, per reader
  wire [READERS-1:0]           fe_vld_r;
  wire [READERS-1:0]           fe_sof_r;
  wire [READERS-1:0]           fe_sof_cmd_r;
  wire [READERS-1:0]           fe_eof_r;
  wire [READERS-1:0]           fe_sof_next_r;
  wire [READERS-1:0]           fe_raw_sof_r;
  wire [READERS-1:0]           fe_raw_gate_r;
  wire [READERS*LANES*10-1:0]  fe_smp;
  wire [READERS*LANES-1:0]     fe_era;
  wire [READERS*LANES*8-1:0]   fe_raw_smp;
  wire [READERS*LANES-1:0]     fe_raw_ext;

  // timing recovery to front end
  wire [READERS*14-1:0]        itr_acq_dc;
  wire [READERS-1:0]           itr_acq_dc_ok;
  wire [READERS*16-1:0]        itr_acq_gain;
  wire [READERS-1:0]           itr_acq_gain_ok;
  wire                         itr_acq_rdy;
  wire [11:0]                  itr_gerr;
  wire [11:0]                  itr_berr;
  wire                         itr_trk;

  // baud stream
  wire [3:0]                   bd_cnt;
  wire [READERS*LANES*10-1:0]  bd_smp;
  wire [LANES-1:0]             bd_era;
  wire                         bd_sof;
  wire                         bd_sof_cmd;
  wire                         bd_eof;

  // equalized stream
  wire [3:0]                   eq_cnt;
  wire [LANES*8-1:0]           eq_smp;
  wire [LANES-1:0]             eq_era;
  wire                         eq_sof;
  wire                         eq_sof_cmd;
  wire                         eq_eof;
  wire [23:0]                  eq_tgt;
  wire                         eq_mse_vld;
  wire [15:0]                  eq_mse;

  // decision stream
  wire [3:0]                   ld_cnt;
  wire [LANES*8-1:0]           ld_smp;
  wire [LANES-1:0]             ld_dec;
  wire [LANES*8-1:0]           ld_ideal;
  wire [LANES*48-1:0]          ld_yg;
  wire [LANES-1:0]             ld_era;
  wire                         ld_sof;
  wire                         ld_sof_cmd;
  wire                         ld_eof;

  // packed stream
  wire                         pk_vld;
  wire [3:0]                   pk_cnt;
  wire [LANES*8-1:0]           pk_smp;
  wire [LANES-1:0]             pk_dec;
  wire [LANES-1:0]             pk_era;
  wire                         pk_sof;
  wire                         pk_sof_cmd;
  wire                         pk_eof;

  // sync events
  wire                         sm_pre;
  wire                         sm_track;
  wire                         sm_align;
  wire [15:0]                  sm_align_idx;
  wire                         sm_align_rec;
  wire                         sm_fail;

  // streaming LLRs
  wire                         sd_vld;
  wire [3:0]                   sd_cnt;
  wire [LANES*6-1:0]           sd_llr;
  wire                         sd_sof;
  wire                         sd_eof;

  // iterative detector feed and LLRs
  wire                         it_pk_vld;
  wire [3:0]                   it_pk_cnt;
  wire [LANES*8-1:0]           it_pk_smp;
  wire [LANES-1:0]             it_pk_era;
  wire                         it_pk_sof;
  wire                         it_pk_eof;
  wire [23:0]                  it_tgt;
  wire [LANES*6-1:0]           it_prior;
  wire                         it_sd_vld;
  wire [3:0]                   it_sd_cnt;
  wire [LANES*6-1:0]           it_sd_llr;
  wire                         it_sd_sof;
  wire                         it_sd_eof;

  // decoder jobs
  wire                         dj_start;
  wire [1:0]                   dj_slot;
  wire [31:0]                  dj_lba;
  wire [3:0]                   dj_iters;
  wire                         dj_final;
  wire [2:0]                   dj_shift;
  wire                         dj_abort;
  wire                         dj_done;
  wire                         dj_ok;
  wire                         dj_crc_ok;
  wire [11:0]                  dj_unsat;
  wire [3:0]                   dj_iters_used;
  wire                         dl_req;
  wire [6:0]                   dl_col;
  wire                         dl_own;
  wire                         dl_gnt;
  wire                         dl_vld;
  wire [2303:0]                dl_data;
  wire                         dw_vld;
  wire [6:0]                   dw_col;
  wire [383:0]                 dw_data;
  wire                         dw_rdy;
  wire                         dx_vld;
  wire [6:0]                   dx_col;
  wire [2303:0]                dx_data;
  wire                         dx_rdy;

  // ==========================================================================
  // Control
  // ==========================================================================
  kkp_ctrl #(
      .READERS(READERS),
      .LANES  (LANES),
      .SLOTS  (SLOTS)
  ) u_ctrl (
      .clk             (clk),
      .arst_n          (rst_n),
      .rst_n           (rst_n_sync),
      .pclk            (pclk),
      .presetn         (presetn),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .s_cmd_tvalid    (s_cmd_tvalid),
      .s_cmd_tready    (s_cmd_tready),
      .s_cmd_tdata     (s_cmd_tdata),
      .m_stat_tvalid   (m_stat_tvalid),
      .m_stat_tready   (m_stat_tready),
      .m_stat_tdata    (m_stat_tdata),
      .m_stat_tuser    (m_stat_tuser),
      .rd_gate         (rd_gate),
      .wr_gate         (wr_gate),
      .servo_gate      (servo_gate),
      .irq             (irq),
      .ctl_rd_gate     (ctl_rd_gate),
      .ctl_rd_cmd_first(ctl_rd_cmd_first),
      .ctl_zone        (ctl_zone),
      .ctl_ratio       (ctl_ratio),
      .ctl_fd_vld      (ctl_fd_vld),
      .ctl_fd_rdy      (ctl_fd_rdy),
      .ctl_fd_data     (ctl_fd_data),
      .sb_stat_vld     (sb_stat_vld),
      .sb_stat_rdy     (sb_stat_rdy),
      .sb_stat_data    (sb_stat_data),
      .sb_stat_user    (sb_stat_user),
      .av_clr          (av_clr),
      .av_reads        (av_reads),
      .av_lba          (av_lba),
      .av_clr_pend     (av_clr_pend),
      .ctl_wr_gate     (ctl_wr_gate),
      .ctl_wr_cmd_first(ctl_wr_cmd_first),
      .ctl_wd_vld      (ctl_wd_vld),
      .ctl_wd_rdy      (ctl_wd_rdy),
      .ctl_wd_data     (ctl_wd_data),
      .wr_stat_vld     (wr_stat_vld),
      .wr_stat_rdy     (wr_stat_rdy),
      .wr_stat_data    (wr_stat_data),
      .ctl_sv_gate     (ctl_sv_gate),
      .ctl_sv_level    (ctl_sv_level),
      .ctl_sv_cmd_vld  (ctl_sv_cmd_vld),
      .ctl_sv_cmd_rdy  (ctl_sv_cmd_rdy),
      .ctl_sv_cmd_wedge(ctl_sv_cmd_wedge),
      .eq_mse_vld      (eq_mse_vld),
      .eq_mse          (eq_mse),
      .cfg_ta_thr      (cfg_ta_thr),
      .cfg_ta_guard    (cfg_ta_guard),
      .cfg_sm_cfg      (cfg_sm_cfg),
      .cfg_sm_win      (cfg_sm_win),
      .cfg_loop_gain   (cfg_loop_gain),
      .cfg_lms_gain    (cfg_lms_gain),
      .cfg_skew        (cfg_skew),
      .cfg_dec_cfg     (cfg_dec_cfg),
      .cfg_fe_cfg      (cfg_fe_cfg),
      .cfg_pcomp       (cfg_pcomp),
      .cfg_np_wr       (cfg_np_wr),
      .cfg_np_idx      (cfg_np_idx),
      .cfg_np_data     (cfg_np_data),
      .cfg_sv_sam      (cfg_sv_sam),
      .cfg_sv_win      (cfg_sv_win),
      .cfg_sv_fmt      (cfg_sv_fmt),
      .cfg_sv_burst    (cfg_sv_burst),
      .cfg_sv_rro      (cfg_sv_rro),
      .cfg_sv_rwin     (cfg_sv_rwin),
      .cfg_sv_rmark    (cfg_sv_rmark)
  );

  // ==========================================================================
  // Write path
  // ==========================================================================
  kkp_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .ctl_wr_gate     (ctl_wr_gate),
      .ctl_wr_cmd_first(ctl_wr_cmd_first),
      .ctl_wd_vld      (ctl_wd_vld),
      .ctl_wd_rdy      (ctl_wd_rdy),
      .ctl_wd_data     (ctl_wd_data),
      .wr_stat_vld     (wr_stat_vld),
      .wr_stat_rdy     (wr_stat_rdy),
      .wr_stat_data    (wr_stat_data),
      .cfg_pcomp       (cfg_pcomp),
      .s_wdata_tvalid  (s_wdata_tvalid),
      .s_wdata_tready  (s_wdata_tready),
      .s_wdata_tdata   (s_wdata_tdata),
      .s_wdata_tlast   (s_wdata_tlast),
      .m_nrz_valid     (m_nrz_valid),
      .m_nrz_ready     (m_nrz_ready),
      .m_nrz_data      (m_nrz_data),
      .m_nrz_pcomp     (m_nrz_pcomp)
  );

  // ==========================================================================
  // Servo demodulator
  // ==========================================================================
  // Reader 0's lanes are taken at the ADC port, ahead of the front end's
  // delay line, which would otherwise add its length to the PES latency.
  kkp_servo #(
      .LANES(LANES)
  ) u_servo (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .adc_smp0        (adc_smp[LANES*8-1:0]),
      .ctl_sv_cmd_vld  (ctl_sv_cmd_vld),
      .ctl_sv_cmd_rdy  (ctl_sv_cmd_rdy),
      .ctl_sv_cmd_wedge(ctl_sv_cmd_wedge),
      .ctl_sv_level    (ctl_sv_level),
      .cfg_sv_sam      (cfg_sv_sam),
      .cfg_sv_win      (cfg_sv_win),
      .cfg_sv_fmt      (cfg_sv_fmt),
      .cfg_sv_burst    (cfg_sv_burst),
      .cfg_sv_rro      (cfg_sv_rro),
      .cfg_sv_rwin     (cfg_sv_rwin),
      .cfg_sv_rmark    (cfg_sv_rmark),
      .m_servo_tvalid  (m_servo_tvalid),
      .m_servo_tready  (m_servo_tready),
      .m_servo_tdata   (m_servo_tdata),
      .m_servo_tlast   (m_servo_tlast)
  );

  // ==========================================================================
  // Front end, one per reader
  // ==========================================================================
  genvar reader;
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_fe
      kkp_fe #(
          .LANES(LANES)
      ) u_fe (
          .clk            (clk),
          .rst_n          (rst_n_sync),
          .adc_vld        (adc_vld),
          .adc_smp        (adc_smp[reader*LANES*8+:LANES*8]),
          .ctl_rd_gate    (ctl_rd_gate),
          .ctl_rd_cmd_first(ctl_rd_cmd_first),
          .cfg_ta_thr     (cfg_ta_thr),
          .cfg_ta_guard   (cfg_ta_guard),
          .cfg_fe_cfg     (cfg_fe_cfg),
          .cfg_loop_gain  (cfg_loop_gain),
          .itr_acq_dc     (itr_acq_dc[reader*14+:14]),
          .itr_acq_dc_ok  (itr_acq_dc_ok[reader]),
          .itr_acq_gain   (itr_acq_gain[reader*16+:16]),
          .itr_acq_gain_ok(itr_acq_gain_ok[reader]),
          .itr_gerr       (itr_gerr),
          .itr_berr       (itr_berr),
          .itr_trk        (itr_trk),
          .fe_vld         (fe_vld_r[reader]),
          .fe_smp         (fe_smp[reader*LANES*10+:LANES*10]),
          .fe_era         (fe_era[reader*LANES+:LANES]),
          .fe_sof         (fe_sof_r[reader]),
          .fe_sof_cmd     (fe_sof_cmd_r[reader]),
          .fe_eof         (fe_eof_r[reader]),
          .fe_sof_next    (fe_sof_next_r[reader]),
          .fe_raw_smp     (fe_raw_smp[reader*LANES*8+:LANES*8]),
          .fe_raw_ext     (fe_raw_ext[reader*LANES+:LANES]),
          .fe_raw_sof     (fe_raw_sof_r[reader]),
          .fe_raw_gate    (fe_raw_gate_r[reader])
      );
    end
  endgenerate

  // ==========================================================================
  // Timing recovery
  // ==========================================================================
  kkp_itr #(
      .READERS(READERS),
      .LANES  (LANES)
  ) u_itr (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .ctl_zone       (ctl_zone),
      .ctl_ratio      (ctl_ratio),
      .cfg_loop_gain  (cfg_loop_gain),
      .cfg_skew       (cfg_skew),
      .cfg_fe_cfg     (cfg_fe_cfg),
      .cfg_ta_guard   (cfg_ta_guard),
      .fe_smp         (fe_smp),
      .fe_era         (fe_era),
      .fe_sof         (fe_sof_r[0]),
      .fe_sof_cmd     (fe_sof_cmd_r[0]),
      .fe_eof         (fe_eof_r[0]),
      .fe_sof_next    (fe_sof_next_r[0]),
      .fe_raw_smp     (fe_raw_smp),
      .fe_raw_ext     (fe_raw_ext),
      .fe_raw_sof     (fe_raw_sof_r[0]),
      .fe_raw_gate    (fe_raw_gate_r[0]),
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
      .itr_acq_dc     (itr_acq_dc),
      .itr_acq_dc_ok  (itr_acq_dc_ok),
      .itr_acq_gain   (itr_acq_gain),
      .itr_acq_gain_ok(itr_acq_gain_ok),
      .itr_acq_rdy    (itr_acq_rdy),
      .itr_gerr       (itr_gerr),
      .itr_berr       (itr_berr),
      .itr_trk        (itr_trk)
  );

  // ==========================================================================
  // Equalizer and loop detector
  // ==========================================================================
  kkp_eq #(
      .READERS(READERS),
      .LANES  (LANES)
  ) u_eq (
      .clk         (clk),
      .rst_n       (rst_n_sync),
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
      .rst_n     (rst_n_sync),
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

  // ==========================================================================
  // Gearbox and sync marks
  // ==========================================================================
  kkp_gbox #(
      .LANES(LANES)
  ) u_gbox (
      .clk       (clk),
      .rst_n     (rst_n_sync),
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

  kkp_smd #(
      .LANES(LANES)
  ) u_smd (
      .clk         (clk),
      .rst_n       (rst_n_sync),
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

  // ==========================================================================
  // Streaming soft detector
  // ==========================================================================
  kkp_sdet #(
      .LANES(LANES)
  ) u_sdet_stream (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .pk_vld     (pk_vld),
      .pk_cnt     (pk_cnt),
      .pk_smp     (pk_smp),
      .pk_era     (pk_era),
      .pk_sof     (pk_sof),
      .pk_eof     (pk_eof),
      .eq_tgt     (eq_tgt),
      .sd_prior   ({LANES * 6{1'b0}}),
      .cfg_np_wr  (cfg_np_wr),
      .cfg_np_idx (cfg_np_idx),
      .cfg_np_data(cfg_np_data),
      .sd_vld     (sd_vld),
      .sd_cnt     (sd_cnt),
      .sd_llr     (sd_llr),
      .sd_sof     (sd_sof),
      .sd_eof     (sd_eof)
  );

  // ==========================================================================
  // Iterative soft detector
  // ==========================================================================
  kkp_sdet #(
      .LANES(LANES)
  ) u_sdet_it (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .pk_vld     (it_pk_vld),
      .pk_cnt     (it_pk_cnt),
      .pk_smp     (it_pk_smp),
      .pk_era     (it_pk_era),
      .pk_sof     (it_pk_sof),
      .pk_eof     (it_pk_eof),
      .eq_tgt     (it_tgt),
      .sd_prior   (it_prior),
      .cfg_np_wr  (cfg_np_wr),
      .cfg_np_idx (cfg_np_idx),
      .cfg_np_data(cfg_np_data),
      .sd_vld     (it_sd_vld),
      .sd_cnt     (it_sd_cnt),
      .sd_llr     (it_sd_llr),
      .sd_sof     (it_sd_sof),
      .sd_eof     (it_sd_eof)
  );

  // ==========================================================================
  // Sector buffer and decoder
  // ==========================================================================
  kkp_sbuf #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_sbuf (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .pk_vld        (pk_vld),
      .pk_cnt        (pk_cnt),
      .pk_smp        (pk_smp),
      .pk_era        (pk_era),
      .pk_sof        (pk_sof),
      .pk_eof        (pk_eof),
      .eq_tgt        (eq_tgt),
      .sm_align      (sm_align),
      .sm_align_idx  (sm_align_idx),
      .sm_align_rec  (sm_align_rec),
      .sm_fail       (sm_fail),
      .sd_vld        (sd_vld),
      .sd_cnt        (sd_cnt),
      .sd_llr        (sd_llr),
      .sd_sof        (sd_sof),
      .sd_eof        (sd_eof),
      .it_pk_vld     (it_pk_vld),
      .it_pk_cnt     (it_pk_cnt),
      .it_pk_smp     (it_pk_smp),
      .it_pk_era     (it_pk_era),
      .it_pk_sof     (it_pk_sof),
      .it_pk_eof     (it_pk_eof),
      .it_tgt        (it_tgt),
      .it_prior      (it_prior),
      .it_sd_vld     (it_sd_vld),
      .it_sd_cnt     (it_sd_cnt),
      .it_sd_llr     (it_sd_llr),
      .it_sd_sof     (it_sd_sof),
      .it_sd_eof     (it_sd_eof),
      .ctl_rd_gate   (ctl_rd_gate),
      .ctl_fd_vld    (ctl_fd_vld),
      .ctl_fd_rdy    (ctl_fd_rdy),
      .ctl_fd_data   (ctl_fd_data),
      .ctl_zone      (ctl_zone),
      .cfg_dec_cfg   (cfg_dec_cfg),
      .dj_start      (dj_start),
      .dj_slot       (dj_slot),
      .dj_lba        (dj_lba),
      .dj_iters      (dj_iters),
      .dj_final      (dj_final),
      .dj_shift      (dj_shift),
      .dj_abort      (dj_abort),
      .dj_done       (dj_done),
      .dj_ok         (dj_ok),
      .dj_crc_ok     (dj_crc_ok),
      .dj_unsat      (dj_unsat),
      .dl_req        (dl_req),
      .dl_col        (dl_col),
      .dl_own        (dl_own),
      .dl_gnt        (dl_gnt),
      .dl_vld        (dl_vld),
      .dl_data       (dl_data),
      .dw_vld        (dw_vld),
      .dw_col        (dw_col),
      .dw_data       (dw_data),
      .dw_rdy        (dw_rdy),
      .dx_vld        (dx_vld),
      .dx_col        (dx_col),
      .dx_data       (dx_data),
      .dx_rdy        (dx_rdy),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(m_rdata_tready),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .sb_stat_vld   (sb_stat_vld),
      .sb_stat_rdy   (sb_stat_rdy),
      .sb_stat_data  (sb_stat_data),
      .sb_stat_user  (sb_stat_user),
      .av_clr        (av_clr),
      .av_reads      (av_reads),
      .av_lba        (av_lba),
      .av_clr_pend   (av_clr_pend)
  );

  kkp_ldpc #(
      .SLOT_W(2)
  ) u_ldpc (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .dj_start     (dj_start),
      .dj_slot      (dj_slot),
      .dj_lba       (dj_lba),
      .dj_iters     (dj_iters),
      .dj_final     (dj_final),
      .dj_shift     (dj_shift),
      .dj_abort     (dj_abort),
      .dj_done      (dj_done),
      .dj_ok        (dj_ok),
      .dj_crc_ok    (dj_crc_ok),
      .dj_unsat     (dj_unsat),
      .dj_iters_used(dj_iters_used),
      .dl_req       (dl_req),
      .dl_col       (dl_col),
      .dl_own       (dl_own),
      .dl_gnt       (dl_gnt),
      .dl_vld       (dl_vld),
      .dl_data      (dl_data),
      .dw_vld       (dw_vld),
      .dw_col       (dw_col),
      .dw_data      (dw_data),
      .dw_rdy       (dw_rdy),
      .dx_vld       (dx_vld),
      .dx_col       (dx_col),
      .dx_data      (dx_data),
      .dx_rdy       (dx_rdy)
  );

endmodule
