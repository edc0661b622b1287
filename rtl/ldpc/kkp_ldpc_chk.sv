// ============================================================================
// kkp_ldpc_chk.sv : decoder job interface assertions
// ============================================================================

module kkp_ldpc_chk #(
    parameter int Z    = 384,
    parameter int CH_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dj_start,
    input logic [       2:0] dj_shift,
    input logic              dj_abort,
    input logic              running,
    input logic              dj_done,
    input logic [       3:0] dj_iters_used,
    input logic [      11:0] dj_unsat,
    input logic              dj_ok,
    input logic              dl_req,
    input logic              dl_gnt,
    input logic [       6:0] dl_col,
    input logic              dl_own,
    input logic              dl_vld,
    input logic [       7:0] owed,
    input logic              dw_vld,
    input logic              dw_rdy,
    input logic [       6:0] dw_col,
    input logic [     Z-1:0] dw_data,
    input logic              dx_vld,
    input logic              dx_rdy,
    input logic [       6:0] dx_col,
    input logic [Z*CH_W-1:0] dx_data,
    input logic              x_push,
    input logic              x_in_rdy,
    input logic              w_push,
    input logic              w_in_rdy,
    input logic [       4:0] cred_x,
    input logic [       4:0] cred_w
);

  // ===========================================================================
  // Job handshake
  // ===========================================================================
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> !running || dj_abort)
  else $error("kkp_ldpc: dj_start while a pass runs");

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) dj_start |-> dj_shift <= 3'd4)
  else $error("kkp_ldpc: dj_shift past 4");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dj_done |=> !dj_done)
  else $error("kkp_ldpc: dj_done longer than one cycle");

  a_done_fields :
  assert property (@(posedge clk) disable iff (!rst_n) dj_done |-> !$isunknown(
      {dj_ok, dj_unsat, dj_iters_used}
  ) && dj_iters_used != 4'd0 && (!dj_ok || dj_unsat == 12'd0))
  else $error("kkp_ldpc: bad result fields");

  a_fail_unsat :
  assert property (@(posedge clk) disable iff (!rst_n) dj_done && !dj_ok |-> dj_unsat != 12'd0)
  else $error("kkp_ldpc: failed pass with every check satisfied");

  // ===========================================================================
  // LLR reads
  // ===========================================================================
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dl_req && !dl_gnt && !dj_abort |=> dl_req && $stable(
      {dl_col, dl_own}
  ))
  else $error("kkp_ldpc: dl_req dropped before its grant");

  a_return_owed :
  assert property (@(posedge clk) disable iff (!rst_n) dl_vld |-> owed != 8'd0)
  else $error("kkp_ldpc: dl_vld without a request outstanding");

  // ===========================================================================
  // Write-out
  // ===========================================================================
  a_dw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_vld && !dw_rdy && !dj_abort |=> dw_vld && $stable(
      dw_col
  ) && $stable(
      dw_data
  ))
  else $error("kkp_ldpc: dw changed before its handshake");

  a_dx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dx_vld && !dx_rdy && !dj_abort |=> dx_vld && $stable(
      dx_col
  ) && $stable(
      dx_data
  ))
  else $error("kkp_ldpc: dx changed before its handshake");

  a_x_room :
  assert property (@(posedge clk) disable iff (!rst_n) x_push |-> x_in_rdy)
  else $error("kkp_ldpc: extrinsic FIFO pushed while full");

  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_push |-> w_in_rdy)
  else $error("kkp_ldpc: decision FIFO pushed while full");

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) cred_x <= 5'd16 && cred_w <= 5'd16)
  else $error("kkp_ldpc: write-out credits out of range");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dj_done, dl_req, dw_vld, dx_vld}
  ))
  else $error("kkp_ldpc: unknown control output");

endmodule

bind kkp_ldpc kkp_ldpc_chk #(
    .Z   (Z),
    .CH_W(CH_W)
) u_kkp_ldpc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dj_start     (dj_start),
    .dj_shift     (dj_shift),
    .dj_abort     (dj_abort),
    .running      (running),
    .dj_done      (dj_done),
    .dj_iters_used(dj_iters_used),
    .dj_unsat     (dj_unsat),
    .dj_ok        (dj_ok),
    .dl_req       (dl_req),
    .dl_gnt       (dl_gnt),
    .dl_col       (dl_col),
    .dl_own       (dl_own),
    .dl_vld       (dl_vld),
    .owed         (owed),
    .dw_vld       (dw_vld),
    .dw_rdy       (dw_rdy),
    .dw_col       (dw_col),
    .dw_data      (dw_data),
    .dx_vld       (dx_vld),
    .dx_rdy       (dx_rdy),
    .dx_col       (dx_col),
    .dx_data      (dx_data),
    .x_push       (x_push),
    .x_in_rdy     (x_in_rdy),
    .w_push       (w_push),
    .w_in_rdy     (w_in_rdy),
    .cred_x       (cred_x),
    .cred_w       (cred_w)
);
