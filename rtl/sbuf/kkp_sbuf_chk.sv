// ============================================================================
// kkp_sbuf_chk.sv : sector buffer handshake and ordering assertions
// ============================================================================

module kkp_sbuf_chk #(
    parameter int LANES = 8,
    parameter int SLOTS = 4,
    parameter int TAG_W = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctl_fd_vld,
    input logic                   ctl_fd_rdy,
    input logic [           79:0] ctl_fd_data,
    input logic                   m_rdata_tvalid,
    input logic                   m_rdata_tready,
    input logic [           63:0] m_rdata_tdata,
    input logic                   m_rdata_tlast,
    input logic                   sb_stat_vld,
    input logic                   sb_stat_rdy,
    input logic [           63:0] sb_stat_data,
    input logic                   dj_start,
    input logic [            1:0] dj_slot,
    input logic                   dj_abort,
    input logic                   dj_done,
    input logic                   dec_busy,
    input logic                   dl_req,
    input logic                   dl_gnt,
    input logic                   dl_vld,
    input logic                   dw_vld,
    input logic                   dw_rdy,
    input logic [            6:0] dw_col,
    input logic                   dx_vld,
    input logic                   dx_rdy,
    input logic [            6:0] dx_col,
    input logic                   smp_wen,
    input logic [            1:0] smp_slot,
    input logic [           15:0] smp_addr,
    input logic                   lw_en,
    input logic [            1:0] lw_slot,
    input logic [            6:0] lw_col,
    input logic                   al_vld,
    input logic [            1:0] al_slot,
    input logic                   sx_vld,
    input logic [            1:0] sx_slot,
    input logic                   fr_vld,
    input logic [            1:0] fr_slot,
    input logic                   dxw_vld,
    input logic                   dww_vld,
    input logic                   rr_en,
    input logic [            1:0] rr_slot,
    input logic                   oq_vld,
    input logic                   oq_slotless,
    input logic [            1:0] oq_slot,
    input logic [      SLOTS-1:0] slot_final,
    input logic                   iww_vld,
    input logic [            1:0] it_slot,
    input logic                   ir_req,
    input logic                   ir_gnt,
    input logic                   iw_vld,
    input logic [            6:0] iw_col,
    input logic                   ld_rd,
    input logic                   sw_busy,
    input logic                   sg_wr,
    input logic                   sg_rd,
    input logic                   lw_sg_own,
    input logic [            1:0] sg_slot,
    input logic [            2:0] dj_shift,
    input logic                   al_reclaim,
    input logic [      SLOTS-1:0] slot_pin,
    input logic [SLOTS*TAG_W-1:0] slot_tag,
    input logic                   it_run,
    input logic                   it_done,
    input logic                   it_abort,
    input logic                   iw_rdy,
    input logic                   tg_vld,
    input logic [            1:0] tg_slot,
    input logic                   fl_vld,
    input logic [            1:0] fl_slot,
    input logic                   fe_vld,
    input logic [            1:0] fe_slot,
    input logic                   sg_wr_live,
    input logic [      TAG_W-1:0] smp_tag,
    input logic [      TAG_W-1:0] tg_tag,
    input logic [      TAG_W-1:0] fl_tag,
    input logic [      TAG_W-1:0] fe_tag,
    input logic [      TAG_W-1:0] sx_tag,
    input logic [      TAG_W-1:0] lw_tag
);

  localparam int SMP_WORDS = 37504 / (2 * LANES);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_fd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_fd_vld && !ctl_fd_rdy |=> ctl_fd_vld && $stable(
      ctl_fd_data
  ))
  else $error("kkp_sbuf: descriptor dropped or changed before it was taken");

  a_rdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rdata_tvalid && !m_rdata_tready |=> m_rdata_tvalid && $stable(
      {m_rdata_tdata, m_rdata_tlast}
  ))
  else $error("kkp_sbuf: read data beat dropped or changed before it was taken");

  a_stat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_stat_vld && !sb_stat_rdy |=> sb_stat_vld && $stable(
      sb_stat_data
  ))
  else $error("kkp_sbuf: status word dropped or changed before it was taken");

  a_dw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_vld && !dw_rdy && !dj_abort |=> dw_vld && $stable(
      dw_col
  ))
  else $error("kkp_sbuf: decoded column dropped by the decoder");

  a_dx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dx_vld && !dx_rdy && !dj_abort |=> dx_vld && $stable(
      dx_col
  ))
  else $error("kkp_sbuf: extrinsic column dropped by the decoder");

  a_dl_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dl_req && dl_gnt |-> ##3 dl_vld)
  else $error("kkp_sbuf: column load not returned after three cycles");

  a_dl_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) dl_vld |-> $past(dl_req && dl_gnt, 3))
  else $error("kkp_sbuf: column data without a grant");

  a_dl_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) dl_gnt |-> dec_busy)
  else $error("kkp_sbuf: grant outside a pass");

  // ---------------------------------------------------------------------------
  // Decoder job
  // ---------------------------------------------------------------------------
  logic write_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_out <= 1'b0;
    end else if (dj_start || dj_done || dj_abort) begin
      write_out <= 1'b0;
    end else if (dec_busy && (dw_vld || dx_vld)) begin
      write_out <= 1'b1;
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> !$past(dec_busy))
  else $error("kkp_sbuf: decoder pass started while one runs");

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dj_done |-> dec_busy)
  else $error("kkp_sbuf: pass end outside a pass");

  // An orphaned pass is aborted in its write-out too, and none of its
  // columns is taken from its slot's allocation on.
  logic dec_orphan_now;
  logic dec_orphan;
  logic it_orphan_now;
  logic it_orphan;

  assign dec_orphan_now = al_vld && al_reclaim && dec_busy && dj_slot == al_slot;
  assign it_orphan_now  = al_vld && al_reclaim && it_run && it_slot == al_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_orphan <= 1'b0;
      it_orphan  <= 1'b0;
    end else begin
      if (dec_orphan_now && !dj_done && !dj_abort) dec_orphan <= 1'b1;
      else if (dj_done || dj_abort) dec_orphan <= 1'b0;
      if (it_orphan_now && !it_done && !it_abort) it_orphan <= 1'b1;
      else if (it_done || it_abort) it_orphan <= 1'b0;
    end
  end

  a_abort_write_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      dj_abort |-> (!write_out || dec_orphan) && !(dw_vld && dw_rdy) && !(dx_vld && dx_rdy))
  else $error("kkp_sbuf: pass aborted during its write-out");

  a_orphan_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_orphan_now && !dj_done && !dj_abort |=> dj_abort)
      and (it_orphan_now && !it_done && !it_abort |=> it_abort))
  else $error("kkp_sbuf: orphaned pass not aborted in the cycle after the reclaim");

  a_orphan_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_orphan_now || dec_orphan) |-> !(dw_vld && dw_rdy) && !(dx_vld && dx_rdy) && !dl_gnt)
  else $error("kkp_sbuf: column of an orphaned decoder pass taken");

  a_orphan_feed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (it_orphan_now || it_orphan) |-> !(iw_vld && iw_rdy) && !ir_gnt)
  else $error("kkp_sbuf: column of an orphaned iterative pass taken");

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------
  logic [3:0] own;
  logic [3:0] capturing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own       <= '0;
      capturing <= '0;
    end else begin
      if (al_vld) begin
        own[al_slot]       <= 1'b1;
        capturing[al_slot] <= 1'b1;
      end
      if (sx_vld) capturing[sx_slot] <= 1'b0;
      if (fr_vld) own[fr_slot] <= 1'b0;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_vld |-> own[al_slot] == al_reclaim && int'(al_slot) < SLOTS)
  else $error("kkp_sbuf: slot allocated twice, or a free slot reclaimed");

  // ---------------------------------------------------------------------------
  // Reclaim
  // ---------------------------------------------------------------------------
  // A reclaim takes the slot allocated last and never a pinned one. Its age
  // rule is checked in the intake's checker.
  logic [      1:0] newest;
  logic [SLOTS-1:0] pin_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest <= '0;
      pin_d  <= '0;
    end else begin
      pin_d <= slot_pin;
      if (al_vld) newest <= al_slot;
    end
  end

  a_reclaim_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_vld && al_reclaim |-> al_slot == newest && !pin_d[al_slot])
  else $error("kkp_sbuf: reclaim of slot %0d, newest %0d", al_slot, newest);

  // ---------------------------------------------------------------------------
  // Stale fragments
  // ---------------------------------------------------------------------------
  // The checker counts the allocations of each slot. A write or event reaches
  // a slot only with the tag of the slot's current allocation.
  logic [TAG_W-1:0] allocs[SLOTS];
  logic [TAG_W-1:0] allocs_now[SLOTS];

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      allocs_now[k] = allocs[k] + TAG_W'(al_vld && int'(al_slot) == k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SLOTS; k++) allocs[k] <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) allocs[k] <= allocs_now[k];
    end
  end

  a_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_vld |-> slot_tag[int'(al_slot)*TAG_W+:TAG_W] == allocs_now[al_slot])
  else $error("kkp_sbuf: allocation tag of slot %0d is not its allocation count", al_slot);

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (smp_wen |-> smp_tag == allocs_now[smp_slot])
      and (tg_vld |-> tg_tag == allocs_now[tg_slot])
      and (fl_vld |-> fl_tag == allocs_now[fl_slot])
      and (fe_vld |-> fe_tag == allocs_now[fe_slot])
      and (sx_vld |-> sx_tag == allocs_now[sx_slot])
      and ((lw_en || sg_wr_live) |-> lw_tag == allocs_now[lw_slot]))
  else $error("kkp_sbuf: write or event of a stale fragment reached a slot");

  a_smp_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_wen |-> int'(smp_addr) < SMP_WORDS && capturing[smp_slot])
  else $error("kkp_sbuf: sample write outside a capturing slot's region");

  a_llr_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) lw_en |-> lw_col < 96 && capturing[lw_slot])
  else $error("kkp_sbuf: LLR write outside a capturing slot's region");

  a_dec_not_capturing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dj_start || dl_gnt || dxw_vld || dww_vld) |-> own[dj_slot] && !capturing[dj_slot])
  else $error("kkp_sbuf: decoder on a slot that is still capturing");

  a_llr_one_client :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lw_en && (dxw_vld || dl_gnt) && lw_slot == dj_slot) && !(dxw_vld && dl_gnt))
  else $error("kkp_sbuf: two clients on one LLR RAM");

  a_llr_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      dj_slot == it_slot |-> !(dxw_vld && iww_vld) && !(dl_req && dl_gnt && (iww_vld || ir_req && ir_gnt))
      && !(ir_req && ir_gnt && dxw_vld))
  else $error("kkp_sbuf: decoder and iterative detector on one LLR port in one cycle");

  a_it_not_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) !(lw_en && (ir_gnt || iww_vld) && lw_slot == it_slot))
  else $error("kkp_sbuf: iterative detector on a slot that the capture writes");

  a_dec_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) !(dww_vld && rr_en && rr_slot == dj_slot))
  else $error("kkp_sbuf: two clients on one decoded RAM");

  a_dec_cols :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dw_vld |-> dw_col < 86) and (dx_vld |-> dx_col < 96))
  else $error("kkp_sbuf: decoder column out of range");

  a_iw_col :
  assert property (@(posedge clk) disable iff (!rst_n) iw_vld |-> iw_col < 96)
  else $error("kkp_sbuf: iterative detector column out of range");

  // ---------------------------------------------------------------------------
  // Averaging store ports
  // ---------------------------------------------------------------------------
  a_store_load_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !(ld_rd && sw_busy))
  else $error("kkp_sbuf: store load during a sweep");

  a_stage_write_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !(sg_wr && sg_rd))
  else $error("kkp_sbuf: staging region written and swept in one cycle");

  a_stage_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      sg_wr == (lw_en && lw_sg_own && lw_slot == sg_slot))
  else $error("kkp_sbuf: staging write differs from the owner's capture write");

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_busy |-> dj_shift <= 3'd4)
  else $error("kkp_sbuf: pass shift %0d past four", $sampled(dj_shift));

  a_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n) dec_busy && !dj_start && $past(
      dec_busy
  ) |-> $stable(
      dj_shift
  ))
  else $error("kkp_sbuf: pass shift changed during a pass");

  // ---------------------------------------------------------------------------
  // Release time of a final sector
  // ---------------------------------------------------------------------------
  // The count runs while a final slotted sector is at the head of the release
  // queue, and the check is skipped for a sector whose release was held off.
  int unsigned rel_wait;
  logic        rel_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_wait <= 0;
      rel_held <= 1'b0;
    end else if (sb_stat_vld && sb_stat_rdy) begin
      rel_wait <= 0;
      rel_held <= 1'b0;
    end else if (oq_vld && !oq_slotless && slot_final[oq_slot]) begin
      rel_wait <= rel_wait + 1;
      if (!m_rdata_tready || !sb_stat_rdy) rel_held <= 1'b1;
    end
  end

  a_release_time :
  assert property (@(posedge clk) disable iff (!rst_n) rel_held || rel_wait <= 520)
  else $error("kkp_sbuf: final sector not released within 520 cycles");

  // ---------------------------------------------------------------------------
  // In-order, exactly-once release
  // ---------------------------------------------------------------------------
  logic        [31:0] expect_lba[$];
  int unsigned        beats;
  logic               head_vld;
  logic        [31:0] head_lba;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_lba.delete();
      beats <= 0;
    end else begin
      if (ctl_fd_vld && ctl_fd_rdy && !ctl_fd_data[46] && !ctl_fd_data[58]) begin
        expect_lba.push_back(ctl_fd_data[31:0]);
      end
      if (m_rdata_tvalid && m_rdata_tready) begin
        beats <= beats + 1;
      end
      if (sb_stat_vld && sb_stat_rdy) begin
        beats <= 0;
        if (expect_lba.size() != 0) begin
          void'(expect_lba.pop_front());
        end
      end
    end
  end

  always_comb begin
    head_vld = (expect_lba.size() != 0);
    head_lba = head_vld ? expect_lba[0] : 32'd0;
  end

  a_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rdata_tvalid && m_rdata_tready |-> beats < 512 && m_rdata_tlast == (beats == 511))
  else $error("kkp_sbuf: beat %0d past the sector or tlast misplaced", beats);

  a_beats_status :
  assert property (@(posedge clk) disable iff (!rst_n) sb_stat_vld && sb_stat_rdy |-> beats == 512)
  else $error("kkp_sbuf: status word after %0d beats", beats);

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_stat_vld && sb_stat_rdy |-> head_vld && sb_stat_data[31:0] == head_lba)
  else $error("kkp_sbuf: status for LBA %0h, expected %0h", sb_stat_data[31:0], head_lba);

