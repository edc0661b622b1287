// ============================================================================
// kkp_sbuf_sched.v : slot states, deadlines and pass scheduling
// ============================================================================

module kkp_sbuf_sched #(
    parameter integer LANES = 8,
    parameter integer SLOTS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [3:0] cfg_iters,

    // allocation
    input wire        al_vld,
    input wire        al_reclaim,
    input wire [ 1:0] al_slot,
    input wire [31:0] al_lba,
    input wire [ 3:0] al_budget,
    input wire [15:0] al_sectime,
    input wire        al_split,
    input wire [12:0] al_bytes,
    input wire        al_illegal,
    input wire        al_aborted,

    // capture events
    input  wire        tg_vld,
    input  wire [ 1:0] tg_slot,
    input  wire [23:0] tg_data,
    input  wire        fe_vld,
    input  wire [ 1:0] fe_slot,
    input  wire        fe_second,
    input  wire        fe_close,
    input  wire        fe_fail,
    input  wire        fe_rec,
    input  wire        fe_trunc,
    input  wire [15:0] fe_idx,
    input  wire        fl_vld,
    input  wire [ 1:0] fl_slot,
    input  wire        fl_second,
    input  wire [15:0] fl_len,
    input  wire        sx_vld,
    input  wire [ 1:0] sx_slot,
    output wire [55:0] sx_desc,

    // decoder job
    output reg         dj_start,
    output reg  [ 1:0] dj_slot,
    output reg  [31:0] dj_lba,
    output reg  [ 3:0] dj_iters,
    output reg         dj_final,
    output reg  [ 2:0] dj_shift,
    output wire        dj_abort,
    input  wire        dj_done,
    input  wire        dj_ok,
    input  wire        dj_crc_ok,
    input  wire [11:0] dj_unsat,
    input  wire        dw_vld,
    input  wire        dx_vld,
    input  wire        dx_take,
    output reg         dec_busy,
    output wire        dec_lost,

    // iterative detector job
    output reg         it_start,
    output reg  [ 1:0] it_slot,
    output reg         it_abort,
    input  wire        it_done,
    output reg         it_run,
    output wire        it_lost,
    output reg  [23:0] it_desc_tgt,
    output reg  [15:0] it_desc_align0,
    output reg  [15:0] it_desc_align1,
    output reg  [15:0] it_desc_len0,
    output reg  [15:0] it_desc_len1,
    output reg         it_desc_split,
    output reg  [12:0] it_desc_bytes,

    // release
    input  wire                fr_vld,
    input  wire [         1:0] fr_slot,
    output wire [   SLOTS-1:0] slot_busy,
    output wire [   SLOTS-1:0] slot_final,
    output wire [   SLOTS-1:0] slot_result,
    output reg  [SLOTS*64-1:0] slot_stat,

    // averaging store order
    input wire [  SLOTS-1:0] avg_wait,
    input wire [SLOTS*3-1:0] slot_shift
);

  /* verilator lint_off UNUSEDPARAM */  // shared headers, only some fields are used here
  `include "kkp_defs.vh"
  `include "kkp_regs.vh"
  `include "kkp_sbuf_pass.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ------------------------------------------------------------------------
  // States and pass lengths
  // ------------------------------------------------------------------------
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_CAPT = 3'd1;
  localparam [2:0] ST_DRDY = 3'd2;
  localparam [2:0] ST_DRUN = 3'd3;
  localparam [2:0] ST_IRDY = 3'd4;
  localparam [2:0] ST_IRUN = 3'd5;
  localparam [2:0] ST_FINAL = 3'd6;

  localparam integer SW = (SLOTS > 2) ? 2 : 1;
  localparam integer LW = 17;
  localparam [LW-1:0] LEFT_MAX = {LW{1'b1}};
  localparam [LW-1:0] ITER_CYCLES = PASS_ITER[LW-1:0];
  localparam [LW-1:0] DEC_EXTRA = PASS_DEC_FIXED[LW-1:0];
  localparam [LW-1:0] FIN_EXTRA = PASS_FIN_FIXED[LW-1:0];
  localparam [LW-1:0] IT_LEN = PASS_IT[LW-1:0];
  localparam [LW-1:0] DEADLINE_LESS = PASS_RELEASE[LW-1:0] + PASS_PATH[LW-1:0];
  localparam [LW-1:0] PULL_LESS = PASS_RELEASE[LW-1:0] + PASS_PULL_MARGIN[LW-1:0];
  // The fit flags are registered and used one cycle later for a start one
  // cycle after that, so every compare carries two cycles. dj_iters is taken
  // two cycles late for the same reason, so that a register write cannot
  // start a pass longer than the one that was checked.
  localparam [LW-1:0] FIT_LAG = 17'd2;

  // ------------------------------------------------------------------------
  // Slot state
  // ------------------------------------------------------------------------
  reg     [      2:0] st         [0:SLOTS-1];
  reg     [SLOTS-1:0] older      [0:SLOTS-1];
  reg     [     31:0] sl_lba     [0:SLOTS-1];
  reg     [      3:0] sl_budget  [0:SLOTS-1];
  reg     [   LW-1:0] sl_dl_init [0:SLOTS-1];
  reg     [   LW-1:0] sl_left    [0:SLOTS-1];
  reg     [SLOTS-1:0] sl_run;
  reg     [      3:0] sl_passes  [0:SLOTS-1];
  reg     [SLOTS-1:0] sl_forced;
  reg     [SLOTS-1:0] sl_res;
  reg     [SLOTS-1:0] sl_ok;
  reg     [SLOTS-1:0] sl_crc;
  reg     [     11:0] sl_unsat   [0:SLOTS-1];
  reg     [SLOTS-1:0] sl_rec;
  reg     [SLOTS-1:0] sl_trunc;
  reg     [SLOTS-1:0] sl_sfail;
  reg     [SLOTS-1:0] sl_illegal;
  reg     [SLOTS-1:0] sl_aborted;
  reg     [SLOTS-1:0] sl_split;
  reg     [     12:0] sl_bytes   [0:SLOTS-1];
  reg     [     23:0] sl_tgt     [0:SLOTS-1];
  reg     [     15:0] sl_align0  [0:SLOTS-1];
  reg     [     15:0] sl_align1  [0:SLOTS-1];
  reg     [     15:0] sl_len0    [0:SLOTS-1];
  reg     [     15:0] sl_len1    [0:SLOTS-1];
  reg     [SLOTS-1:0] fit_q;
  reg     [SLOTS-1:0] wait_q;
  reg     [SLOTS-1:0] wait_it_q;
  reg     [SLOTS-1:0] it_fresh;
  reg                 dx_seen;
  reg     [SLOTS-1:0] pull_q;
  wire    [SLOTS-1:0] pull;
  reg     [SLOTS-1:0] pull_cut;

  reg                 abort_q;
  reg                 wo_q;
  reg                 dec_lost_q;
  reg                 it_lost_q;

  integer             s;
  integer             t;

  // ------------------------------------------------------------------------
  // Per-slot conditions
  // ------------------------------------------------------------------------
  reg     [SLOTS-1:0] is_free;
  reg     [SLOTS-1:0] is_capt;
  reg     [SLOTS-1:0] is_drdy;
  reg     [SLOTS-1:0] is_drun;
  reg     [SLOTS-1:0] is_irdy;
  reg     [SLOTS-1:0] is_irun;
  reg     [SLOTS-1:0] is_final;
  reg     [SLOTS-1:0] last_pass;
  reg     [SLOTS-1:0] has_iter;
  reg     [SLOTS-1:0] left_zero;
  reg     [SLOTS-1:0] it_wait;
  reg     [SLOTS-1:0] feed_on;
  reg     [SLOTS-1:0] feed_end;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      is_free[s] = (st[s] == ST_FREE);
      is_capt[s] = (st[s] == ST_CAPT);
      is_drdy[s] = (st[s] == ST_DRDY);
      is_drun[s] = (st[s] == ST_DRUN);
      is_irdy[s] = (st[s] == ST_IRDY);
      is_irun[s] = (st[s] == ST_IRUN);
      is_final[s] = (st[s] == ST_FINAL);
      last_pass[s] = ({1'b0, sl_passes[s]} + 5'd1 >= {1'b0, sl_budget[s]});
      has_iter[s]  = (is_capt[s] && (sl_budget[s] > 4'd1))
                   || ((is_drdy[s] || is_drun[s]) && !last_pass[s])
                   || is_irdy[s] || is_irun[s];
      left_zero[s] = sl_run[s] && (sl_left[s] == {LW{1'b0}});
      // a non-final decoder pass in its write-out can hand the slot to the feed
      it_wait[s]   = is_irdy[s]
                   || (is_drun[s] && dec_busy && (dj_slot == s[1:0]) && dx_seen
                       && !last_pass[s] && !it_fresh[s]
                       && !(it_run && (it_slot == s[1:0])) && !dj_done);
      feed_on[s] = it_run && (it_slot == s[1:0]) && !it_done && !it_abort && !it_lost;
      feed_end[s] = it_run && (it_slot == s[1:0]) && it_done && !it_lost;
    end
  end

  assign slot_busy   = ~is_free;
  assign slot_final  = is_final;
  assign slot_result = sl_res;

  // ------------------------------------------------------------------------
  // Oldest member of a slot set
  // ------------------------------------------------------------------------
  function automatic [SLOTS-1:0] oldest_of(input [SLOTS-1:0] members,
                                           input [SLOTS*SLOTS-1:0] order);
    integer k;
    begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        oldest_of[k] = members[k] && ((order[k*SLOTS+:SLOTS] & members) == {SLOTS{1'b0}});
      end
    end
  endfunction

  function automatic [1:0] index_of(input [SLOTS-1:0] onehot);
    integer k;
    begin
      index_of = 2'd0;
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (onehot[k]) begin
          index_of = k[1:0];
        end
      end
    end
  endfunction

  reg [SLOTS*SLOTS-1:0] order_flat;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      order_flat[s*SLOTS+:SLOTS] = older[s];
    end
  end

  // ------------------------------------------------------------------------
  // Pass lengths and fit flags
  // ------------------------------------------------------------------------
  reg  [LW-1:0] need_dec_q;
  reg  [LW-1:0] need_fin_q;
  reg  [LW-1:0] need_it_q;
  reg  [   3:0] iters_d1;
  reg  [   3:0] iters_d2;

  wire [   3:0] iters_eff = (cfg_iters == 4'd0) ? 4'd1 : cfg_iters;
  wire [LW-1:0] iter_len = ITER_CYCLES * {13'd0, iters_eff};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_dec_q <= LEFT_MAX;
      need_fin_q <= LEFT_MAX;
      need_it_q  <= LEFT_MAX;
      iters_d1   <= 4'd0;
      iters_d2   <= 4'd0;
    end else begin
      iters_d1   <= cfg_iters;
      iters_d2   <= iters_d1;
      need_dec_q <= iter_len + DEC_EXTRA + FIT_LAG;
      need_fin_q <= iter_len + FIN_EXTRA + FIT_LAG;
      need_it_q  <= IT_LEN + FIT_LAG;
    end
  end

  reg [LW-1:0] need[0:SLOTS-1];

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (it_wait[s]) begin
        need[s] = need_it_q;
      end else begin
        need[s] = last_pass[s] ? need_fin_q : need_dec_q;
      end
    end
  end

  // A fit flag holds only for the waiting state it was computed in, so a
  // slot that has just changed state waits one cycle for a fresh one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_q     <= {SLOTS{1'b0}};
      wait_q    <= {SLOTS{1'b0}};
      wait_it_q <= {SLOTS{1'b0}};
      pull_q    <= {SLOTS{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        fit_q[s] <= !sl_run[s] || (sl_left[s] >= need[s]);
      end
      wait_q    <= is_drdy | it_wait;
      wait_it_q <= it_wait;
      pull_q    <= pull_cut;
    end
  end

  // A pull-in that lowers the counter makes the flag stale, for the two
  // cycles it takes to reach the counter and the flag. One that leaves the
  // counter as it was does not, so reclaims in a row cannot hold off a
  // forced termination.
  wire [SLOTS-1:0] fit_known = wait_q & (is_drdy | it_wait) & ~(wait_it_q ^ it_wait) & ~pull_cut & ~pull_q;

  // ------------------------------------------------------------------------
  // Allocation and release
  // ------------------------------------------------------------------------
  reg [SLOTS-1:0] al_onehot;
  reg [SLOTS-1:0] fr_onehot;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      al_onehot[s] = al_vld && (al_slot == s[1:0]);
      fr_onehot[s] = fr_vld && (fr_slot == s[1:0]);
    end
  end

  // ------------------------------------------------------------------------
  // Orphaned passes
  // ------------------------------------------------------------------------
  // A pass on a reclaimed slot belongs to the displaced sector. It is lost
  // from the allocation cycle until it ends, and its handshakes and end touch
  // no slot state.
  wire dec_lost_now = al_vld && al_reclaim && dec_busy && (dj_slot == al_slot);
  wire it_lost_now = al_vld && al_reclaim && it_run && (it_slot == al_slot);

  assign dec_lost = dec_lost_now || dec_lost_q;
  assign it_lost  = it_lost_now || it_lost_q;

  // ------------------------------------------------------------------------
  // Decoder choice and preemption
  // ------------------------------------------------------------------------
  // A slot held by avg_wait stays in DRDY, so the deadline rules still end it.
  // The slot allocated in this cycle still shows its old state.
  wire [SLOTS-1:0] dec_ready = is_drdy & fit_known & fit_q & ~avg_wait & ~al_onehot;
  wire [SLOTS-1:0] dec_pick = oldest_of(dec_ready, order_flat);
  wire [1:0] dec_idx = index_of(dec_pick);
  wire dec_take = !dec_busy && !dj_start && (dec_ready != {SLOTS{1'b0}});
  wire [SW-1:0] run_idx = dj_slot[SW-1:0];
  wire wo_now = dw_vld || dx_vld;
  wire preempt = (dec_ready & older[run_idx]) != {SLOTS{1'b0}};
  wire abort_set = dec_busy && !abort_q && !dj_done
                 && (dec_lost || (!dj_start && !wo_q && !wo_now && (preempt || left_zero[run_idx])));

  // The abort is a register, so it cannot see a column first offered in its
  // own cycle. kkp_sbuf holds dw_rdy and dx_rdy low in that cycle, and the
  // decoder flushes the column, so nothing of the pass reaches the slot.
  assign dj_abort = abort_q;

  // ------------------------------------------------------------------------
  // Iterative detector choice
  // ------------------------------------------------------------------------
  wire [SLOTS-1:0] it_first = oldest_of(has_iter, order_flat);
  wire [SLOTS-1:0] it_ready = it_first & it_wait & fit_known & fit_q & ~al_onehot;
  wire [1:0] it_idx = index_of(it_first);
  wire it_take = !it_run && !it_start && (it_ready != {SLOTS{1'b0}});
  wire [SW-1:0] it_run_idx = it_slot[SW-1:0];
  // The feed is stopped at the deadline, and on a slot that has become final,
  // which happens when the decoder pass that it overlaps converges.
  wire it_abort_set = it_run && !it_abort && !it_done
                      && (it_lost || (!it_start && (left_zero[it_run_idx] || is_final[it_run_idx])));

  // ------------------------------------------------------------------------
  // Forced termination
  // ------------------------------------------------------------------------
  // A reclaimed slot is busy before its allocation, so it is masked here.
  wire [SLOTS-1:0] busy_kept = ~is_free & ~fr_onehot & ~al_onehot;
  wire fills = al_vld && ((busy_kept | al_onehot) == {SLOTS{1'b1}});
  assign pull = fills ? oldest_of(busy_kept, order_flat) : {SLOTS{1'b0}};
  // T - T/64 less the release and margin, three T less the release and path
  wire [LW-1:0] pull_raw = {1'b0, al_sectime} - {7'd0, al_sectime[15:6]};
  wire [LW-1:0] pull_left = (pull_raw > PULL_LESS) ? pull_raw - PULL_LESS : {LW{1'b0}};
  wire [LW-1:0] init_raw = {al_sectime, 1'b0} + {1'b0, al_sectime};
  wire [LW-1:0] al_dl_init = (init_raw > DEADLINE_LESS) ? init_raw - DEADLINE_LESS : {LW{1'b0}};

  // ------------------------------------------------------------------------
  // Capture end and deadline start
  // ------------------------------------------------------------------------
  wire [SW-1:0] sx_index = sx_slot[SW-1:0];
  wire          sx_final = sl_sfail[sx_index] || sl_illegal[sx_index] || sl_aborted[sx_index];
  wire [SW-1:0] fl_index = fl_slot[SW-1:0];
  wire          fl_last = fl_vld && (fl_second || !sl_split[fl_index]);

  assign sx_desc = {sl_align1[sx_index], sl_align0[sx_index], sl_tgt[sx_index]};

  // ------------------------------------------------------------------------
  // Deadline counters
  // ------------------------------------------------------------------------
  reg [LW-1:0] left_count[0:SLOTS-1];
  reg [LW-1:0] left_start[0:SLOTS-1];
  reg [LW-1:0] left_new[0:SLOTS-1];
  reg [SLOTS-1:0] left_load;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      left_count[s] = (sl_run[s] && (sl_left[s] != {LW{1'b0}})) ? sl_left[s] - 1'b1 : sl_left[s];
      left_load[s] = (fl_last && (fl_slot == s[1:0])) || (sx_vld && (sx_slot == s[1:0]));
      left_start[s] = (left_load[s] && (sl_dl_init[s] < left_count[s])) ? sl_dl_init[s]
                                                                          : left_count[s];
      pull_cut[s] = pull[s] && (pull_left < left_start[s]);
      left_new[s] = pull_cut[s] ? pull_left : left_start[s];
    end
  end

  // ------------------------------------------------------------------------
  // Slot state update
  // ------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_run     <= {SLOTS{1'b0}};
      sl_forced  <= {SLOTS{1'b0}};
      sl_res     <= {SLOTS{1'b0}};
      sl_ok      <= {SLOTS{1'b0}};
      sl_crc     <= {SLOTS{1'b0}};
      sl_rec     <= {SLOTS{1'b0}};
      sl_trunc   <= {SLOTS{1'b0}};
      sl_sfail   <= {SLOTS{1'b0}};
      sl_illegal <= {SLOTS{1'b0}};
      sl_aborted <= {SLOTS{1'b0}};
      sl_split   <= {SLOTS{1'b0}};
      it_fresh   <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        st[s]         <= ST_FREE;
        older[s]      <= {SLOTS{1'b0}};
        sl_lba[s]     <= 32'd0;
        sl_budget[s]  <= 4'd0;
        sl_dl_init[s] <= {LW{1'b0}};
        sl_left[s]    <= LEFT_MAX;
        sl_passes[s]  <= 4'd0;
        sl_unsat[s]   <= 12'd0;
        sl_bytes[s]   <= 13'd0;
        sl_tgt[s]     <= 24'd0;
        sl_align0[s]  <= 16'd0;
        sl_align1[s]  <= 16'd0;
        sl_len0[s]    <= 16'd0;
        sl_len1[s]    <= 16'd0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        // deadline counter
        sl_left[s] <= left_new[s];
        if (left_load[s] || pull[s]) begin
          sl_run[s] <= 1'b1;
        end

        // target, alignment and stored lengths
        if (tg_vld && (tg_slot == s[1:0])) begin
          sl_tgt[s] <= tg_data;
        end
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
        if (fl_vld && (fl_slot == s[1:0])) begin
          if (fl_second) begin
            sl_len1[s] <= fl_len;
          end else begin
            sl_len0[s] <= fl_len;
          end
        end

        // capture end
        if (sx_vld && (sx_slot == s[1:0])) begin
          st[s] <= sx_final ? ST_FINAL : ST_DRDY;
        end

        // waiting sector whose next pass no longer fits
        if (fit_known[s] && !fit_q[s] && (is_drdy[s] || is_irdy[s])) begin
          st[s]        <= ST_FINAL;
          sl_forced[s] <= 1'b1;
        end

        // decoder pass start, end and abort
        if (dec_take && dec_pick[s]) begin
          st[s] <= ST_DRUN;
        end
        if (dec_busy && (dj_slot == s[1:0]) && !dec_lost) begin
          if (dj_done) begin
            sl_passes[s] <= sl_passes[s] + 4'd1;
            sl_res[s]    <= 1'b1;
            sl_ok[s]     <= dj_ok;
            sl_crc[s]    <= dj_crc_ok;
            sl_unsat[s]  <= dj_unsat;
            it_fresh[s]  <= 1'b0;
            if (dj_ok || last_pass[s]) begin
              st[s] <= ST_FINAL;
            end else if (it_fresh[s] || feed_end[s]) begin
              st[s] <= ST_DRDY;
            end else if (feed_on[s]) begin
              st[s] <= ST_IRUN;
            end else begin
              st[s] <= ST_IRDY;
            end
          end else if (dj_abort) begin
            if (left_zero[s]) begin
              st[s]        <= ST_FINAL;
              sl_forced[s] <= 1'b1;
            end else begin
              st[s] <= ST_DRDY;
            end
          end
        end

        // iterative pass start, end and abort
        if (it_take && it_ready[s] && is_irdy[s]) begin
          st[s] <= ST_IRUN;
        end
        if (it_run && (it_slot == s[1:0]) && is_irun[s] && !it_lost) begin
          if (it_done) begin
            st[s] <= ST_DRDY;
          end else if (it_abort) begin
            st[s]        <= ST_FINAL;
            sl_forced[s] <= 1'b1;
          end
        end
        if (feed_end[s] && is_drun[s] && !dj_done) begin
          it_fresh[s] <= 1'b1;
        end

        // release end
        if (fr_onehot[s]) begin
          st[s]     <= ST_FREE;
          sl_run[s] <= 1'b0;
        end

        // allocation
        if (al_onehot[s]) begin
          st[s]         <= ST_CAPT;
          older[s]      <= busy_kept;
          sl_lba[s]     <= al_lba;
          sl_budget[s]  <= (al_budget == 4'd0) ? 4'd1 : al_budget;
          sl_dl_init[s] <= al_dl_init;
          sl_left[s]    <= LEFT_MAX;
          sl_run[s]     <= 1'b0;
          sl_passes[s]  <= 4'd0;
          sl_forced[s]  <= 1'b0;
          it_fresh[s]   <= 1'b0;
          sl_res[s]     <= 1'b0;
          sl_ok[s]      <= 1'b0;
          sl_crc[s]     <= 1'b0;
          sl_unsat[s]   <= 12'd0;
          sl_rec[s]     <= 1'b0;
          sl_trunc[s]   <= 1'b0;
          sl_sfail[s]   <= 1'b0;
          sl_illegal[s] <= al_illegal;
          sl_aborted[s] <= al_aborted;
          sl_split[s]   <= al_split;
          sl_bytes[s]   <= al_bytes;
          sl_tgt[s]     <= 24'd0;
          sl_align0[s]  <= 16'd0;
          sl_align1[s]  <= 16'd0;
          sl_len0[s]    <= 16'd0;
          sl_len1[s]    <= 16'd0;
        end else begin
          for (t = 0; t < SLOTS; t = t + 1) begin
            if (al_onehot[t]) begin
              older[s][t] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Decoder job
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_busy   <= 1'b0;
      dj_start   <= 1'b0;
      dj_slot    <= 2'd0;
      dj_lba     <= 32'd0;
      dj_iters   <= 4'd0;
      dj_final   <= 1'b0;
      dj_shift   <= 3'd0;
      abort_q    <= 1'b0;
      wo_q       <= 1'b0;
      dx_seen    <= 1'b0;
      dec_lost_q <= 1'b0;
    end else begin
      dj_start <= dec_take;
      abort_q  <= abort_set;
      if (dec_lost_now && !dj_done && !dj_abort) begin
        dec_lost_q <= 1'b1;
      end else if (dj_done || dj_abort) begin
        dec_lost_q <= 1'b0;
      end
      if (dec_take) begin
        dx_seen <= 1'b0;
      end else if (dec_busy && dx_take) begin
        dx_seen <= 1'b1;
      end
      if (dec_take) begin
        dec_busy <= 1'b1;
        dj_slot  <= dec_idx;
        dj_lba   <= sl_lba[dec_idx[SW-1:0]];
        dj_iters <= iters_d2;
        dj_final <= last_pass[dec_idx[SW-1:0]];
        dj_shift <= slot_shift[dec_idx[SW-1:0]*3+:3];
        wo_q     <= 1'b0;
      end else if (dec_busy && (dj_done || dj_abort)) begin
        dec_busy <= 1'b0;
      end else if (dec_busy && wo_now) begin
        wo_q <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Iterative detector job
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      it_run         <= 1'b0;
      it_start       <= 1'b0;
      it_slot        <= 2'd0;
      it_abort       <= 1'b0;
      it_lost_q      <= 1'b0;
      it_desc_tgt    <= 24'd0;
      it_desc_align0 <= 16'd0;
      it_desc_align1 <= 16'd0;
      it_desc_len0   <= 16'd0;
      it_desc_len1   <= 16'd0;
      it_desc_split  <= 1'b0;
      it_desc_bytes  <= 13'd0;
    end else begin
      it_start <= it_take;
      it_abort <= it_abort_set;
      if (it_lost_now && !it_done && !it_abort) begin
        it_lost_q <= 1'b1;
      end else if (it_done || it_abort) begin
        it_lost_q <= 1'b0;
      end
      if (it_take) begin
        it_run         <= 1'b1;
        it_slot        <= it_idx;
        it_desc_tgt    <= sl_tgt[it_idx[SW-1:0]];
        it_desc_align0 <= sl_align0[it_idx[SW-1:0]];
        it_desc_align1 <= sl_align1[it_idx[SW-1:0]];
        it_desc_len0   <= sl_len0[it_idx[SW-1:0]];
        it_desc_len1   <= sl_len1[it_idx[SW-1:0]];
        it_desc_split  <= sl_split[it_idx[SW-1:0]];
        it_desc_bytes  <= sl_bytes[it_idx[SW-1:0]];
      end else if (it_run && (it_done || it_abort)) begin
        it_run <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Status words
  // ------------------------------------------------------------------------
  always @(*) begin
    slot_stat = {(SLOTS * 64) {1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_stat[s*64+KKP_S_KIND_LSB+:4] = KKP_ST_READ;
      slot_stat[s*64+KKP_S_OK] = sl_res[s] && sl_ok[s] && sl_crc[s]
                                 && !(sl_sfail[s] || sl_illegal[s] || sl_aborted[s]);
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_RECOVERED] = sl_rec[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_TRUNCATED] = sl_trunc[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_FORCED] = sl_forced[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_SYNCFAIL] = sl_sfail[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_MISCORR] = sl_res[s] && sl_ok[s] && !sl_crc[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_ILLEGAL] = sl_illegal[s];
      slot_stat[s*64+KKP_S_FLAG_LSB+KKP_F_ABORTED] = sl_aborted[s];
      slot_stat[s*64+KKP_S_ITER_LSB+:4] = sl_passes[s];
      slot_stat[s*64+KKP_S_UNSAT_LSB+:12] = sl_res[s] ? sl_unsat[s] : 12'd0;
      slot_stat[s*64+KKP_S_LBA_LSB+:32] = sl_lba[s];
    end
  end

endmodule
