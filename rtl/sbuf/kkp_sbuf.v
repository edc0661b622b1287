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

    // fragment descriptors
    input  wire         ctl_fd_vld,
    output wire         ctl_fd_rdy,
    input  wire [ 63:0] ctl_fd_data,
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
    output wire        dj_abort,
    input  wire        dj_done,
    input  wire        dj_ok,
    input  wire        dj_crc_ok,
    input  wire [11:0] dj_unsat,

    // decoder column load
    input  wire          dl_req,
    input  wire [   6:0] dl_col,
    output wire          dl_gnt,
    output reg           dl_vld,
    output reg  [2303:0] dl_data,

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
  localparam integer COL_SPAN = 128;
  localparam integer DEC_COLS = 87;
  localparam [6:0] DESC_COL = 7'd86;
  localparam integer COL_W = 2304;
  localparam integer DEC_W = 384;
  localparam integer SW = (SLOTS > 2) ? 2 : 1;

  // ------------------------------------------------------------------------
  // Intake
  // ------------------------------------------------------------------------
  wire [SLOTS-1:0] slot_busy_v;
  wire             al_vld;
  wire [      1:0] al_slot;
  wire [     31:0] al_lba;
  wire [      3:0] al_budget;
  wire [     15:0] al_sectime;
  wire             al_split;
  wire [     12:0] al_bytes;
  wire             al_illegal;
  wire             al_aborted;
  wire [     19:0] fq_pk_ent0;
  wire [     19:0] fq_pk_ent1;
  wire [      1:0] fq_pk_avail;
  wire [      1:0] fq_pk_adv;
  wire [     19:0] fq_sd_ent0;
  wire [     19:0] fq_sd_ent1;
  wire [      1:0] fq_sd_avail;
  wire [      1:0] fq_sd_adv;
  wire             oq_vld;
  wire             oq_slotless;
  wire [      1:0] oq_slot;
  wire [     31:0] oq_lba;
  wire [      8:0] oq_count;
  wire [      9:0] oq_flags;
  wire             oq_pop;
  wire             oq_lock;

  kkp_sbuf_intake #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_fd_vld (ctl_fd_vld),
      .ctl_fd_rdy (ctl_fd_rdy),
      .ctl_fd_data(ctl_fd_data),
      .zone_step  (ctl_zone[KKP_Z_STEP_LSB+:24]),
      .slot_busy  (slot_busy_v),
      .al_vld     (al_vld),
      .al_slot    (al_slot),
      .al_lba     (al_lba),
      .al_budget  (al_budget),
      .al_sectime (al_sectime),
      .al_split   (al_split),
      .al_bytes   (al_bytes),
      .al_illegal (al_illegal),
      .al_aborted (al_aborted),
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

  kkp_sbuf_llrcap #(
      .LANES(LANES)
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
      .lw_data     (lw_data)
  );

  // ------------------------------------------------------------------------
  // Scheduler
  // ------------------------------------------------------------------------
  wire                dec_busy;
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

  wire                dx_take = dx_vld && dx_rdy;

  kkp_sbuf_sched #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_iters     (cfg_dec_cfg[3:0]),
      .al_vld        (al_vld),
      .al_slot       (al_slot),
      .al_lba        (al_lba),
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
      .dj_abort      (dj_abort),
      .dj_done       (dj_done),
      .dj_ok         (dj_ok),
      .dj_crc_ok     (dj_crc_ok),
      .dj_unsat      (dj_unsat),
      .dw_vld        (dw_vld),
      .dx_vld        (dx_vld),
      .dx_take       (dx_take),
      .dec_busy      (dec_busy),
      .it_start      (it_start),
      .it_slot       (it_slot),
      .it_abort      (it_abort),
      .it_done       (it_done),
      .it_run        (it_run),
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
      .slot_stat     (slot_stat)
  );

  // ------------------------------------------------------------------------
  // Column flags
  // ------------------------------------------------------------------------
  // A column whose flag is clear reads as zero, so allocation needs no sweep
  // of the LLR RAM.
  reg     [LLR_COLS-1:0] sl_colv                    [0:SLOTS-1];

  reg                    dxw_vld;
  reg     [         6:0] dxw_col;
  reg     [   COL_W-1:0] dxw_data;
  reg                    dww_vld;
  reg     [         6:0] dww_col;
  reg     [   DEC_W-1:0] dww_data;
  reg                    iww_vld;
  reg     [         6:0] iww_col;
  reg     [   COL_W-1:0] iww_data;

  wire                   iw_vld;
  wire    [         6:0] iw_col;
  wire    [   COL_W-1:0] iw_data;
  wire                   iw_rdy;
  wire                   iw_take = iw_vld && iw_rdy;

  integer                s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        sl_colv[s] <= {LLR_COLS{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (al_vld && (al_slot == s[1:0])) begin
          sl_colv[s] <= {LLR_COLS{1'b0}};
        end else begin
          if (lw_en && (lw_slot == s[1:0])) begin
            sl_colv[s][lw_col] <= 1'b1;
          end
          if (dxw_vld && (dj_slot == s[1:0])) begin
            sl_colv[s][dxw_col] <= 1'b1;
          end
          if (iww_vld && (it_slot == s[1:0])) begin
            sl_colv[s][iww_col] <= 1'b1;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Column writes
  // ------------------------------------------------------------------------
  // While the feed works on the slot of a decoder pass in its write-out, the
  // slot's LLR port runs a fixed round of four cycles: dx write, dl read, iw
  // write, ir read. A write taken in one cycle lands in the next, so its
  // ready is high one cycle ahead of its turn.
  localparam [1:0] PH_DX = 2'd0;
  localparam [1:0] PH_DL = 2'd1;
  localparam [1:0] PH_IW = 2'd2;
  localparam [1:0] PH_IR = 2'd3;

  reg  [1:0] phase;
  wire       shared = dec_busy && it_run && (dj_slot == it_slot);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PH_DX;
    end else begin
      phase <= phase + 2'd1;
    end
  end

  assign dw_rdy = dec_busy && !dj_abort;
  assign dx_rdy = dec_busy && !dj_abort && (!shared || (phase == PH_DX - 2'd1));
  assign iw_rdy = it_run && !it_abort && (!shared || (phase == PH_IW - 2'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dxw_vld <= 1'b0;
      dxw_col <= 7'd0;
      dww_vld <= 1'b0;
      dww_col <= 7'd0;
      iww_vld <= 1'b0;
      iww_col <= 7'd0;
    end else begin
      dxw_vld <= dx_vld && dx_rdy;
      dww_vld <= dw_vld && dw_rdy;
      iww_vld <= iw_take;
      if (dx_vld && dx_rdy) begin
        dxw_col <= dx_col;
      end
      if (dw_vld && dw_rdy) begin
        dww_col <= dw_col;
      end
      if (iw_take) begin
        iww_col <= iw_col;
      end
    end
  end

  always @(posedge clk) begin
    if (dx_vld && dx_rdy) begin
      dxw_data <= dx_data;
    end
    if (dw_vld && dw_rdy) begin
      dww_data <= dw_data;
    end
    if (iw_take) begin
      iww_data <= iw_data;
    end
  end

  // ------------------------------------------------------------------------
  // Column reads
  // ------------------------------------------------------------------------
  // Capture keeps priority on the LLR RAM, then the column writes. The read
  // grants leave capture out: a slot that is decoded or iterated has ended its
  // capture (asserted), and the grants stay short paths from registers.
  wire             ir_req;
  wire [      6:0] ir_col;
  wire             ir_gnt;
  reg              ir_vld;
  reg  [COL_W-1:0] ir_data;

  wire             same_slot = (dj_slot == it_slot);
  wire             dec_port_busy = dxw_vld || (iww_vld && same_slot);
  wire             it_port_busy = iww_vld || (dxw_vld && same_slot);
  wire             dl_take = dl_req && dl_gnt;
  wire             ir_take = ir_req && ir_gnt;

  // The feed reads a column of the decoder's slot only once the pass has
  // written that column's extrinsics. Its requests never pass the column
  // after the last one granted, so the bound is kept in a register.
  reg  [      6:0] ext_mark;
  reg  [      6:0] ir_next;
  wire             prior_ok = !(dec_busy && same_slot) || (ir_next < ext_mark);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_mark <= 7'd0;
      ir_next  <= 7'd0;
    end else begin
      if (dj_start) begin
        ext_mark <= 7'd0;
      end else if (dxw_vld) begin
        ext_mark <= ext_mark + 7'd1;
      end
      if (it_start) begin
        ir_next <= 7'd0;
      end else if (ir_take) begin
        ir_next <= ir_col + 7'd1;
      end
    end
  end

  assign dl_gnt = dec_busy && !dec_port_busy && (!shared || (phase == PH_DL));
  assign ir_gnt = it_run && !it_abort && !it_port_busy && prior_ok && (!shared || (phase == PH_IR));

  reg              dlr_pend;
  reg  [   SW-1:0] dlr_slot;
  reg  [      6:0] dlr_col;
  reg              irr_pend;
  reg  [   SW-1:0] irr_slot;
  reg  [      6:0] irr_col;
  wire [COL_W-1:0] llr_rdata[0:SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlr_pend <= 1'b0;
      dlr_slot <= {SW{1'b0}};
      dlr_col  <= 7'd0;
      dl_vld   <= 1'b0;
      irr_pend <= 1'b0;
      irr_slot <= {SW{1'b0}};
      irr_col  <= 7'd0;
      ir_vld   <= 1'b0;
    end else begin
      dlr_pend <= dl_take;
      if (dl_take) begin
        dlr_slot <= dj_slot[SW-1:0];
        dlr_col  <= dl_col;
      end
      dl_vld   <= dlr_pend;
      irr_pend <= ir_take;
      if (ir_take) begin
        irr_slot <= it_slot[SW-1:0];
        irr_col  <= ir_col;
      end
      ir_vld <= irr_pend;
    end
  end

  // The flags are widened with clear entries to the span of a column index,
  // so that an index past the last column reads zero and stays in the array.
  wire [COL_SPAN-1:0] dl_flags = {{(COL_SPAN - LLR_COLS) {1'b0}}, sl_colv[dlr_slot]};
  wire [COL_SPAN-1:0] ir_flags = {{(COL_SPAN - LLR_COLS) {1'b0}}, sl_colv[irr_slot]};

  always @(posedge clk) begin
    if (dlr_pend) begin
      dl_data <= dl_flags[dlr_col] ? llr_rdata[dlr_slot] : {COL_W{1'b0}};
    end
    if (irr_pend) begin
      ir_data <= ir_flags[irr_col] ? llr_rdata[irr_slot] : {COL_W{1'b0}};
    end
  end

  // ------------------------------------------------------------------------
  // Iterative detector feed
  // ------------------------------------------------------------------------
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
  wire [DEC_W-1:0] dec_rdata [0:SLOTS-1];
  reg  [   SW-1:0] rr_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_slot_q <= {SW{1'b0}};
    end else if (rr_en) begin
      rr_slot_q <= rr_slot[SW-1:0];
    end
  end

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
      .rr_en         (rr_en),
      .rr_slot       (rr_slot),
      .rr_col        (rr_col),
      .rr_data       (dec_rdata[rr_slot_q]),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(m_rdata_tready),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .sb_stat_vld   (sb_stat_vld),
      .sb_stat_rdy   (sb_stat_rdy),
      .sb_stat_data  (sb_stat_data)
  );

  // ------------------------------------------------------------------------
  // Descriptor word, written after the last word of the decoded region
  // ------------------------------------------------------------------------
  wire [DEC_W-1:0] desc_word = {{(DEC_W - 56) {1'b0}}, sx_desc};

  // ------------------------------------------------------------------------
  // Slot RAMs
  // ------------------------------------------------------------------------
  wire [SMP_W-1:0] smp_rdata[0:SLOTS-1];
  reg  [   SW-1:0] sr_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_slot_q <= {SW{1'b0}};
    end else if (sr_en) begin
      sr_slot_q <= it_slot[SW-1:0];
    end
  end

  assign sr_data = smp_rdata[sr_slot_q];

  genvar g;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      // samples region, capture first
      wire              smp_cap = smp_wen && (smp_slot == g);
      wire              smp_it = sr_en && (it_slot == g);
      wire [SMP_AW-1:0] smp_port_addr = smp_cap ? smp_addr : sr_addr;

      kkp_ram_sp #(
          .WIDTH(SMP_W),
          .DEPTH(SMP_WORDS)
      ) u_smp (
          .clk  (clk),
          .en   (smp_cap || smp_it),
          .we   (smp_cap),
          .addr (smp_port_addr),
          .wdata(smp_wdata),
          .rdata(smp_rdata[g])
      );

      // LLR region, fixed priority: capture, dx, iw, dl, ir
      wire             llr_cap = lw_en && (lw_slot == g);
      wire             llr_dx = dxw_vld && (dj_slot == g);
      wire             llr_iw = iww_vld && (it_slot == g);
      wire             llr_dl = dl_take && (dj_slot == g);
      wire             llr_ir = ir_take && (it_slot == g);
      wire             llr_en = llr_cap || llr_dx || llr_iw || llr_dl || llr_ir;
      wire             llr_we = llr_cap || llr_dx || llr_iw;
      reg  [      6:0] llr_addr;
      reg  [COL_W-1:0] llr_wdata;

      always @(*) begin
        if (llr_cap) begin
          llr_addr  = lw_col;
          llr_wdata = lw_data;
        end else if (llr_dx) begin
          llr_addr  = dxw_col;
          llr_wdata = dxw_data;
        end else if (llr_iw) begin
          llr_addr  = iww_col;
          llr_wdata = iww_data;
        end else if (llr_dl) begin
          llr_addr  = dl_col;
          llr_wdata = dxw_data;
        end else begin
          llr_addr  = ir_col;
          llr_wdata = iww_data;
        end
      end

      kkp_ram_sp #(
          .WIDTH(COL_W),
          .DEPTH(LLR_COLS)
      ) u_llr (
          .clk  (clk),
          .en   (llr_en),
          .we   (llr_we),
          .addr (llr_addr),
          .wdata(llr_wdata),
          .rdata(llr_rdata[g])
      );

      // decoded region
      wire             desc_wr = sx_vld && (sx_slot == g);
      wire             dec_wr = dww_vld && (dj_slot == g);
      wire             dec_rd = rr_en && (rr_slot == g) && !dec_wr && !desc_wr;
      wire [      6:0] dec_addr = desc_wr ? DESC_COL : (dec_wr ? dww_col : rr_col);
      wire [DEC_W-1:0] dec_wdata = desc_wr ? desc_word : dww_data;

      kkp_ram_sp #(
          .WIDTH(DEC_W),
          .DEPTH(DEC_COLS)
      ) u_dec (
          .clk  (clk),
          .en   (desc_wr || dec_wr || dec_rd),
          .we   (desc_wr || dec_wr),
          .addr (dec_addr),
          .wdata(dec_wdata),
          .rdata(dec_rdata[g])
      );
    end
  endgenerate

endmodule
