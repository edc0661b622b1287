// ============================================================================
// kkp_sbuf_smpcap_chk.sv : sample capture protocol assertions
// ============================================================================

module kkp_sbuf_smpcap_chk (
    input logic clk,
    input logic rst_n,
    input logic sof_now,
    input logic sel_ok
);

  a_pk_sof_has_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) sof_now |-> sel_ok)
  else $error("kkp_sbuf_smpcap: fragment start with no descriptor waiting");

endmodule

bind kkp_sbuf_smpcap kkp_sbuf_smpcap_chk u_kkp_sbuf_smpcap_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .sof_now(sof_now),
    .sel_ok (sel_ok)
);
