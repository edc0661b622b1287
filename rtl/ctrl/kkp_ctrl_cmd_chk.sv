// ============================================================================
// kkp_ctrl_cmd_chk.sv : command queue and dispatch invariants
// ============================================================================

module kkp_ctrl_cmd_chk #(
    parameter int QDEPTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       cmdq_push,
    input logic       cmdq_in_rdy,
    input logic       ordq_in_rdy,
    input logic       svq_push,
    input logic       svq_in_rdy,
    input logic       claim,
    input logic       wevent_push,
    input logic       fdq_push,
    input logic       cur_write_q,
    input logic       cur_illegal_q,
    input logic       cur_keep_q,
    input logic       cur_avg_q,
    input logic       fd_in_rdy,
    input logic       wd_in_rdy,
    input logic       cur_valid_q,
    input logic       disp_busy_q,
    input logic       can_dispatch,
    input logic [8:0] cur_sector_q,
    input logic [8:0] cur_count_q,
    input logic [3:0] st_outstanding,
    input logic [3:0] st_queued
);

  // Queue space is promised by s_cmd_tready
  a_cmdq_space :
  assert property (@(posedge clk) disable iff (!rst_n) cmdq_push |-> cmdq_in_rdy && ordq_in_rdy)
  else $error("kkp_ctrl: command queue pushed while full");

  a_svq_space :
  assert property (@(posedge clk) disable iff (!rst_n) svq_push |-> svq_in_rdy)
  else $error("kkp_ctrl: servo queue pushed while full");

  // A fragment's descriptor must have room, or it would be lost
  a_descriptor_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> (cur_write_q ? wd_in_rdy : fd_in_rdy))
  else $error("kkp_ctrl: descriptor queue full at a fragment start");

  // Write events share the read descriptor queue under the same rule
  a_wevent_room :
  assert property (@(posedge clk) disable iff (!rst_n) wevent_push |-> fd_in_rdy)
  else $error("kkp_ctrl: read descriptor queue full at a write event");

  a_wevent_legal_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wevent_push |-> cur_write_q && !cur_illegal_q)
  else $error("kkp_ctrl: write event outside a legal write");

  // Keep and avg reach the sector buffer only on a single-sector read or
  // with the illegal flag
  a_keep_avg_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdq_push && !cur_write_q && (cur_keep_q || cur_avg_q) |-> cur_count_q == 9'd1 || cur_illegal_q)
  else $error("kkp_ctrl: keep or avg on a read of several sectors");

  a_keep_avg_read :
  assert property (@(posedge clk) disable iff (!rst_n) cur_write_q |-> !cur_keep_q && !cur_avg_q)
  else $error("kkp_ctrl: keep or avg held by a write");

  // One command in dispatch or active at a time
  a_single_active :
  assert property (@(posedge clk) disable iff (!rst_n) can_dispatch |-> !cur_valid_q && !disp_busy_q)
  else $error("kkp_ctrl: dispatch over an active command");

  a_sector_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cur_valid_q |-> cur_sector_q <= cur_count_q)
  else $error("kkp_ctrl: sector index beyond count");

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_outstanding <= QDEPTH && st_queued <= st_outstanding)
  else $error("kkp_ctrl: outstanding commands beyond the limit");

endmodule

bind kkp_ctrl_cmd kkp_ctrl_cmd_chk #(
    .QDEPTH(QDEPTH)
) u_kkp_ctrl_cmd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmdq_push     (cmdq_push),
    .cmdq_in_rdy   (cmdq_in_rdy),
    .ordq_in_rdy   (ordq_in_rdy),
    .svq_push      (svq_push),
    .svq_in_rdy    (svq_in_rdy),
    .claim         (claim),
    .wevent_push   (wevent_push),
    .fdq_push      (fdq_push),
    .cur_write_q   (cur_write_q),
    .cur_illegal_q (cur_illegal_q),
    .cur_keep_q    (cur_keep_q),
    .cur_avg_q     (cur_avg_q),
    .fd_in_rdy     (fd_in_rdy),
    .wd_in_rdy     (wd_in_rdy),
    .cur_valid_q   (cur_valid_q),
    .disp_busy_q   (disp_busy_q),
    .can_dispatch  (can_dispatch),
    .cur_sector_q  (cur_sector_q),
    .cur_count_q   (cur_count_q),
    .st_outstanding(st_outstanding),
    .st_queued     (st_queued)
);
