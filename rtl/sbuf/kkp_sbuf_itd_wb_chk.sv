// ============================================================================
// kkp_sbuf_itd_wb_chk.sv : channel LLR write-back assertions
// ============================================================================

module kkp_sbuf_itd_wb_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tag_push,
    input logic [2:0] tag_wp,
    input logic [2:0] tag_rp,
    input logic       it_sd_vld,
    input logic       it_sd_sof,
    input logic       pend_load,
    input logic       pend_free,
    input logic       load_leave,
    input logic       closes,
    input logic       pass_start,
    input logic       active
);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> 3'(tag_wp - tag_rp) < 3'd4)
  else $error("kkp_sbuf_itd_wb: fragment tag queue overflow");

  a_tag_match :
  assert property (@(posedge clk) disable iff (!rst_n) it_sd_vld && it_sd_sof |-> tag_wp != tag_rp)
  else $error("kkp_sbuf_itd_wb: LLR fragment with no fragment started");

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_load |-> pend_free)
  else $error("kkp_sbuf_itd_wb: column write buffer overflow");

  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_leave && closes))
  else $error("kkp_sbuf_itd_wb: two columns finished by one group");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !active)
  else $error("kkp_sbuf_itd_wb: pass start while a pass is written back");

endmodule

bind kkp_sbuf_itd_wb kkp_sbuf_itd_wb_chk u_kkp_sbuf_itd_wb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tag_push  (tag_push),
    .tag_wp    (tag_wp),
    .tag_rp    (tag_rp),
    .it_sd_vld (it_sd_vld),
    .it_sd_sof (it_sd_sof),
    .pend_load (pend_load),
    .pend_free (pend_free),
    .load_leave(load_leave),
    .closes    (closes),
    .pass_start(pass_start),
    .active    (active)
);