endmodule

bind kkp_sbuf kkp_sbuf_chk #(
    .LANES(LANES),
    .SLOTS(SLOTS),
    .TAG_W(TAG_W)
) u_kkp_sbuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_fd_vld    (ctl_fd_vld),
    .ctl_fd_rdy    (ctl_fd_rdy),
    .ctl_fd_data   (ctl_fd_data),
    .m_rdata_tvalid(m_rdata_tvalid),
    .m_rdata_tready(m_rdata_tready),
    .m_rdata_tdata (m_rdata_tdata),
    .m_rdata_tlast (m_rdata_tlast),
    .sb_stat_vld   (sb_stat_vld),
    .sb_stat_rdy   (sb_stat_rdy),
    .sb_stat_data  (sb_stat_data),
    .dj_start      (dj_start),
    .dj_slot       (dj_slot),
    .dj_abort      (dj_abort),
    .dj_done       (dj_done),
    .dec_busy      (dec_busy),
    .dl_req        (dl_req),
    .dl_gnt        (dl_gnt),
    .dl_vld        (dl_vld),
    .dw_vld        (dw_vld),
    .dw_rdy        (dw_rdy),
    .dw_col        (dw_col),
    .dx_vld        (dx_vld),
    .dx_rdy        (dx_rdy),
    .dx_col        (dx_col),
    .smp_wen       (smp_wen),
    .smp_slot      (smp_slot),
    .smp_addr      (16'(smp_addr)),
    .lw_en         (lw_en),
    .lw_slot       (lw_slot),
    .lw_col        (lw_col),
    .al_vld        (al_vld),
    .al_slot       (al_slot),
    .sx_vld        (sx_vld),
    .sx_slot       (sx_slot),
    .fr_vld        (fr_vld),
    .fr_slot       (fr_slot),
    .dxw_vld       (dxw_vld),
    .dww_vld       (dww_vld),
    .rr_en         (rr_en),
    .rr_slot       (rr_slot),
    .oq_vld        (oq_vld),
    .oq_slotless   (oq_slotless),
    .oq_slot       (oq_slot),
    .slot_final    (slot_final),
    .iww_vld       (iww_vld),
    .it_slot       (it_slot),
    .ir_req        (ir_req),
    .ir_gnt        (ir_gnt),
    .iw_vld        (iw_vld),
    .iw_col        (iw_col),
    .ld_rd         (ld_rd),
    .sw_busy       (sw_busy),
    .sg_wr         (sg_wr),
    .sg_rd         (sg_rd),
    .lw_sg_own     (sg_own),
    .sg_slot       (sg_slot),
    .dj_shift      (dj_shift),
    .al_reclaim    (al_reclaim),
    .slot_pin      (slot_pin),
    .slot_tag      (slot_tag),
    .it_run        (it_run),
    .it_done       (it_done),
    .it_abort      (it_abort),
    .iw_rdy        (iw_rdy),
    .tg_vld        (tg_vld),
    .tg_slot       (tg_slot),
    .fl_vld        (fl_vld),
    .fl_slot       (fl_slot),
    .fe_vld        (fe_vld),
    .fe_slot       (fe_slot),
    .sg_wr_live    (sg_wr),
    .smp_tag       (u_smpcap.smp_tag),
    .tg_tag        (u_smpcap.tg_tag),
    .fl_tag        (u_smpcap.fl_tag),
    .fe_tag        (u_llrcap.fe_tag),
    .sx_tag        (u_llrcap.sx_tag),
    .lw_tag        (u_llrcap.buf_tag)
);
