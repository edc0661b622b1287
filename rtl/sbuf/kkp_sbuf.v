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
    input  wire        ctl_fd_vld,
    output wire        ctl_fd_rdy,
    input  wire [63:0] ctl_fd_data,
    /* verilator lint_off UNUSEDSIGNAL */  // bits above the iters field belong to the decoder
    input  wire [31:0] cfg_dec_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // decoder job
    output reg         dj_start,
    output reg  [ 1:0] dj_slot,
    output reg  [31:0] dj_lba,
    output reg  [ 3:0] dj_iters,
    output reg         dj_final,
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
    output wire [63:0] sb_stat_data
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
  localparam integer DEC_COLS = 87;
  localparam [6:0] DESC_COL = 7'd86;
  localparam integer COL_W = 2304;
  localparam integer DEC_W = 384;
  localparam integer DQ_DEPTH = 4;
  localparam integer SW = (SLOTS > 2) ? 2 : 1;

  // ------------------------------------------------------------------------
  // Intake
  // ------------------------------------------------------------------------
  wire [SLOTS-1:0] slot_busy_v;
  wire             al_vld;
  wire [      1:0] al_slot;
  wire [     31:0] al_lba;
  wire [      3:0] al_budget;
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
      .SLOTS(SLOTS)
  ) u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_fd_vld (ctl_fd_vld),
      .ctl_fd_rdy (ctl_fd_rdy),
      .ctl_fd_data(ctl_fd_data),
      .slot_busy  (slot_busy_v),
      .al_vld     (al_vld),
      .al_slot    (al_slot),
      .al_lba     (al_lba),
      .al_budget  (al_budget),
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
      .smp_wdata(smp_wdata)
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
  // Slot descriptors
  // ------------------------------------------------------------------------
  reg [   SLOTS-1:0] sl_busy;
  reg [   SLOTS-1:0] sl_final;
  reg [   SLOTS-1:0] sl_res;
  reg [   SLOTS-1:0] sl_ok;
  reg [   SLOTS-1:0] sl_crc;
  reg [   SLOTS-1:0] sl_rec;
  reg [   SLOTS-1:0] sl_trunc;
  reg [   SLOTS-1:0] sl_sfail;
  reg [   SLOTS-1:0] sl_illegal;
  reg [   SLOTS-1:0] sl_aborted;
  reg [        31:0] sl_lba     [0:SLOTS-1];
  reg [         3:0] sl_budget  [0:SLOTS-1];
  reg [        11:0] sl_unsat   [0:SLOTS-1];
  reg [LLR_COLS-1:0] sl_colv    [0:SLOTS-1];
  reg [        23:0] sl_tgt     [0:SLOTS-1];
  reg [        15:0] sl_align0  [0:SLOTS-1];
  reg [        15:0] sl_align1  [0:SLOTS-1];

  assign slot_busy_v = sl_busy;

  // decoder state
  reg dec_busy;
  reg dxw_vld;
  reg [6:0] dxw_col;
  reg [2303:0] dxw_data;
  reg dww_vld;
  reg [6:0] dww_col;
  reg [383:0] dww_data;

  // decoder queue
  reg [1:0] dq_mem[0:DQ_DEPTH-1];
  reg [2:0] dq_wp;
  reg [2:0] dq_rp;
  wire dq_vld = (dq_wp != dq_rp);
  wire [1:0] dq_head = dq_mem[dq_rp[1:0]];
  wire              sx_decode = sx_vld && !(sl_sfail[sx_slot[SW-1:0]] || sl_illegal[sx_slot[SW-1:0]] || sl_aborted[sx_slot[SW-1:0]]);
  wire dj_take = !dec_busy && !dj_start && dq_vld;

  // release
  wire fr_vld;
  wire [1:0] fr_slot;

  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_busy    <= {SLOTS{1'b0}};
      sl_final   <= {SLOTS{1'b0}};
      sl_res     <= {SLOTS{1'b0}};
      sl_ok      <= {SLOTS{1'b0}};
      sl_crc     <= {SLOTS{1'b0}};
      sl_rec     <= {SLOTS{1'b0}};
      sl_trunc   <= {SLOTS{1'b0}};
      sl_sfail   <= {SLOTS{1'b0}};
      sl_illegal <= {SLOTS{1'b0}};
      sl_aborted <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        sl_lba[s]    <= 32'd0;
        sl_budget[s] <= 4'd0;
        sl_unsat[s]  <= 12'd0;
        sl_colv[s]   <= {LLR_COLS{1'b0}};
        sl_tgt[s]    <= 24'd0;
        sl_align0[s] <= 16'd0;
        sl_align1[s] <= 16'd0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        // allocation
        if (al_vld && (al_slot == s[1:0])) begin
          sl_busy[s]    <= 1'b1;
          sl_final[s]   <= 1'b0;
          sl_res[s]     <= 1'b0;
          sl_ok[s]      <= 1'b0;
          sl_crc[s]     <= 1'b0;
          sl_rec[s]     <= 1'b0;
          sl_trunc[s]   <= 1'b0;
          sl_sfail[s]   <= 1'b0;
          sl_illegal[s] <= al_illegal;
          sl_aborted[s] <= al_aborted;
          sl_lba[s]     <= al_lba;
          sl_budget[s]  <= al_budget;
          sl_unsat[s]   <= 12'd0;
          sl_colv[s]    <= {LLR_COLS{1'b0}};
          sl_tgt[s]     <= 24'd0;
          sl_align0[s]  <= 16'd0;
          sl_align1[s]  <= 16'd0;
        end

        // target snapshot
        if (tg_vld && (tg_slot == s[1:0])) begin
          sl_tgt[s] <= tg_data;
        end

        // fragment outcome
        if (fe_vld && (fe_slot == s[1:0])) begin
          if (fe_close) begin
            sl_aborted[s] <= 1'b1;
          end
          if (fe_fail) begin
            sl_sfail[s] <= 1'b1;
          end
          if (fe_rec) begin
            sl_rec[s] <= 1'b1;
          end
          if (fe_trunc) begin
            sl_trunc[s] <= 1'b1;
          end
          if (fe_second) begin
            sl_align1[s] <= fe_idx;
          end else begin
            sl_align0[s] <= fe_idx;
          end
        end

        // columns written
        if (lw_en && (lw_slot == s[1:0])) begin
          sl_colv[s][lw_col] <= 1'b1;
        end
        if (dxw_vld && (dj_slot == s[1:0])) begin
          sl_colv[s][dxw_col] <= 1'b1;
        end

        // capture done
        if (sx_vld && (sx_slot == s[1:0])) begin
          if (!sx_decode) begin
            sl_final[s] <= 1'b1;
          end
        end

        // pass result
        if (dec_busy && dj_done && (dj_slot == s[1:0])) begin
          sl_res[s]   <= 1'b1;
          sl_ok[s]    <= dj_ok;
          sl_crc[s]   <= dj_crc_ok;
          sl_unsat[s] <= dj_unsat;
          sl_final[s] <= 1'b1;
        end

        // release end
        if (fr_vld && (fr_slot == s[1:0])) begin
          sl_busy[s]  <= 1'b0;
          sl_final[s] <= 1'b0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Decoder job control
  // ------------------------------------------------------------------------
  assign dj_abort = 1'b0;
  assign dw_rdy   = dec_busy;
  assign dx_rdy   = dec_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wp    <= 3'd0;
      dq_rp    <= 3'd0;
      dec_busy <= 1'b0;
      dj_start <= 1'b0;
      dj_slot  <= 2'd0;
      dj_lba   <= 32'd0;
      dj_iters <= 4'd0;
      dj_final <= 1'b0;
      dxw_vld  <= 1'b0;
      dxw_col  <= 7'd0;
      dww_vld  <= 1'b0;
      dww_col  <= 7'd0;
      for (s = 0; s < DQ_DEPTH; s = s + 1) begin
        dq_mem[s] <= 2'd0;
      end
    end else begin
      if (sx_decode) begin
        dq_mem[dq_wp[1:0]] <= sx_slot;
        dq_wp <= dq_wp + 1'b1;
      end

      dj_start <= dj_take;
      if (dj_take) begin
        dq_rp    <= dq_rp + 1'b1;
        dec_busy <= 1'b1;
        dj_slot  <= dq_head;
        dj_lba   <= sl_lba[dq_head[SW-1:0]];
        dj_iters <= cfg_dec_cfg[3:0];
        dj_final <= (sl_budget[dq_head[SW-1:0]] <= 4'd1);
      end else if (dec_busy && dj_done) begin
        dec_busy <= 1'b0;
      end

      dxw_vld <= dx_vld && dx_rdy;
      dww_vld <= dw_vld && dw_rdy;
      if (dx_vld && dx_rdy) begin
        dxw_col <= dx_col;
      end
      if (dw_vld && dw_rdy) begin
        dww_col <= dw_col;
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
  end

  // ------------------------------------------------------------------------
  // Column load port
  // ------------------------------------------------------------------------
  // Capture keeps priority on the LLR RAM, then extrinsic writes. The grant
  // is a ready: a request is taken in a cycle with dl_req and dl_gnt high.
  wire cap_on_dec = lw_en && (lw_slot == dj_slot);
  wire dl_take = dl_req && dl_gnt;
  assign dl_gnt = dec_busy && !dxw_vld && !cap_on_dec;

  reg              dlr_pend;
  reg  [   SW-1:0] dlr_slot;
  reg  [      6:0] dlr_col;
  wire [COL_W-1:0] llr_rdata[0:SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlr_pend <= 1'b0;
      dlr_slot <= {SW{1'b0}};
      dlr_col  <= 7'd0;
      dl_vld   <= 1'b0;
    end else begin
      dlr_pend <= dl_take;
      if (dl_take) begin
        dlr_slot <= dj_slot[SW-1:0];
        dlr_col  <= dl_col;
      end
      dl_vld <= dlr_pend;
    end
  end

  always @(posedge clk) begin
    if (dlr_pend) begin
      dl_data <= sl_colv[dlr_slot][dlr_col] ? llr_rdata[dlr_slot] : {COL_W{1'b0}};
    end
  end

  // ------------------------------------------------------------------------
  // Release
  // ------------------------------------------------------------------------
  wire                rr_en;
  wire [         1:0] rr_slot;
  wire [         6:0] rr_col;
  wire [   DEC_W-1:0] dec_rdata [0:SLOTS-1];
  reg  [      SW-1:0] rr_slot_q;
  reg  [SLOTS*64-1:0] slot_stat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_slot_q <= {SW{1'b0}};
    end else if (rr_en) begin
      rr_slot_q <= rr_slot[SW-1:0];
    end
  end

  always @(*) begin
    slot_stat = {(SLOTS * 64) {1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_stat[s*64+KKP_S_KIND_LSB+:4] = KKP_ST_READ;
      slot_stat[s*64 + KKP_S_OK]                           = sl_res[s] && sl_ok[s] && sl_crc[s]
                                                                   && !(sl_sfail[s] || sl_illegal[s] || sl_aborted[s]);
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_RECOVERED] = sl_rec[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_TRUNCATED] = sl_trunc[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_SYNCFAIL] = sl_sfail[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_MISCORR] = sl_res[s] && sl_ok[s] && !sl_crc[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_ILLEGAL] = sl_illegal[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_ABORTED] = sl_aborted[s];
      slot_stat[s*64+KKP_S_ITER_LSB+:4] = {3'd0, sl_res[s]};
      slot_stat[s*64+KKP_S_UNSAT_LSB+:12] = sl_res[s] ? sl_unsat[s] : 12'd0;
      slot_stat[s*64+KKP_S_LBA_LSB+:32] = sl_lba[s];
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
      .slot_final    (sl_final),
      .slot_result   (sl_res),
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
  wire [SW-1:0] sx_index = sx_slot[SW-1:0];
  wire [DEC_W-1:0] desc_word = {
    {(DEC_W - 56) {1'b0}}, sl_align1[sx_index], sl_align0[sx_index], sl_tgt[sx_index]
  };

  // ------------------------------------------------------------------------
  // Slot RAMs
  // ------------------------------------------------------------------------
  genvar g;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      // samples region
      wire             smp_en = smp_wen && (smp_slot == g);
      /* verilator lint_off UNUSEDSIGNAL */ // samples are read by the iterative detector, which follows
      wire [SMP_W-1:0] smp_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      kkp_ram_sp #(
          .WIDTH(SMP_W),
          .DEPTH(SMP_WORDS)
      ) u_smp (
          .clk  (clk),
          .en   (smp_en),
          .we   (1'b1),
          .addr (smp_addr),
          .wdata(smp_wdata),
          .rdata(smp_rdata)
      );

      // LLR region
      wire             llr_cap = lw_en && (lw_slot == g);
      wire             llr_dx = dxw_vld && (dj_slot == g);
      wire             llr_dl = dl_take && (dj_slot == g);
      wire             llr_en = llr_cap || llr_dx || llr_dl;
      wire             llr_we = llr_cap || llr_dx;
      wire [      6:0] llr_addr = llr_cap ? lw_col : (llr_dx ? dxw_col : dl_col);
      wire [COL_W-1:0] llr_wdata = llr_cap ? lw_data : dxw_data;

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
