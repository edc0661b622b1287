// ============================================================================
// kkp_sbuf_llrcap_chk.sv : LLR capture protocol assertions
// ============================================================================

module kkp_sbuf_llrcap_chk #(
    parameter int SQ_PW = 5
) (
    input logic           clk,
    input logic           rst_n,
    input logic           late_sof,
    input logic           sof_now,
    input logic           sel_ok,
    input logic           sq_push,
    input logic [SQ_PW:0] sq_wp,
    input logic [SQ_PW:0] sq_rp,
    input logic           sp_vld,
    input logic           s3_vld,
    input logic [    1:0] sp_slot,
    input logic [    1:0] s3_slot,
    input logic [    6:0] sp_col,
    input logic [    6:0] s3_col
);

  a_sync_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) !late_sof)
  else $error("kkp_sbuf_llrcap: LLRs of a fragment started before the previous outcome");

  a_sd_sof_has_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) sof_now |-> sel_ok)
  else $error("kkp_sbuf_llrcap: LLR fragment start with no fragment waiting");

  a_sync_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_push |-> ((SQ_PW + 1)'(sq_wp - sq_rp) < (SQ_PW + 1)'(1 << SQ_PW)))
  else $error("kkp_sbuf_llrcap: sync outcome queue overflow");

  a_spill_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_vld && s3_vld |-> sp_slot == s3_slot && sp_col == s3_col)
  else $error("kkp_sbuf_llrcap: column spill meets a group of another column");

endmodule

bind kkp_sbuf_llrcap kkp_sbuf_llrcap_chk #(
    .SQ_PW(SQ_PW)
) u_kkp_sbuf_llrcap_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .late_sof(late_sof),
    .sof_now (sof_now),
    .sel_ok  (sel_ok),
    .sq_push (sq_push),
    .sq_wp   (sq_wp),
    .sq_rp   (sq_rp),
    .sp_vld  (sp_vld),
    .s3_vld  (s3_vld),
    .sp_slot (sp_slot),
    .s3_slot (s3_slot),
    .sp_col  (sp_col),
    .s3_col  (s3_col)
);
