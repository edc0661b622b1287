// ============================================================================
// kkp_cdc_hs_chk.sv : clock-crossing handshake assertions
// ============================================================================

module kkp_cdc_hs_chk #(
    parameter int REQ_W = 32
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_vld,
    input logic             src_rdy,
    input logic             src_done,
    input logic             src_err,
    input logic             src_lost,
    input logic [      1:0] src_state_q,
    input logic             req_q,
    input logic             dst_clk,
    input logic             dst_arst_n,
    input logic             dst_rst_n,
    input logic             dst_start,
    input logic             dst_done,
    input logic [REQ_W-1:0] dst_data,
    input logic             busy_q,
    input logic             ack_q
);

  // Source side
  // Reset held over a clock edge, so that a random start state has met it
  logic reset_held = 1'b0;
  always @(posedge src_clk) reset_held <= !src_rst_n;

  a_src_closed :
  assert property (@(posedge src_clk) !src_rst_n && reset_held |-> !src_rdy && !src_done)
  else $error("kkp_cdc_hs: source open in reset");

  // Destination resets since the last request was taken. A random start state
  // can meet a raw reset that is low with no edge, so the flag and the line are
  // set only at the first source edge, and the checks start at the second.
  logic src_started = 1'b0;
  always @(posedge src_clk) src_started <= 1'b1;

  int unsigned dst_resets = 0;
  int unsigned take_resets = 0;
  always @(negedge dst_arst_n) dst_resets <= dst_resets + 1;
  always @(posedge src_clk) begin
    if (src_vld && src_rdy) take_resets <= $sampled(dst_resets);
  end

  a_lost_in_reset :
  assert property (@(posedge src_clk) src_started && !dst_arst_n |-> src_lost)
  else $error("kkp_cdc_hs: destination in reset without the lost flag");

  a_lost_after_release :
  assert property (@(posedge src_clk) src_started && $rose(dst_arst_n) |-> src_lost)
  else $error("kkp_cdc_hs: lost flag released before its synchronizer");

  a_line_held :
  assert property (@(posedge src_clk) src_started && src_lost |-> req_q)
  else $error("kkp_cdc_hs: request line low while a destination reset is seen");

  a_err_after_reset :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      src_done && $past(dst_resets) != take_resets |-> src_err)
  else $error("kkp_cdc_hs: completion without error after a destination reset");

  a_src_done_answers :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_done |-> $past(
      src_state_q == 2'd2 || (src_vld && src_rdy)
  ))
  else $error("kkp_cdc_hs: completion without a request");

  // Destination side
  a_dst_start_idle :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_start |-> !busy_q && !ack_q)
  else $error("kkp_cdc_hs: start while busy");

  a_dst_done_busy :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_done |-> busy_q)
  else $error("kkp_cdc_hs: done without a request");

  a_dst_data_stable :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) busy_q |-> $stable(dst_data))
  else $error("kkp_cdc_hs: request data changed during the access");

endmodule

bind kkp_cdc_hs kkp_cdc_hs_chk #(
    .REQ_W(REQ_W)
) u_kkp_cdc_hs_chk (
    .src_clk    (src_clk),
    .src_rst_n  (src_rst_n),
    .src_vld    (src_vld),
    .src_rdy    (src_rdy),
    .src_done   (src_done),
    .src_err    (src_err),
    .src_lost   (src_lost),
    .src_state_q(src_state_q),
    .req_q      (req_q),
    .dst_clk    (dst_clk),
    .dst_arst_n (dst_arst_n),
    .dst_rst_n  (dst_rst_n),
    .dst_start  (dst_start),
    .dst_done   (dst_done),
    .dst_data   (dst_data),
    .busy_q     (busy_q),
    .ack_q      (ack_q)
);
