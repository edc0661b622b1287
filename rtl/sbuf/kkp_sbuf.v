// ============================================================================
// kkp_sbuf.v : sector buffer, decoder job server and release
// ============================================================================

module kkp_sbuf #(
    parameter integer LANES = 8,
    parameter integer SLOTS = 4
) (
    input wire clk,
    input wire rst_n,

    // packed stream
    input wire               pk_vld,
    input wire [        3:0] pk_cnt,
    input wire [LANES*8-1:0] pk_smp,
    input wire [  LANES-1:0] pk_era,
    input wire               pk_sof,
    input wire               pk_eof,
    input wire [       23:0] eq_tgt,

    // sync events
    input wire        sm_align,
    input wire [15:0] sm_align_idx,
    input wire        sm_align_rec,
    input wire        sm_fail,

    // streaming LLRs
    input wire               sd_vld,
    input wire [        3:0] sd_cnt,
    input wire [LANES*6-1:0] sd_llr,
    input wire               sd_sof,
    input wire               sd_eof,

    // fragment descriptors and read gate
    input  wire         ctl_rd_gate,
    input  wire         ctl_fd_vld,
    output wire         ctl_fd_rdy,
    input  wire [ 79:0] ctl_fd_data,
    /* verilator lint_off UNUSEDSIGNAL */  // only the zone's step and the iters field are read
    input  wire [255:0] ctl_zone,
    input  wire [ 31:0] cfg_dec_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // decoder job
    output wire        dj_start,
    output wire [ 1:0] dj_slot,
    output wire [31:0] dj_lba,
    output wire [ 3:0] dj_iters,
    output wire        dj_final,
    output wire [ 2:0] dj_shift,
    output wire        dj_abort,
    input  wire        dj_done,
    input  wire        dj_ok,
    input  wire        dj_crc_ok,
    input  wire [11:0] dj_unsat,

    // decoder column load
    input  wire          dl_req,
    input  wire [   6:0] dl_col,
    input  wire          dl_own,
    output wire          dl_gnt,
    output wire          dl_vld,
    output wire [2303:0] dl_data,

    // decoder decoded and extrinsic columns
    input  wire          dw_vld,
    input  wire [   6:0] dw_col,
    input  wire [ 383:0] dw_data,
    output wire          dw_rdy,
    input  wire          dx_vld,
    input  wire [   6:0] dx_col,
    input  wire [2303:0] dx_data,
    output wire          dx_rdy,

    // read data and status
    output wire        m_rdata_tvalid,
    input  wire        m_rdata_tready,
    output wire [63:0] m_rdata_tdata,
    output wire        m_rdata_tlast,
    output wire        sb_stat_vld,
    input  wire        sb_stat_rdy,
    output wire [63:0] sb_stat_data,
    output wire [ 7:0] sb_stat_user,

    // averaging store registers
    input  wire        av_clr,
    output wire [ 3:0] av_reads,
    output wire [47:0] av_lba,
    output wire        av_clr_pend,

    // iterative soft detector
    output wire               it_pk_vld,
    output wire [        3:0] it_pk_cnt,
    output wire [LANES*8-1:0] it_pk_smp,
    output wire [  LANES-1:0] it_pk_era,
    output wire               it_pk_sof,
    output wire               it_pk_eof,
    output wire [       23:0] it_tgt,
    output wire [LANES*6-1:0] it_prior,
    input  wire               it_sd_vld,
    input  wire [        3:0] it_sd_cnt,
    input  wire [LANES*6-1:0] it_sd_llr,
    input  wire               it_sd_sof,
    input  wire               it_sd_eof
);

  /* verilator lint_off UNUSEDPARAM */  // shared header, only the status fields are used here
  `include "kkp_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ------------------------------------------------------------------------
  // Region sizes
  // ------------------------------------------------------------------------
  localparam integer SMP_BAUDS = 37504;
  localparam integer SMP_WORDS = SMP_BAUDS / (2 * LANES);
  localparam integer SMP_AW = $clog2(SMP_WORDS);
  localparam integer SMP_W = LANES * 18;
  localparam integer LLR_COLS = 96;
  localparam integer COL_W = 2304;
  localparam integer DEC_W = 384;
  localparam integer STORE_W = 3456;
  localparam integer TAG_W = 7;

  // ------------------------------------------------------------------------
  // Intake
  // ------------------------------------------------------------------------
  wire [      SLOTS-1:0] slot_busy_v;
  wire [      SLOTS-1:0] slot_pin;
  wire [SLOTS*TAG_W-1:0] slot_tag;
  wire                   al_vld;
  wire                   al_reclaim;
  wire [            1:0] al_slot;
  wire [           47:0] al_lba;
  wire                   al_keep;
  wire                   al_avg;
  wire                   we_vld;
  wire [           47:0] we_lba;
  wire                   we_rdy;
  wire [            3:0] al_budget;
  wire [           15:0] al_sectime;
  wire                   al_split;
  wire [           12:0] al_bytes;
  wire                   al_illegal;
  wire                   al_aborted;
  wire [           26:0] fq_pk_ent0;
  wire [           26:0] fq_pk_ent1;
  wire [            1:0] fq_pk_avail;
  wire [            1:0] fq_pk_adv;
  wire [           26:0] fq_sd_ent0;
  wire [           26:0] fq_sd_ent1;
  wire [            1:0] fq_sd_avail;
  wire [            1:0] fq_sd_adv;
  wire                   oq_vld;
  wire                   oq_slotless;
  wire [            1:0] oq_slot;
  wire [           31:0] oq_lba;
  wire [            8:0] oq_count;
  wire [            9:0] oq_flags;
  wire                   oq_pop;
  wire                   oq_lock;

  kkp_sbuf_intake #(
      .LANES(LANES),
      .SLOTS(SLOTS),
      .TAG_W(TAG_W)
  ) u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_fd_vld (ctl_fd_vld),
      .ctl_fd_rdy (ctl_fd_rdy),
      .ctl_fd_data(ctl_fd_data),
      .zone_step  (ctl_zone[KKP_Z_STEP_LSB+:24]),
      .ctl_rd_gate(ctl_rd_gate),
      .slot_busy  (slot_busy_v),
      .slot_pin   (slot_pin),
      .slot_tag   (slot_tag),
      .al_vld     (al_vld),
      .al_reclaim (al_reclaim),
      .al_slot    (al_slot),
      .al_lba     (al_lba),
      .al_keep    (al_keep),
      .al_avg     (al_avg),
      .al_budget  (al_budget),
      .al_sectime (al_sectime),
      .al_split   (al_split),
      .al_bytes   (al_bytes),
      .al_illegal (al_illegal),
      .al_aborted (al_aborted),
      .we_vld     (we_vld),
      .we_lba     (we_lba),
      .we_rdy     (we_rdy),
      .fq_pk_ent0 (fq_pk_ent0),
      .fq_pk_ent1 (fq_pk_ent1),
      .fq_pk_avail(fq_pk_avail),
      .fq_pk_adv  (fq_pk_adv),
      .fq_sd_ent0 (fq_sd_ent0),
      .fq_sd_ent1 (fq_sd_ent1),
      .fq_sd_avail(fq_sd_avail),
      .fq_sd_adv  (fq_sd_adv),
      .oq_vld     (oq_vld),
      .oq_slotless(oq_slotless),
      .oq_slot    (oq_slot),
      .oq_lba     (oq_lba),
      .oq_count   (oq_count),
      .oq_flags   (oq_flags),
      .oq_pop     (oq_pop),
      .oq_lock    (oq_lock)
  );

  // ------------------------------------------------------------------------
  // Sample capture
  // ------------------------------------------------------------------------
  wire              tg_vld;
  wire [       1:0] tg_slot;
  wire [      23:0] tg_data;
  wire              smp_wen;
  wire [       1:0] smp_slot;
  wire [SMP_AW-1:0] smp_addr;
  wire [ SMP_W-1:0] smp_wdata;
  wire              fl_vld;
  wire [       1:0] fl_slot;
  wire              fl_second;
  wire [      15:0] fl_len;

  kkp_sbuf_smpcap #(
      .LANES (LANES),
      .SLOTS (SLOTS),
      .TAG_W (TAG_W),
      .SMP_AW(SMP_AW)
  ) u_smpcap (
      .clk      (clk),
      .rst_n    (rst_n),
      .pk_vld   (pk_vld),
      .pk_cnt   (pk_cnt),
      .pk_smp   (pk_smp),
      .pk_era   (pk_era),
      .pk_sof   (pk_sof),
      .pk_eof   (pk_eof),
      .eq_tgt   (eq_tgt),
      .fq_ent0  (fq_pk_ent0),
      .fq_ent1  (fq_pk_ent1),
      .fq_avail (fq_pk_avail),
      .fq_adv   (fq_pk_adv),
      .slot_tag (slot_tag),
      .tg_vld   (tg_vld),
      .tg_slot  (tg_slot),
      .tg_data  (tg_data),
      .smp_wen  (smp_wen),
      .smp_slot (smp_slot),
      .smp_addr (smp_addr),
      .smp_wdata(smp_wdata),
      .fl_vld   (fl_vld),
      .fl_slot  (fl_slot),
      .fl_second(fl_second),
      .fl_len   (fl_len)
  );

  // ------------------------------------------------------------------------
  // LLR capture
  // ------------------------------------------------------------------------
  wire          fe_vld;
  wire [   1:0] fe_slot;
  wire          fe_second;
  wire          fe_close;
  wire          fe_fail;
  wire          fe_rec;
  wire          fe_trunc;
  wire [  15:0] fe_idx;
  wire          sx_vld;
  wire [   1:0] sx_slot;
  wire          lw_en;
  wire [   1:0] lw_slot;
  wire [   6:0] lw_col;
  wire [2303:0] lw_data;
  wire          sg_own;
  wire [   1:0] sg_slot;
  wire          sg_clr;
  wire          sg_wr;
  wire [   6:0] sg_wr_col;
  wire [2303:0] sg_wr_data;

  kkp_sbuf_llrcap #(
      .LANES(LANES),
      .SLOTS(SLOTS),
      .TAG_W(TAG_W)
  ) u_llrcap (
      .clk         (clk),
      .rst_n       (rst_n),
      .sd_vld      (sd_vld),
      .sd_cnt      (sd_cnt),
      .sd_llr      (sd_llr),
      .sd_sof      (sd_sof),
      .sd_eof      (sd_eof),
      .sm_align    (sm_align),
      .sm_align_idx(sm_align_idx),
      .sm_align_rec(sm_align_rec),
      .sm_fail     (sm_fail),
      .fq_ent0     (fq_sd_ent0),
      .fq_ent1     (fq_sd_ent1),
      .fq_avail    (fq_sd_avail),
      .fq_adv      (fq_sd_adv),
      .slot_tag    (slot_tag),
      .fe_vld      (fe_vld),
      .fe_slot     (fe_slot),
      .fe_second   (fe_second),
      .fe_close    (fe_close),
      .fe_fail     (fe_fail),
      .fe_rec      (fe_rec),
      .fe_trunc    (fe_trunc),
      .fe_idx      (fe_idx),
      .sx_vld      (sx_vld),
      .sx_slot     (sx_slot),
      .lw_en       (lw_en),
      .lw_slot     (lw_slot),
      .lw_col      (lw_col),
      .lw_data     (lw_data),
      .sg_own      (sg_own),
      .sg_slot     (sg_slot),
      .sg_wr       (sg_wr),
      .sg_wr_col   (sg_wr_col),
      .sg_wr_data  (sg_wr_data)
  );

  // ------------------------------------------------------------------------
  // Scheduler
  // ------------------------------------------------------------------------
  wire                dec_busy;
  wire                dec_lost;
  wire                it_lost;
  wire                it_start;
  wire [         1:0] it_slot;
  wire                it_abort;
  wire                it_done;
  wire                it_run;
  wire [        23:0] it_desc_tgt;
  wire [        15:0] it_desc_align0;
  wire [        15:0] it_desc_align1;
  wire [        15:0] it_desc_len0;
  wire [        15:0] it_desc_len1;
  wire                it_desc_split;
  wire [        12:0] it_desc_bytes;
  wire [        55:0] sx_desc;
  wire                fr_vld;
  wire [         1:0] fr_slot;
  wire [   SLOTS-1:0] slot_final;
  wire [   SLOTS-1:0] slot_result;
  wire [SLOTS*64-1:0] slot_stat;
  wire [   SLOTS-1:0] slot_ok;
  wire [   SLOTS-1:0] avg_wait;
  wire [ SLOTS*3-1:0] slot_shift;
  wire [ SLOTS*8-1:0] slot_user;
  wire [   SLOTS-1:0] slot_step_done;

  wire                dx_take = dx_vld && dx_rdy;

  kkp_sbuf_sched #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_iters     (cfg_dec_cfg[3:0]),
      .al_vld        (al_vld),
      .al_reclaim    (al_reclaim),
      .al_slot       (al_slot),
      .al_lba        (al_lba[31:0]),
      .al_budget     (al_budget),
      .al_sectime    (al_sectime),
      .al_split      (al_split),
      .al_bytes      (al_bytes),
      .al_illegal    (al_illegal),
      .al_aborted    (al_aborted),
      .tg_vld        (tg_vld),
      .tg_slot       (tg_slot),
      .tg_data       (tg_data),
      .fe_vld        (fe_vld),
      .fe_slot       (fe_slot),
      .fe_second     (fe_second),
      .fe_close      (fe_close),
      .fe_fail       (fe_fail),
      .fe_rec        (fe_rec),
      .fe_trunc      (fe_trunc),
      .fe_idx        (fe_idx),
      .fl_vld        (fl_vld),
      .fl_slot       (fl_slot),
      .fl_second     (fl_second),
      .fl_len        (fl_len),
      .sx_vld        (sx_vld),
      .sx_slot       (sx_slot),
      .sx_desc       (sx_desc),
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
      .dw_vld        (dw_vld),
      .dx_vld        (dx_vld),
      .dx_take       (dx_take),
      .dec_busy      (dec_busy),
      .dec_lost      (dec_lost),
      .it_start      (it_start),
      .it_slot       (it_slot),
      .it_abort      (it_abort),
      .it_done       (it_done),
      .it_run        (it_run),
      .it_lost       (it_lost),
      .it_desc_tgt   (it_desc_tgt),
      .it_desc_align0(it_desc_align0),
      .it_desc_align1(it_desc_align1),
      .it_desc_len0  (it_desc_len0),
      .it_desc_len1  (it_desc_len1),
      .it_desc_split (it_desc_split),
      .it_desc_bytes (it_desc_bytes),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .slot_busy     (slot_busy_v),
      .slot_final    (slot_final),
      .slot_result   (slot_result),
      .slot_stat     (slot_stat),
      .avg_wait      (avg_wait),
      .slot_shift    (slot_shift)
  );

  genvar g;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_ok
      assign slot_ok[g] = slot_stat[g*64+KKP_S_OK];
    end
  endgenerate

  // ------------------------------------------------------------------------
  // Iterative detector feed
  // ------------------------------------------------------------------------
  wire              iw_vld;
  wire [       6:0] iw_col;
  wire [ COL_W-1:0] iw_data;
  wire              iw_rdy;
  wire              ir_req;
  wire [       6:0] ir_col;
  wire              ir_gnt;
  wire              ir_vld;
  wire [ COL_W-1:0] ir_data;
  wire              sr_en;
  wire [SMP_AW-1:0] sr_addr;
  wire [ SMP_W-1:0] sr_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the feed's own view of its pass, checked against it_run
  wire              it_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  kkp_sbuf_itd #(
      .LANES (LANES),
      .SMP_AW(SMP_AW)
  ) u_itd (
      .clk           (clk),
      .rst_n         (rst_n),
      .it_start      (it_start),
      .it_slot       (it_slot),
      .it_abort      (it_abort),
      .it_done       (it_done),
      .it_busy       (it_busy),
      .it_desc_tgt   (it_desc_tgt),
      .it_desc_align0(it_desc_align0),
      .it_desc_align1(it_desc_align1),
      .it_desc_len0  (it_desc_len0),
      .it_desc_len1  (it_desc_len1),
      .it_desc_split (it_desc_split),
      .it_desc_bytes (it_desc_bytes),
      .sr_en         (sr_en),
      .sr_addr       (sr_addr),
      .sr_data       (sr_data),
      .ir_req        (ir_req),
      .ir_col        (ir_col),
      .ir_gnt        (ir_gnt),
      .ir_vld        (ir_vld),
      .ir_data       (ir_data),
      .iw_vld        (iw_vld),
      .iw_col        (iw_col),
      .iw_data       (iw_data),
      .iw_rdy        (iw_rdy),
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
      .it_sd_eof     (it_sd_eof)
  );

  // ------------------------------------------------------------------------
  // Release
  // ------------------------------------------------------------------------
  wire             rr_en;
  wire [      1:0] rr_slot;
  wire [      6:0] rr_col;
  wire [DEC_W-1:0] rr_data;

  kkp_sbuf_rel #(
      .SLOTS(SLOTS)
  ) u_rel (
      .clk           (clk),
      .rst_n         (rst_n),
      .oq_vld        (oq_vld),
      .oq_slotless   (oq_slotless),
      .oq_slot       (oq_slot),
      .oq_lba        (oq_lba),
      .oq_count      (oq_count),
      .oq_flags      (oq_flags),
      .oq_pop        (oq_pop),
      .oq_lock       (oq_lock),
      .slot_final    (slot_final),
      .slot_result   (slot_result),
      .slot_stat     (slot_stat),
      .slot_step_done(slot_step_done),
      .slot_user     (slot_user),
      .rr_en         (rr_en),
      .rr_slot       (rr_slot),
      .rr_col        (rr_col),
      .rr_data       (rr_data),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(m_rdata_tready),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .sb_stat_vld   (sb_stat_vld),
      .sb_stat_rdy   (sb_stat_rdy),
      .sb_stat_data  (sb_stat_data),
      .sb_stat_user  (sb_stat_user)
  );

  // ------------------------------------------------------------------------
  // Column ports
  // ------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // write strobes, read by the bound checker
  wire               dxw_vld;
  wire               dww_vld;
  wire               iww_vld;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               ld_rd;
  wire [        6:0] ld_col;
  wire [STORE_W-1:0] st_rdata;

  kkp_sbuf_col #(
      .LANES (LANES),
      .SLOTS (SLOTS),
      .SMP_AW(SMP_AW)
  ) u_col (
      .clk      (clk),
      .rst_n    (rst_n),
      .dec_busy (dec_busy),
      .dj_start (dj_start),
      .dj_slot  (dj_slot),
      .dj_shift (dj_shift),
      .dj_abort (dj_abort),
      .dec_lost (dec_lost),
      .it_start (it_start),
      .it_slot  (it_slot),
      .it_run   (it_run),
      .it_abort (it_abort),
      .it_lost  (it_lost),
      .al_vld   (al_vld),
      .al_slot  (al_slot),
      .lw_en    (lw_en),
      .lw_slot  (lw_slot),
      .lw_col   (lw_col),
      .lw_data  (lw_data),
      .dl_req   (dl_req),
      .dl_col   (dl_col),
      .dl_own   (dl_own),
      .dl_gnt   (dl_gnt),
      .dw_vld   (dw_vld),
      .dw_col   (dw_col),
      .dw_data  (dw_data),
      .dw_rdy   (dw_rdy),
      .dx_vld   (dx_vld),
      .dx_col   (dx_col),
      .dx_data  (dx_data),
      .dx_rdy   (dx_rdy),
      .ir_req   (ir_req),
      .ir_col   (ir_col),
      .ir_gnt   (ir_gnt),
      .ir_vld   (ir_vld),
      .ir_data  (ir_data),
      .iw_vld   (iw_vld),
      .iw_col   (iw_col),
      .iw_data  (iw_data),
      .iw_rdy   (iw_rdy),
      .dxw_vld  (dxw_vld),
      .dww_vld  (dww_vld),
      .iww_vld  (iww_vld),
      .ld_rd    (ld_rd),
      .ld_col   (ld_col),
      .st_rdata (st_rdata),
      .dl_vld   (dl_vld),
      .dl_data  (dl_data),
      .sx_vld   (sx_vld),
      .sx_slot  (sx_slot),
      .sx_desc  (sx_desc),
      .rr_en    (rr_en),
      .rr_slot  (rr_slot),
      .rr_col   (rr_col),
      .rr_data  (rr_data),
      .smp_wen  (smp_wen),
      .smp_slot (smp_slot),
      .smp_addr (smp_addr),
      .smp_wdata(smp_wdata),
      .sr_en    (sr_en),
      .sr_addr  (sr_addr),
      .sr_data  (sr_data)
  );

  // ------------------------------------------------------------------------
  // Averaging store and staging region
  // ------------------------------------------------------------------------
  wire             sw_start;
  wire [     47:0] sw_lba;
  wire             sw_busy;
  wire             sw_done;
  wire             sw_updated;
  wire             sw_full;
  wire             sg_rd;
  wire [      6:0] sg_rd_col;
  wire [COL_W-1:0] sg_rd_data;
  wire             em_req;
  wire [     47:0] em_lba;
  wire             av_hold;

  kkp_sbuf_store u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .ld_rd      (ld_rd),
      .ld_col     (ld_col),
      .st_rdata   (st_rdata),
      .sw_start   (sw_start),
      .sw_lba     (sw_lba),
      .sw_busy    (sw_busy),
      .sw_done    (sw_done),
      .sw_updated (sw_updated),
      .sw_full    (sw_full),
      .sg_rd      (sg_rd),
      .sg_rd_col  (sg_rd_col),
      .sg_rd_data (sg_rd_data),
      .em_req     (em_req),
      .em_lba     (em_lba),
      .av_clr     (av_clr),
      .av_hold    (av_hold),
      .av_reads   (av_reads),
      .av_lba     (av_lba),
      .av_clr_pend(av_clr_pend)
  );

  kkp_sbuf_stage #(
      .COLS(LLR_COLS)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .sg_clr    (sg_clr),
      .sg_wr     (sg_wr),
      .sg_wr_col (sg_wr_col),
      .sg_wr_data(sg_wr_data),
      .sg_rd     (sg_rd),
      .sg_rd_col (sg_rd_col),
      .sg_rd_data(sg_rd_data)
  );

  // ------------------------------------------------------------------------
  // Store order
  // ------------------------------------------------------------------------
  kkp_sbuf_order #(
      .SLOTS(SLOTS)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .al_vld        (al_vld),
      .al_slot       (al_slot),
      .al_keep       (al_keep),
      .al_avg        (al_avg),
      .al_lba        (al_lba),
      .we_vld        (we_vld),
      .we_lba        (we_lba),
      .we_rdy        (we_rdy),
      .fe_vld        (fe_vld),
      .fe_slot       (fe_slot),
      .fe_close      (fe_close),
      .fe_fail       (fe_fail),
      .slot_final    (slot_final),
      .slot_ok       (slot_ok),
      .dj_start      (dj_start),
      .dj_slot       (dj_slot),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .avg_wait      (avg_wait),
      .slot_shift    (slot_shift),
      .slot_user     (slot_user),
      .slot_step_done(slot_step_done),
      .slot_pin      (slot_pin),
      .sg_own        (sg_own),
      .sg_slot       (sg_slot),
      .sg_clr        (sg_clr),
      .sw_start      (sw_start),
      .sw_lba        (sw_lba),
      .em_req        (em_req),
      .em_lba        (em_lba),
      .av_hold       (av_hold),
      .sw_busy       (sw_busy),
      .sw_done       (sw_done),
      .sw_updated    (sw_updated),
      .sw_full       (sw_full),
      .av_reads      (av_reads),
      .av_lba        (av_lba)
  );

endmodule
