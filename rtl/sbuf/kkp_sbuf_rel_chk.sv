// ============================================================================
// kkp_sbuf_rel_chk.sv : release beat and column index assertions
// ============================================================================

module kkp_sbuf_rel_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] sub,
    input logic       rr_en,
    input logic [6:0] rr_col
);

  a_sub_range :
  assert property (@(posedge clk) disable iff (!rst_n) sub <= 3'd5)
  else $error("kkp_sbuf_rel: beat %0d of a column past its six", $sampled(sub));

  a_fetch_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) rr_en |-> rr_col <= 7'd85)
  else $error("kkp_sbuf_rel: column %0d fetched past the decoded region", $sampled(rr_col));

endmodule

bind kkp_sbuf_rel kkp_sbuf_rel_chk u_kkp_sbuf_rel_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .sub   (sub),
    .rr_en (rr_en),
    .rr_col(rr_col)
);
