// ============================================================================
// kkp_sbuf_order.v : averaging store order and waits
// ============================================================================

module kkp_sbuf_order #(
    parameter integer SLOTS = 4
) (
    input wire clk,
    input wire rst_n,

    // allocation
    input wire        al_vld,
    input wire [ 1:0] al_slot,
    input wire        al_keep,
    input wire        al_avg,
    input wire [47:0] al_lba,

    // write events
    input  wire        we_vld,
    input  wire [47:0] we_lba,
    output wire        we_rdy,

    // fragment outcomes
    input wire       fe_vld,
    input wire [1:0] fe_slot,
    input wire       fe_close,
    input wire       fe_fail,

    // scheduler
    input  wire [  SLOTS-1:0] slot_final,
    input  wire [  SLOTS-1:0] slot_ok,
    input  wire               dj_start,
    input  wire [        1:0] dj_slot,
    output reg  [  SLOTS-1:0] avg_wait,
    output reg  [SLOTS*3-1:0] slot_shift,
    output reg  [SLOTS*8-1:0] slot_user,
    output reg  [  SLOTS-1:0] slot_step_done,
    output wire [  SLOTS-1:0] slot_pin,

    // release
    input wire       fr_vld,
    input wire [1:0] fr_slot,

    // staging region
    output reg       sg_own,
    output reg [1:0] sg_slot,
    output reg       sg_clr,

    // store
    output reg         sw_start,
    output reg  [47:0] sw_lba,
    input  wire        sw_busy,
    input  wire        sw_done,
    input  wire        sw_updated,
    input  wire        sw_full,
    output reg         em_req,
    output reg  [47:0] em_lba,
    output wire        av_hold,
    input  wire [ 3:0] av_reads,
    input  wire [47:0] av_lba
);

  localparam integer SW = (SLOTS > 2) ? 2 : 1;

  // ------------------------------------------------------------------------
  // Slot state
  // ------------------------------------------------------------------------
  reg     [SLOTS-1:0] busy;
  reg     [SLOTS-1:0] older      [0:SLOTS-1];
  reg     [SLOTS-1:0] keep;
  reg     [SLOTS-1:0] avg;
  reg     [     47:0] lba        [0:SLOTS-1];
  reg     [SLOTS-1:0] kept;
  reg     [SLOTS-1:0] refused;
  reg     [SLOTS-1:0] aligned;
  reg     [SLOTS-1:0] started;
  reg     [SLOTS-1:0] used;
  reg     [      3:0] reads      [0:SLOTS-1];
  reg     [      2:0] shift      [0:SLOTS-1];
  reg     [SLOTS-1:0] cand_used;
  reg     [      3:0] cand_reads [0:SLOTS-1];
  reg     [      2:0] cand_shift [0:SLOTS-1];
  reg     [SLOTS-1:0] step_pend;
  reg     [SLOTS-1:0] step_run;
  reg     [SLOTS-1:0] updated;
  reg     [SLOTS-1:0] full;
  reg     [SLOTS-1:0] mark;

  reg                 held;
  reg     [     47:0] held_lba;
  reg                 settle;
  reg                 live;

  integer             s;
  integer             t;

  // ------------------------------------------------------------------------
  // Event decode
  // ------------------------------------------------------------------------
  reg     [SLOTS-1:0] al_onehot;
  reg     [SLOTS-1:0] fr_onehot;
  reg     [SLOTS-1:0] fe_aligned;
  reg     [SLOTS-1:0] dj_onehot;
  reg     [SLOTS-1:0] we_match;
  reg     [SLOTS-1:0] live_slot;

  // A reclaimed slot still holds the displaced sector in its allocation
  // cycle, which must take no store decision or mark any more.
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      al_onehot[s] = al_vld && (al_slot == s[1:0]);
      fr_onehot[s] = fr_vld && (fr_slot == s[1:0]);
      live_slot[s] = busy[s] && !al_onehot[s];
      fe_aligned[s] = fe_vld && (fe_slot == s[1:0]) && !fe_fail && !fe_close;
      dj_onehot[s] = dj_start && (dj_slot == s[1:0]);
      we_match[s] = live_slot[s] && (lba[s] == we_lba) &&
          (keep[s] ? (step_pend[s] || step_run[s]) : (avg[s] && !slot_final[s]));
    end
  end

  // Only a slot whose own store work is still to come takes a mark. A keep
  // slot past its step or a final avg slot is done with the store, so the
  // empty then applies as if no slot matched, and a slot never gains a mark
  // once the release may have seen it done. A slot allocated in the cycle of
  // a write event counts as older than it.
  wire we_al_match = al_vld && (al_keep || al_avg) && (al_lba == we_lba);
  wire we_marks = (we_match != {SLOTS{1'b0}}) || we_al_match;

  // ------------------------------------------------------------------------
  // Command order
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
      order_flat[s*SLOTS+:SLOTS] = older[s] & live_slot;
    end
  end

  // ------------------------------------------------------------------------
  // Store work in command order
  // ------------------------------------------------------------------------
  // The store takes one step or empty at a time. Its count settles in the
  // cycle after sw_done or em_req, so no decision or first start is made in
  // that cycle either.
  wire quiet = !sw_busy && !sw_start && !em_req && !sw_done && !settle;
  wire [SLOTS-1:0] work = live_slot & (step_pend | step_run | mark);
  wire [SLOTS-1:0] head = oldest_of(work, order_flat);
  wire [1:0] head_idx = index_of(head);
  wire [SW-1:0] hd = head_idx[SW-1:0];
  wire head_vld = (head != {SLOTS{1'b0}});
  wire [SLOTS-1:0] avg_open = live_slot & avg & ~slot_final;
  wire head_avg_open = ((older[hd] & avg_open) != {SLOTS{1'b0}});

  // held empty first, then a write event with no marked slot, then the head
  wire act_held = held && quiet;
  wire act_we = we_vld && !we_marks && !held && quiet;
  wire head_free = quiet && !held && !(we_vld && !we_marks) && head_vld;
  wire head_step = head_free && step_pend[hd] && slot_final[hd] && !head_avg_open;
  wire head_mark = head_free && !step_pend[hd] && !step_run[hd] && mark[hd] &&
      (keep[hd] || slot_final[hd]);
  wire step_sweep = head_step && !slot_ok[hd] && kept[hd] && aligned[hd];
  wire step_conv = head_step && slot_ok[hd];
  wire step_end = head_step && !step_sweep;
  wire owner_end = sg_own &&
      ((step_end && (sg_slot == head_idx)) || (sw_done && step_run[sg_slot[SW-1:0]]));

  // The region of a displaced owner passes to a keep newcomer or is freed.
  wire owner_out = al_vld && sg_own && (sg_slot == al_slot);
  wire stage_free = !sg_own || (sg_slot == al_slot);

  // ------------------------------------------------------------------------
  // Combination of a first pass
  // ------------------------------------------------------------------------
  function automatic [2:0] shift_of(input [3:0] count);
    begin
      case (count)
        4'd0:    shift_of = 3'd0;
        4'd1:    shift_of = 3'd1;
        4'd2:    shift_of = 3'd2;
        4'd3:    shift_of = 3'd2;
        4'd8:    shift_of = 3'd4;
        default: shift_of = 3'd3;
      endcase
    end
  endfunction

  reg [SLOTS-1:0] use_now;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      use_now[s] = avg[s] && (av_reads != 4'd0) && (av_lba == lba[s]);
      slot_shift[s*3+:3] = started[s] ? shift[s] : (use_now[s] ? shift_of(av_reads) : 3'd0);
    end
  end

  // The scheduler takes slot_shift in the cycle before dj_start, so the first
  // start fixes the values registered from that cycle.
  wire [SLOTS-1:0] first_start = dj_onehot & live_slot & ~started;
  wire [SLOTS-1:0] comb_open = live_slot & started & used & ~slot_final;

  assign av_hold = (comb_open != {SLOTS{1'b0}}) || ((first_start & cand_used) != {SLOTS{1'b0}});

  // ------------------------------------------------------------------------
  // Waits, user bits and step state
  // ------------------------------------------------------------------------
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      avg_wait[s] = busy[s] && avg[s] && !started[s]
                  && (((older[s] & work) != {SLOTS{1'b0}}) || held || !quiet);
      slot_user[s*8+:8] = (keep[s] || avg[s]) ? {refused[s], full[s], updated[s], used[s],
                                                 started[s] ? reads[s] : 4'd0} : 8'd0;
      slot_step_done[s] = !(step_pend[s] || step_run[s] || mark[s]);
    end
  end

  assign we_rdy   = live && !held;

  // ------------------------------------------------------------------------
  // Slots that a reclaim must not take
  // ------------------------------------------------------------------------
  // A final keep sector, whose step may be under way, and a mark pin a slot.
  // A mark set by this cycle's write event shows only in the next, after the
  // intake has decided, so the event pins the slot now.
  assign slot_pin = (busy & keep & slot_final) | mark | ({SLOTS{we_vld}} & we_match);

  // ------------------------------------------------------------------------
  // Slot state update
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= {SLOTS{1'b0}};
      keep      <= {SLOTS{1'b0}};
      avg       <= {SLOTS{1'b0}};
      kept      <= {SLOTS{1'b0}};
      refused   <= {SLOTS{1'b0}};
      aligned   <= {SLOTS{1'b0}};
      started   <= {SLOTS{1'b0}};
      used      <= {SLOTS{1'b0}};
      cand_used <= {SLOTS{1'b0}};
      step_pend <= {SLOTS{1'b0}};
      step_run  <= {SLOTS{1'b0}};
      updated   <= {SLOTS{1'b0}};
      full      <= {SLOTS{1'b0}};
      mark      <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        older[s]      <= {SLOTS{1'b0}};
        lba[s]        <= 48'd0;
        reads[s]      <= 4'd0;
        shift[s]      <= 3'd0;
        cand_reads[s] <= 4'd0;
        cand_shift[s] <= 3'd0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        // candidate combination
        cand_used[s]  <= use_now[s];
        cand_reads[s] <= use_now[s] ? av_reads + 4'd1 : 4'd1;
        cand_shift[s] <= slot_shift[s*3+:3];

        // fragment outcome
        if (fe_aligned[s]) begin
          aligned[s] <= 1'b1;
        end

        // first decoder pass
        if (first_start[s]) begin
          started[s] <= 1'b1;
          used[s]    <= cand_used[s];
          reads[s]   <= cand_reads[s];
          shift[s]   <= cand_shift[s];
        end

        // write event marks
        if (we_vld && we_match[s]) begin
          mark[s] <= 1'b1;
        end

        // head of the store order
        if (head[s] && head_step) begin
          step_pend[s] <= 1'b0;
          step_run[s]  <= step_sweep;
        end
        if (head[s] && head_mark) begin
          mark[s] <= 1'b0;
        end
        if (step_run[s] && sw_done) begin
          step_run[s] <= 1'b0;
          updated[s]  <= sw_updated;
          full[s]     <= sw_full;
        end

        // release end
        if (fr_onehot[s]) begin
          busy[s] <= 1'b0;
        end

        // allocation
        if (al_onehot[s]) begin
          busy[s]      <= 1'b1;
          older[s]     <= busy & ~fr_onehot & ~al_onehot;
          keep[s]      <= al_keep;
          avg[s]       <= al_avg;
          lba[s]       <= al_lba;
          kept[s]      <= al_keep && stage_free;
          refused[s]   <= al_keep && !stage_free;
          aligned[s]   <= 1'b0;
          started[s]   <= 1'b0;
          used[s]      <= 1'b0;
          reads[s]     <= 4'd0;
          shift[s]     <= 3'd0;
          step_pend[s] <= al_keep;
          step_run[s]  <= 1'b0;
          updated[s]   <= 1'b0;
          full[s]      <= 1'b0;
          mark[s]      <= we_vld && we_al_match;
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
  // Staging owner, held empty and store requests
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live     <= 1'b0;
      sg_own   <= 1'b0;
      sg_slot  <= 2'd0;
      sg_clr   <= 1'b0;
      held     <= 1'b0;
      held_lba <= 48'd0;
      settle   <= 1'b0;
      sw_start <= 1'b0;
      sw_lba   <= 48'd0;
      em_req   <= 1'b0;
      em_lba   <= 48'd0;
    end else begin
      live   <= 1'b1;
      settle <= sw_done || em_req;

      // staging owner
      sg_clr <= 1'b0;
      if (al_vld && al_keep && stage_free) begin
        sg_own  <= 1'b1;
        sg_slot <= al_slot;
        sg_clr  <= 1'b1;
      end else if (owner_end || owner_out) begin
        sg_own <= 1'b0;
      end

      // held empty
      if (act_held) begin
        held <= 1'b0;
      end else if (we_vld && !we_marks && !act_we) begin
        held     <= 1'b1;
        held_lba <= we_lba;
      end

      // store requests
      sw_start <= step_sweep;
      em_req   <= act_held || act_we || step_conv || head_mark;
      if (step_sweep) begin
        sw_lba <= lba[hd];
      end
      if (act_held) begin
        em_lba <= held_lba;
      end else if (act_we) begin
        em_lba <= we_lba;
      end else if (step_conv || head_mark) begin
        em_lba <= lba[hd];
      end
    end
  end

endmodule
