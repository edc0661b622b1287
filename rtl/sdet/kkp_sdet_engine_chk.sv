// ============================================================================
// kkp_sdet_engine_chk.sv : engine schedule, store and deadline assertions
// ============================================================================

module kkp_sdet_engine_chk #(
    parameter int LANES = 8,
    parameter int G1_W  = 131,
    parameter int G2_W  = 611,
    parameter int G3_W  = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       disp_vld,
    input logic [4:0] disp_win,
    input logic       pend_vld,
    input logic       can_load,
    input logic [4:0] wr_win,
    input logic       main_blk,
    input logic       main_head_wr,
    input logic [1:0] main_head_gen,
    input logic       prev_blk,
    input logic [4:0] prev_win,
    input logic       prev_head_wr,
    input logic [1:0] prev_head_gen,
    input logic       next_blk,
    input logic [3:0] next_win,
    input logic       next_head_wr,
    input logic       a_last,
    input logic       gen_a,
    input logic       b_last,
    input logic [1:0] gen_b,
    input logic       c_first,
    input logic       c_last,
    input logic [1:0] gen_c,
    input logic [5:0] c_main,
    input logic       llr_we,
    input logic [6:0] llr_addr,
    input logic       rd_en,
    input logic [1:0] rd_gen,
    input logic [4:0] rd_off,

    // set field groups, as the branch-metric stages 2, 3 and 4 read them
    input logic [G1_W-1:0] prm_g1,
    input logic [G2_W-1:0] prm_g2,
    input logic [G3_W-1:0] prm_g3,
    input logic            a_act,
    input logic [     1:0] a_gen,
    input logic [G1_W-1:0] a_g1,
    input logic [G2_W-1:0] a_g2,
    input logic [G3_W-1:0] a_g3,
    input logic            b_act,
    input logic [G1_W-1:0] b_g1,
    input logic [G2_W-1:0] b_g2,
    input logic [G3_W-1:0] b_g3,
    input logic            c_act,
    input logic [G1_W-1:0] c_g1,
    input logic [G2_W-1:0] c_g2,
    input logic [G3_W-1:0] c_g3,
    input logic [     2:0] llr_shift
);

  // ---------------------------------------------------------------------------
  // Window stores held from dispatch to the end of the phase that reads them
  // ---------------------------------------------------------------------------
  // Windows w and w+32 share a generation of the window and before stores,
  // and w and w+16 one of the after store, so a write into a generation
  // whose window has been dispatched and not yet read is a numbering wrap.
  logic [3:0] main_busy;
  logic [3:0] prev_busy;
  logic [1:0] next_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_busy <= '0;
      prev_busy <= '0;
      next_busy <= '0;
    end else begin
      for (int g = 0; g < 4; g++) begin
        main_busy[g] <= (disp_vld && disp_win[4:3] == 2'(g)) ||
                        (main_busy[g] && !(c_last && gen_c == 2'(g)));
        prev_busy[g] <= (disp_vld && disp_win[4:3] == 2'(g)) ||
                        (prev_busy[g] && !(b_last && gen_b == 2'(g)));
      end
      for (int h = 0; h < 2; h++) begin
        next_busy[h] <= (disp_vld && disp_win[3] == 1'(h)) ||
                        (next_busy[h] && !(a_last && gen_a == 1'(h)));
      end
    end
  end

  a_main_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(main_blk && main_busy[wr_win[4:3]]) &&
                   !(main_head_wr && main_busy[main_head_gen]))
  else $error("kkp_sdet_engine: window bauds written over a dispatched window");

  a_prev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(prev_blk && prev_busy[prev_win[4:3]]) &&
                   !(prev_head_wr && prev_busy[prev_head_gen]))
  else $error("kkp_sdet_engine: bauds before a window written over a dispatched window");

  a_next_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(next_blk && next_busy[next_win[3]]) &&
                   !(next_head_wr && next_busy[wr_win[3]]))
  else $error("kkp_sdet_engine: bauds after a window written over a dispatched window");

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  // written: set by the forward recursion, cleared when the output stage takes
  // the entry. unread: the same for the bauds of the window only, which the
  // output stage must take before a later window writes the entry again.
  logic [127:0] written;
  logic [127:0] unread;
  logic [127:0] taken;
  logic [  5:0] llr_need[4];

  always_comb begin
    taken = '0;
    if (rd_en) begin
      for (int l = 0; l < LANES; l++) taken[{rd_gen, 5'(rd_off+l)}] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      unread  <= '0;
      for (int g = 0; g < 4; g++) llr_need[g] <= '0;
    end else begin
      logic [127:0] next_written;
      logic [127:0] next_unread;
      next_written = written & ~taken;
      next_unread  = unread & ~taken;
      if (llr_we) begin
        if (llr_addr[4:0] == 5'd0) next_written[{llr_addr[6:5], 5'd0}+:32] = '0;
        next_written[llr_addr] = 1'b1;
        if ({1'b0, llr_addr[4:0]} < llr_need[llr_addr[6:5]]) next_unread[llr_addr] = 1'b1;
      end
      if (c_first) llr_need[gen_c] <= c_main;
      written <= next_written;
      unread  <= next_unread;
    end
  end

  function automatic logic group_ready(logic [127:0] flags, logic [1:0] gen, logic [4:0] off);
    group_ready = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (!flags[{gen, 5'(off+l)}]) group_ready = 1'b0;
    end
  endfunction

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) disp_vld && pend_vld |-> can_load)
  else $error("kkp_sdet_engine: window dispatched with the queue full");

  a_llr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> group_ready(
      written, rd_gen, rd_off
  ))
  else $error("kkp_sdet_engine: LLR group read before the engine wrote it");

  a_llr_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   llr_we |-> !(unread[llr_addr] && !taken[llr_addr]))
  else $error("kkp_sdet_engine: LLR written over one the output stage has not taken");

  // ---------------------------------------------------------------------------
  // Window sets
  // ---------------------------------------------------------------------------
  // The set of each dispatched window is kept here by bits 4:3 of its number,
  // taken from the latest set in the second to fourth cycles after the
  // dispatch. Every step reads its own window's fields at each branch-metric
  // stage, and its LLR is scaled with the window's R, up to the last LLR.
  logic [G1_W-1:0] snap_g1   [4];
  logic [G2_W-1:0] snap_g2   [4];
  logic [G3_W-1:0] snap_g3   [4];
  logic [     3:0] set_busy;
  logic [     2:0] disp_d;
  logic [     1:0] disp_gen_d[3];
  logic [     2:0] a_rd_d;
  logic [     2:0] b_rd_d;
  logic [     2:0] c_rd_d;
  logic [     1:0] a_gen_d   [3];
  logic [     1:0] b_gen_d   [3];
  logic [     1:0] c_gen_d   [3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy <= '0;
      disp_d   <= '0;
      a_rd_d   <= '0;
      b_rd_d   <= '0;
      c_rd_d   <= '0;
    end else begin
      for (int g = 0; g < 4; g++) begin
        set_busy[g] <= (disp_vld && disp_win[4:3] == 2'(g)) ||
                       (set_busy[g] && !(llr_we && llr_addr == {2'(g), 5'd31}));
      end
      disp_d <= {disp_d[1:0], disp_vld};
      a_rd_d <= {a_rd_d[1:0], a_act};
      b_rd_d <= {b_rd_d[1:0], b_act};
      c_rd_d <= {c_rd_d[1:0], c_act};
    end
  end

  always_ff @(posedge clk) begin
    disp_gen_d[0] <= disp_win[4:3];
    a_gen_d[0]    <= a_gen;
    b_gen_d[0]    <= gen_b;
    c_gen_d[0]    <= gen_c;
    for (int d = 1; d < 3; d++) begin
      disp_gen_d[d] <= disp_gen_d[d-1];
      a_gen_d[d]    <= a_gen_d[d-1];
      b_gen_d[d]    <= b_gen_d[d-1];
      c_gen_d[d]    <= c_gen_d[d-1];
    end
    if (disp_d[0]) snap_g1[disp_gen_d[0]] <= prm_g1;
    if (disp_d[1]) snap_g2[disp_gen_d[1]] <= prm_g2;
    if (disp_d[2]) snap_g3[disp_gen_d[2]] <= prm_g3;
  end

  a_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) disp_vld |-> !set_busy[disp_win[4:3]])
  else $error("kkp_sdet_engine: window dispatched before the last LLR of its generation");

  a_set_warmup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!a_rd_d[0] || a_g1 == snap_g1[a_gen_d[0]]) &&
                   (!a_rd_d[1] || a_g2 == snap_g2[a_gen_d[1]]) &&
                   (!a_rd_d[2] || a_g3 == snap_g3[a_gen_d[2]]))
  else $error("kkp_sdet_engine: backward warm-up step with another window's set");

  a_set_middle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!b_rd_d[0] || b_g1 == snap_g1[b_gen_d[0]]) &&
                   (!b_rd_d[1] || b_g2 == snap_g2[b_gen_d[1]]) &&
                   (!b_rd_d[2] || b_g3 == snap_g3[b_gen_d[2]]))
  else $error("kkp_sdet_engine: backward or forward warm-up step with another window's set");

  a_set_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!c_rd_d[0] || c_g1 == snap_g1[c_gen_d[0]]) &&
                   (!c_rd_d[1] || c_g2 == snap_g2[c_gen_d[1]]) &&
                   (!c_rd_d[2] || c_g3 == snap_g3[c_gen_d[2]]))
  else $error("kkp_sdet_engine: forward step with another window's set");

  // R sits in the low bits of the second group
  a_set_llr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   llr_we |-> llr_shift == snap_g2[llr_addr[6:5]][2:0])
  else $error("kkp_sdet_engine: LLR scaled with another window's R");

endmodule

bind kkp_sdet_engine kkp_sdet_engine_chk #(
    .LANES(LANES),
    .G1_W (131),
    .G2_W (32 * CW + 3),
    .G3_W (64)
) u_kkp_sdet_engine_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .disp_vld     (disp_vld),
    .disp_win     (disp_win),
    .pend_vld     (pend_vld),
    .can_load     (can_load),
    .wr_win       (wr_win),
    .main_blk     (main_blk),
    .main_head_wr (main_tail || main_sof),
    .main_head_gen(main_head_gen),
    .prev_blk     (prev_blk),
    .prev_win     (win_up1),
    .prev_head_wr (prev_tail || prev_sof),
    .prev_head_gen(prev_head_gen),
    .next_blk     (next_blk),
    .next_win     (win_dn1),
    .next_head_wr (next_tail),
    .a_last       (a_last),
    .gen_a        (gen_a),
    .b_last       (b_last),
    .gen_b        (gen_b),
    .c_first      (c_act && c_step == 5'd0),
    .c_last       (c_last),
    .gen_c        (gen_c),
    .c_main       (c_desc[D_MAIN+:6]),
    .llr_we       (llr_we),
    .llr_addr     (llr_addr),
    .rd_en        (rd_en),
    .rd_gen       (rd_gen),
    .rd_off       (rd_off),
    .prm_g1       ({prm_p1, prm_p2, prm_k}),
    .prm_g2       ({prm_c, prm_r}),
    .prm_g3       (prm_bias),
    .a_act        (a_act),
    .a_gen        (a_desc[D_WIN+3+:2]),
    .a_g1         ({a_p1, a_p2, a_k}),
    .a_g2         ({a_c, a_r}),
    .a_g3         (a_bias),
    .b_act        (b_act),
    .b_g1         ({b_p1, b_p2, b_k}),
    .b_g2         ({b_c, b_r}),
    .b_g3         (b_bias),
    .c_act        (c_act),
    .c_g1         ({c_p1, c_p2, c_k}),
    .c_g2         ({c_c, c_r}),
    .c_g3         (c_bias),
    .llr_shift    (u_llr.shift_s4)
);
