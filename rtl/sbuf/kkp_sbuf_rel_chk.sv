// ============================================================================
// kkp_sbuf_rel_chk.sv : release beat and column index assertions
// ============================================================================

module kkp_sbuf_rel_chk #(
    parameter int SLOTS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      2:0] sub,
    input logic             rr_en,
    input logic [      6:0] rr_col,
    input logic             sb_stat_vld,
    input logic [      7:0] sb_stat_user,
    input logic             oq_slotless,
    input logic [      1:0] oq_slot,
    input logic [SLOTS-1:0] slot_step_done
);

  a_sub_range :
  assert property (@(posedge clk) disable iff (!rst_n) sub <= 3'd5)
  else $error("kkp_sbuf_rel: beat %0d of a column past its six", $sampled(sub));

  a_fetch_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) rr_en |-> rr_col <= 7'd85)
  else $error("kkp_sbuf_rel: column %0d fetched past the decoded region", $sampled(rr_col));

  a_stat_after_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_stat_vld && !oq_slotless |-> slot_step_done[oq_slot])
  else $error("kkp_sbuf_rel: status word before the sector's store step ended");

  a_user_slotless :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_stat_vld && oq_slotless |-> sb_stat_user == 8'd0)
  else $error("kkp_sbuf_rel: user bits on a slotless sector");

endmodule

bind kkp_sbuf_rel kkp_sbuf_rel_chk #(
    .SLOTS(SLOTS)
) u_kkp_sbuf_rel_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sub           (sub),
    .rr_en         (rr_en),
    .rr_col        (rr_col),
    .sb_stat_vld   (sb_stat_vld),
    .sb_stat_user  (sb_stat_user),
    .oq_slotless   (oq_slotless),
    .oq_slot       (oq_slot),
    .slot_step_done(slot_step_done)
);
