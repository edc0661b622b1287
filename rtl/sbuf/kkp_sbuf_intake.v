// ============================================================================
// kkp_sbuf_intake.v : descriptor intake, fragment and release queues
// ============================================================================

module kkp_sbuf_intake #(
    parameter integer LANES = 8,
    parameter integer SLOTS = 4,
    parameter integer TAG_W = 7
) (
    input wire clk,
    input wire rst_n,

    // descriptors from control
    input  wire        ctl_fd_vld,
    output wire        ctl_fd_rdy,
    /* verilator lint_off UNUSEDSIGNAL */  // cmd_first and the reserved bits are not needed here
    input  wire [79:0] ctl_fd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [23:0] zone_step,
    input  wire        ctl_rd_gate,

    // slot allocation
    input  wire [      SLOTS-1:0] slot_busy,
    input  wire [      SLOTS-1:0] slot_pin,
    output wire [SLOTS*TAG_W-1:0] slot_tag,
    output reg                    al_vld,
    output reg                    al_reclaim,
    output reg  [            1:0] al_slot,
    output reg  [           47:0] al_lba,
    output reg                    al_keep,
    output reg                    al_avg,
    output reg  [            3:0] al_budget,
    output reg  [           15:0] al_sectime,
    output reg                    al_split,
    output reg  [           12:0] al_bytes,
    output reg                    al_illegal,
    output reg                    al_aborted,

    // write events to the store order
    output reg         we_vld,
    output reg  [47:0] we_lba,
    input  wire        we_rdy,

    // fragment queue, read by the sample side and the LLR side
    output wire [26:0] fq_pk_ent0,
    output wire [26:0] fq_pk_ent1,
    output wire [ 1:0] fq_pk_avail,
    input  wire [ 1:0] fq_pk_adv,
    output wire [26:0] fq_sd_ent0,
    output wire [26:0] fq_sd_ent1,
    output wire [ 1:0] fq_sd_avail,
    input  wire [ 1:0] fq_sd_adv,

    // release queue head
    output wire        oq_vld,
    output wire        oq_slotless,
    output wire [ 1:0] oq_slot,
    output wire [31:0] oq_lba,
    output wire [ 8:0] oq_count,
    output wire [ 9:0] oq_flags,
    input  wire        oq_pop,
    input  wire        oq_lock
);

  /* verilator lint_off UNUSEDPARAM */  // shared header, only the status fields are used here
  `include "kkp_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ------------------------------------------------------------------------
  // Fragment queue entry:
  // {tag[6:0], close, drop, slot[1:0], second, last, split, sb[12:0]}
  // ------------------------------------------------------------------------
  localparam integer FQ_W = 20 + TAG_W;

  // Fragments may start five cycles apart and stay from their descriptor to
  // their last LLR group, and each outstanding command can add a close, up
  // to 71 entries at once. Eight outstanding commands with reclaims need at
  // most 3*SLOTS + 35 release entries.
  localparam integer FQ_PW = 7;
  localparam integer FQ_DEPTH = 1 << FQ_PW;
  localparam integer OQ_PW = 6;
  localparam integer OQ_DEPTH = 1 << OQ_PW;
  localparam [8:0] RUN_MAX = 9'd511;
  localparam [8:0] RUN_NEAR = 9'd510;
  localparam integer ST_SHIFT = 22 + $clog2(LANES);
  localparam integer SW = (SLOTS > 2) ? 2 : 1;
  // A gate's descriptor is taken a few cycles after its rise, so the waits
  // fit in GT_W bits (asserted). The age of the newest gate saturates past
  // any sector time.
  localparam integer GT_W = 12;
  localparam integer GQ_PW = 3;
  localparam integer GQ_DEPTH = 1 << GQ_PW;
  localparam integer GAGE_W = 17;
  localparam [GAGE_W-1:0] GAGE_MAX = {GAGE_W{1'b1}};

  // ------------------------------------------------------------------------
  // Descriptor queue, two entries, so that the ready is a register
  // ------------------------------------------------------------------------
  // Entry: {lba[47:32], wevent, avg, keep, descriptor bits 54:0}
  localparam integer DQ_W = 74;

  reg  [DQ_W-1:0] dq_mem                                                  [0:1];
  reg  [     1:0] dq_wp;
  reg  [     1:0] dq_rp;
  reg             dq_rdy;
  wire            dq_push = ctl_fd_vld && dq_rdy;
  wire            dq_pop;
  wire [     1:0] dq_used = dq_wp - dq_rp;
  wire [     1:0] dq_used_nx = dq_used + {1'b0, dq_push} - {1'b0, dq_pop};
  wire            hd_vld = (dq_used != 2'd0);
  wire [DQ_W-1:0] hd_data = dq_mem[dq_rp[0]];

  assign ctl_fd_rdy = dq_rdy;

  // ready stays low in the first cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wp  <= 2'd0;
      dq_rp  <= 2'd0;
      dq_rdy <= 1'b0;
    end else begin
      if (dq_push) begin
        dq_wp <= dq_wp + 2'd1;
      end
      if (dq_pop) begin
        dq_rp <= dq_rp + 2'd1;
      end
      dq_rdy <= (dq_used_nx != 2'd2);
    end
  end

  always @(posedge clk) begin
    if (dq_push) begin
      dq_mem[dq_wp[0]] <= {ctl_fd_data[79:64], ctl_fd_data[58:56], ctl_fd_data[54:0]};
    end
  end

  // ------------------------------------------------------------------------
  // Descriptor fields
  // ------------------------------------------------------------------------
  wire [31:0] d_lba = hd_data[31:0];
  wire [12:0] d_sb = hd_data[44:32];
  wire d_split = hd_data[45];
  wire d_second = hd_data[46];
  wire d_discard = hd_data[47];
  wire d_nocap = hd_data[48];
  wire d_illegal = hd_data[49];
  wire d_aborted = hd_data[50];
  wire [3:0] d_budget = hd_data[54:51];
  wire d_keep = hd_data[55];
  wire d_avg = hd_data[56];
  wire d_wevent = hd_data[57];
  wire [47:0] d_lba_full = {hd_data[73:58], d_lba};

  // ------------------------------------------------------------------------
  // Sector time in cycles
  // ------------------------------------------------------------------------
  // 37,072 bauds of an unsplit sector times the step, as five shifted copies
  // (2^15 + 2^12 + 2^7 + 2^6 + 2^4). The step changes only at a command's
  // dispatch, at least two cycles before its first allocation, so the
  // registered value is always the command's own.
  reg [15:0] st_cycles_q;
  wire [    39:0] st_product = {1'b0, zone_step, 15'd0} + {4'd0, zone_step, 12'd0}
                             + {9'd0, zone_step, 7'd0} + {10'd0, zone_step, 6'd0}
                             + {12'd0, zone_step, 4'd0};
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction of a cycle is dropped
  wire [39:0] st_cycles = st_product >> ST_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_cycles_q <= 16'd0;
    end else begin
      st_cycles_q <= st_cycles[15:0];
    end
  end

  // ------------------------------------------------------------------------
  // Fragment queue storage
  // ------------------------------------------------------------------------
  reg  [FQ_W-1:0] fq_mem                                   [0:FQ_DEPTH-1];
  reg  [ FQ_PW:0] fq_wp;
  reg  [ FQ_PW:0] fq_pkp;
  reg  [ FQ_PW:0] fq_sdp;

  wire [ FQ_PW:0] fq_pkp1 = fq_pkp + 1'b1;
  wire [ FQ_PW:0] fq_sdp1 = fq_sdp + 1'b1;
  wire [ FQ_PW:0] fq_used = fq_wp - fq_sdp;
  wire            fq_full = (fq_used == FQ_DEPTH[FQ_PW:0]);

  assign fq_pk_ent0  = fq_mem[fq_pkp[FQ_PW-1:0]];
  assign fq_pk_ent1  = fq_mem[fq_pkp1[FQ_PW-1:0]];
  assign fq_pk_avail = {(fq_pkp1 != fq_wp) && (fq_pkp != fq_wp), fq_pkp != fq_wp};
  assign fq_sd_ent0  = fq_mem[fq_sdp[FQ_PW-1:0]];
  assign fq_sd_ent1  = fq_mem[fq_sdp1[FQ_PW-1:0]];
  assign fq_sd_avail = {(fq_sdp1 != fq_wp) && (fq_sdp != fq_wp), fq_sdp != fq_wp};

  // ------------------------------------------------------------------------
  // Release queue storage
  // ------------------------------------------------------------------------
  reg              oq_m_slotless                            [0:OQ_DEPTH-1];
  reg  [      1:0] oq_m_slot                                [0:OQ_DEPTH-1];
  reg  [     31:0] oq_m_lba                                 [0:OQ_DEPTH-1];
  reg  [      8:0] oq_m_count                               [0:OQ_DEPTH-1];
  reg  [      9:0] oq_m_flags                               [0:OQ_DEPTH-1];
  reg  [  OQ_PW:0] oq_wp;
  reg  [  OQ_PW:0] oq_rp;

  wire [  OQ_PW:0] oq_used = oq_wp - oq_rp;
  wire             oq_full = (oq_used == OQ_DEPTH[OQ_PW:0]);
  wire [  OQ_PW:0] oq_tp = oq_wp - 1'b1;
  wire [OQ_PW-1:0] oq_ti = oq_tp[OQ_PW-1:0];

  assign oq_vld      = (oq_used != {(OQ_PW + 1) {1'b0}});
  assign oq_slotless = oq_m_slotless[oq_rp[OQ_PW-1:0]];
  assign oq_slot     = oq_m_slot[oq_rp[OQ_PW-1:0]];
  assign oq_lba      = oq_m_lba[oq_rp[OQ_PW-1:0]];
  assign oq_count    = oq_m_count[oq_rp[OQ_PW-1:0]];
  assign oq_flags    = oq_m_flags[oq_rp[OQ_PW-1:0]];

  // ------------------------------------------------------------------------
  // Pending split sector
  // ------------------------------------------------------------------------
  reg             pend;
  reg             pend_drop;
  reg [      1:0] pend_slot;
  reg [TAG_W-1:0] pend_tag;
  reg [     12:0] pend_sb;

  // ------------------------------------------------------------------------
  // Allocation tags
  // ------------------------------------------------------------------------
  reg [TAG_W-1:0] sl_tag    [0:SLOTS-1];

  genvar g;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_tag
      assign slot_tag[g*TAG_W+:TAG_W] = sl_tag[g];
    end
  endgenerate

  // ------------------------------------------------------------------------
  // Newest allocation
  // ------------------------------------------------------------------------
  // Only the newest sector can be displaced, so only its release entry is
  // kept: its index, whether it is the tail, its first descriptor's flags,
  // and whether the entry ahead is a run that it could join as an overrun
  // sector, with its own aborted flag or with the one of a close. That entry
  // is no longer the tail, so only its own release can change the answer,
  // and that is tested when it is used.
  reg [1:0] nw_slot;
  reg [15:0] nw_lim;
  reg [GAGE_W-1:0] nw_gage;
  reg nw_young;
  reg [OQ_PW-1:0] nw_oqi;
  reg nw_tail;
  reg nw_illegal;
  reg nw_aborted;
  reg nw_join;
  reg nw_join_ab;
  wire [15:0] nw_limit = st_cycles_q - {6'd0, st_cycles_q[15:6]};
  wire [SW-1:0] nw_index = nw_slot[SW-1:0];

  // ------------------------------------------------------------------------
  // Read gate stamps
  // ------------------------------------------------------------------------
  // Every rise of ctl_rd_gate belongs to the next descriptor of a fragment,
  // so the cycle of each rise waits here until its descriptor is taken. The
  // next stamp's place stands in for a stamp not yet pushed.
  reg [GT_W-1:0] gt_now;
  reg gate_q;
  reg [GT_W-1:0] gq_mem[0:GQ_DEPTH-1];
  reg [GQ_PW:0] gq_wp;
  reg [GQ_PW:0] gq_rp;

  wire gate_rise = ctl_rd_gate && !gate_q;
  wire [GQ_PW:0] gq_used = gq_wp - gq_rp;
  wire [GQ_PW-1:0] gq_rp1 = gq_rp[GQ_PW-1:0] + 1'b1;
  wire [GT_W-1:0] gq_head = (gq_used != {(GQ_PW + 1) {1'b0}}) ? gq_mem[gq_rp[GQ_PW-1:0]] : gt_now;
  wire [GT_W-1:0] gq_next = (gq_used[GQ_PW:1] != {GQ_PW{1'b0}}) ? gq_mem[gq_rp1] : gt_now;
  wire [GT_W-1:0] hd_wait = gt_now - gq_head;
  wire [GT_W-1:0] nx_wait = gt_now - gq_next;
  wire [GT_W-1:0] nx_gap = gq_next - gq_head;

  // ------------------------------------------------------------------------
  // Lowest free slot
  // ------------------------------------------------------------------------
  reg free_any;
  reg [1:0] free_slot;
  integer s;

  // The allocation of the previous cycle is not yet in slot_busy.
  always @(*) begin
    free_any  = 1'b0;
    free_slot = 2'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_busy[s] && !(al_vld && (al_slot == s[1:0]))) begin
        free_any  = 1'b1;
        free_slot = s[1:0];
      end
    end
  end

  // ------------------------------------------------------------------------
  // Descriptor decode
  // ------------------------------------------------------------------------
  wire             close_first = pend && !d_second;
  wire             kind_wevent = d_wevent;
  wire             kind_second = !d_wevent && d_second;
  wire             kind_nocap = !d_wevent && !d_second && d_nocap;
  wire             kind_first = !d_wevent && !d_second && !d_nocap;
  wire             want_slot = kind_first && !d_discard;
  wire             reclaim_ok = nw_young && !slot_pin[nw_index];
  wire             reclaim = want_slot && !free_any && reclaim_ok;
  wire             overrun = want_slot && !free_any && !reclaim_ok;
  wire             take_slot = want_slot && (free_any || reclaim_ok);
  wire [      1:0] take_idx = free_any ? free_slot : nw_slot;
  wire [TAG_W-1:0] take_tag = sl_tag[take_idx[SW-1:0]] + 1'b1;

  // flags of a slotless release entry
  reg  [      9:0] new_flags;
  always @(*) begin
    new_flags = 10'd0;
    new_flags[KKP_F_ILLEGAL] = d_illegal;
    new_flags[KKP_F_ABORTED] = d_aborted;
    new_flags[KKP_F_OVERRUN] = overrun;
  end

  // flags of the same sector with and without the overrun flag
  reg [9:0] over_flags;
  reg [9:0] plain_flags;
  reg [9:0] over_ab_flags;
  always @(*) begin
    over_flags = 10'd0;
    over_flags[KKP_F_ILLEGAL] = d_illegal;
    over_flags[KKP_F_ABORTED] = d_aborted;
    over_flags[KKP_F_OVERRUN] = 1'b1;
    plain_flags = over_flags;
    plain_flags[KKP_F_OVERRUN] = 1'b0;
    over_ab_flags = over_flags;
    over_ab_flags[KKP_F_ABORTED] = 1'b1;
  end

  // flags of the displaced sector
  reg [9:0] rc_flags;
  always @(*) begin
    rc_flags = 10'd0;
    rc_flags[KKP_F_ILLEGAL] = nw_illegal;
    rc_flags[KKP_F_ABORTED] = nw_aborted;
    rc_flags[KKP_F_OVERRUN] = 1'b1;
  end

  // slotless sector joins the tail run
  reg [31:0] tail_next;
  wire [OQ_PW:0] oq_ap = oq_wp - {{(OQ_PW - 1) {1'b0}}, 2'd2};
  wire [OQ_PW-1:0] oq_ai = oq_ap[OQ_PW-1:0];
  wire tail_is_head = (oq_tp == oq_rp);
  wire ahead_is_head = (oq_ap == oq_rp);
  wire tail_run = oq_vld && oq_m_slotless[oq_ti] && (oq_m_count[oq_ti] != RUN_MAX);
  // Both flag compares are formed before the overrun decision selects one.
  wire tail_from = tail_run && (tail_next == d_lba) && !(oq_lock && tail_is_head);
  wire merge_over = tail_from && (oq_m_flags[oq_ti] == over_flags);
  wire merge_plain = tail_from && (oq_m_flags[oq_ti] == plain_flags);
  wire can_merge = overrun ? merge_over : merge_plain;

  // A displaced sector that is the tail joins the run ahead of it, and the
  // new sector's entry is written in its place.
  wire [OQ_PW-1:0] rc_idx = nw_oqi;
  wire rc_tail = nw_tail;
  wire rc_merge = reclaim && rc_tail && nw_join && !(oq_lock && ahead_is_head);

  // entry ahead of the new sector's entry, as it will stand
  wire same_flags = (rc_flags == over_flags);
  wire ahead_tail = tail_run && (oq_m_flags[oq_ti] == over_flags);
  wire ahead_displaced = same_flags && (!rc_merge || (oq_m_count[oq_ai] != RUN_NEAR));
  wire join_new = (tail_next == d_lba) && ((reclaim && rc_tail) ? ahead_displaced : ahead_tail);

  // the same, should the new sector be closed before its second fragment
  wire same_ab_flags = (rc_flags == over_ab_flags);
  wire ahead_ab_tail = tail_run && (oq_m_flags[oq_ti] == over_ab_flags);
  wire ahead_ab_displaced = same_ab_flags && (!rc_merge || (oq_m_count[oq_ai] != RUN_NEAR));
  wire join_ab_new = (tail_next == d_lba)
                   && ((reclaim && rc_tail) ? ahead_ab_displaced : ahead_ab_tail);

  wire need_oq = kind_nocap || kind_first;
  wire need_fq = kind_first || kind_second;
  wire oq_ok = !need_oq || !oq_full || (take_slot ? rc_merge : can_merge);
  wire oq_grow = take_slot ? !rc_merge : !can_merge;

  // As for the fragment queue, a new entry is written at the write pointer
  // whenever one may be pushed, and only the pointer waits for the accept.
  wire oq_load = hd_vld && !close_first && need_oq && !oq_full;
  wire fq_ok = !need_fq || !fq_full;

  // the queue head is taken when the queues it needs have room
  wire we_ok = !kind_wevent || we_rdy;
  wire hd_rdy = !close_first && oq_ok && fq_ok && we_ok;
  wire accept = hd_vld && hd_rdy;
  wire do_close = hd_vld && close_first && !fq_full;

  assign dq_pop = accept;

  // ------------------------------------------------------------------------
  // Age of the newest sector at the head descriptor's gate
  // ------------------------------------------------------------------------
  // The gap from the newest sector's gate to the head descriptor's gate is
  // nw_gage - hd_wait, which holds still while both count on. It changes only
  // when the head stamp or the newest sector changes, so nw_young is formed a
  // cycle ahead for each case and the accept only selects.
  wire              gq_pop = accept && !d_wevent && !d_nocap;
  wire [GAGE_W-1:0] gap_keep = nw_gage - {{(GAGE_W - GT_W) {1'b0}}, hd_wait};
  wire [GAGE_W-1:0] gap_pop = nw_gage - {{(GAGE_W - GT_W) {1'b0}}, nx_wait};
  wire              young_keep = (gap_keep < {{(GAGE_W - 16) {1'b0}}, nw_lim});
  wire              young_pop = (gap_pop < {{(GAGE_W - 16) {1'b0}}, nw_lim});
  wire              young_take = ({4'd0, nx_gap} < nw_limit);
  wire              young_nx = !gq_pop ? young_keep : (take_slot ? young_take : young_pop);

  // ------------------------------------------------------------------------
  // Fragment queue entry of this cycle
  // ------------------------------------------------------------------------
  // The entry is written at the write pointer whenever one may be pushed, and
  // the pointer moves only on the push. The written place is outside the
  // queue until then, so the wide write enables stay off the accept path.
  wire              fq_push = do_close || (accept && need_fq);
  wire              fq_load = do_close || (hd_vld && !close_first && need_fq && !fq_full);
  reg  [  FQ_W-1:0] fq_ent;

  always @(*) begin
    if (do_close) begin
      fq_ent = {pend_tag, 1'b1, pend_drop, pend_slot, 1'b1, 1'b1, 1'b1, pend_sb};
    end else if (kind_second && pend) begin
      fq_ent = {pend_tag, d_nocap, pend_drop, pend_slot, 1'b1, 1'b1, 1'b1, pend_sb};
    end else if (kind_second) begin
      fq_ent = {{TAG_W{1'b0}}, d_nocap, 1'b1, 2'd0, 1'b1, 1'b1, 1'b1, d_sb};
    end else begin
      fq_ent = {take_tag, 1'b0, !take_slot, take_idx, 1'b0, !d_split, d_split, d_sb};
    end
  end

  // ------------------------------------------------------------------------
  // Queue and split state
  // ------------------------------------------------------------------------
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_wp      <= {(FQ_PW + 1) {1'b0}};
      fq_pkp     <= {(FQ_PW + 1) {1'b0}};
      fq_sdp     <= {(FQ_PW + 1) {1'b0}};
      oq_wp      <= {(OQ_PW + 1) {1'b0}};
      oq_rp      <= {(OQ_PW + 1) {1'b0}};
      pend       <= 1'b0;
      pend_drop  <= 1'b0;
      pend_slot  <= 2'd0;
      pend_tag   <= {TAG_W{1'b0}};
      pend_sb    <= 13'd0;
      tail_next  <= 32'd0;
      nw_slot    <= 2'd0;
      nw_lim     <= 16'd0;
      nw_gage    <= {GAGE_W{1'b0}};
      nw_young   <= 1'b0;
      nw_join_ab <= 1'b0;
      gt_now     <= {GT_W{1'b0}};
      gate_q     <= 1'b0;
      gq_wp      <= {(GQ_PW + 1) {1'b0}};
      gq_rp      <= {(GQ_PW + 1) {1'b0}};
      nw_oqi     <= {OQ_PW{1'b0}};
      nw_tail    <= 1'b0;
      nw_illegal <= 1'b0;
      nw_aborted <= 1'b0;
      nw_join    <= 1'b0;
      al_vld     <= 1'b0;
      al_reclaim <= 1'b0;
      al_slot    <= 2'd0;
      al_lba     <= 48'd0;
      al_keep    <= 1'b0;
      al_avg     <= 1'b0;
      al_budget  <= 4'd0;
      al_sectime <= 16'd0;
      al_split   <= 1'b0;
      al_bytes   <= 13'd0;
      al_illegal <= 1'b0;
      al_aborted <= 1'b0;
      we_vld     <= 1'b0;
      we_lba     <= 48'd0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        sl_tag[i] <= {TAG_W{1'b0}};
      end
      for (i = 0; i < FQ_DEPTH; i = i + 1) begin
        fq_mem[i] <= {FQ_W{1'b0}};
      end
      for (i = 0; i < OQ_DEPTH; i = i + 1) begin
        oq_m_slotless[i] <= 1'b0;
        oq_m_slot[i]     <= 2'd0;
        oq_m_lba[i]      <= 32'd0;
        oq_m_count[i]    <= 9'd0;
        oq_m_flags[i]    <= 10'd0;
      end
    end else begin
      // fragment queue
      if (fq_load) begin
        fq_mem[fq_wp[FQ_PW-1:0]] <= fq_ent;
      end
      if (fq_push) begin
        fq_wp <= fq_wp + 1'b1;
      end
      fq_pkp <= fq_pkp + {{(FQ_PW - 1) {1'b0}}, fq_pk_adv};
      fq_sdp <= fq_sdp + {{(FQ_PW - 1) {1'b0}}, fq_sd_adv};

      // pending split
      if (do_close) begin
        pend <= 1'b0;
      end else if (accept && kind_second) begin
        pend <= 1'b0;
      end else if (accept && kind_first && d_split) begin
        pend      <= 1'b1;
        pend_drop <= !take_slot;
        pend_slot <= take_idx;
        pend_tag  <= take_tag;
        pend_sb   <= d_sb;
      end

      // newest allocation and its age
      if (accept && take_slot) begin
        nw_slot <= take_idx;
        nw_lim  <= nw_limit;
        nw_gage <= {{(GAGE_W - GT_W) {1'b0}}, hd_wait} + 1'b1;
      end else if (nw_gage != GAGE_MAX) begin
        nw_gage <= nw_gage + 1'b1;
      end
      nw_young <= young_nx;

      // read gate stamps
      gt_now   <= gt_now + 1'b1;
      gate_q   <= ctl_rd_gate;
      if (gate_rise) begin
        gq_mem[gq_wp[GQ_PW-1:0]] <= gt_now;
        gq_wp <= gq_wp + 1'b1;
      end
      if (gq_pop) begin
        gq_rp <= gq_rp + 1'b1;
      end

      // the newest sector closed before its second fragment
      if ((do_close || (accept && kind_second && d_nocap)) && pend && !pend_drop) begin
        nw_aborted <= 1'b1;
        nw_join    <= nw_join_ab;
      end

      // a slotless entry behind the newest sector's
      if (accept && take_slot) begin
        nw_tail <= 1'b1;
      end else if (accept && need_oq && oq_grow) begin
        nw_tail <= 1'b0;
      end

      // slot allocation
      al_vld     <= accept && take_slot;
      al_reclaim <= accept && reclaim;
      if (accept && take_slot) begin
        al_slot                  <= take_idx;
        al_lba                   <= d_lba_full;
        al_keep                  <= d_keep;
        al_avg                   <= d_avg;
        al_budget                <= d_budget;
        al_sectime               <= st_cycles_q;
        al_split                 <= d_split;
        al_bytes                 <= d_sb;
        al_illegal               <= d_illegal;
        al_aborted               <= d_aborted;
        sl_tag[take_idx[SW-1:0]] <= take_tag;
        nw_oqi                   <= rc_merge ? oq_ti : oq_wp[OQ_PW-1:0];
        nw_illegal               <= d_illegal;
        nw_aborted               <= d_aborted;
        nw_join                  <= join_new;
        nw_join_ab               <= join_ab_new;
      end

      // write event
      we_vld <= accept && kind_wevent;
      if (accept && kind_wevent) begin
        we_lba <= d_lba_full;
      end

      // release queue
      if (oq_pop) begin
        oq_rp <= oq_rp + 1'b1;
      end
      if (oq_load) begin
        oq_m_slotless[oq_wp[OQ_PW-1:0]] <= !take_slot;
        oq_m_slot[oq_wp[OQ_PW-1:0]]     <= take_slot ? take_idx : 2'd0;
        oq_m_lba[oq_wp[OQ_PW-1:0]]      <= d_lba;
        oq_m_count[oq_wp[OQ_PW-1:0]]    <= 9'd1;
        oq_m_flags[oq_wp[OQ_PW-1:0]]    <= take_slot ? 10'd0 : new_flags;
      end
      if (accept && need_oq) begin
        tail_next <= d_lba + 32'd1;
        if (oq_grow) begin
          oq_wp <= oq_wp + 1'b1;
        end
        if (rc_merge) begin
          oq_m_count[oq_ai]    <= oq_m_count[oq_ai] + 1'b1;
          oq_m_slotless[oq_ti] <= 1'b0;
          oq_m_slot[oq_ti]     <= take_idx;
          oq_m_lba[oq_ti]      <= d_lba;
          oq_m_count[oq_ti]    <= 9'd1;
          oq_m_flags[oq_ti]    <= 10'd0;
        end else if (reclaim) begin
          oq_m_slotless[rc_idx] <= 1'b1;
          oq_m_slot[rc_idx]     <= 2'd0;
          oq_m_count[rc_idx]    <= 9'd1;
          oq_m_flags[rc_idx]    <= rc_flags;
        end else if (can_merge && !take_slot) begin
          oq_m_count[oq_ti] <= oq_m_count[oq_ti] + 1'b1;
        end
      end
    end
  end

endmodule
