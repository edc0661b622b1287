// ============================================================================
// kkp_sbuf_col_chk.sv : LLR column port assertions
// ============================================================================

module kkp_sbuf_col_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dec_busy,
    input logic [1:0] dj_slot,
    input logic [1:0] it_slot,
    input logic       ir_take,
    input logic [6:0] ir_col,
    input logic [6:0] ext_mark,
    input logic       dlr_pend,
    input logic [6:0] dlr_col,
    input logic       irr_pend,
    input logic [6:0] irr_col,
    input logic       dl_take,
    input logic       dl_own,
    input logic       ld_rd,
    input logic       dlr_comb,
    input logic [2:0] dlr_shift
);

  a_prior_after_extrinsic :
  assert property (@(posedge clk) disable iff (!rst_n)
      ir_take && dec_busy && dj_slot == it_slot |-> ir_col < ext_mark)
  else $error("kkp_sbuf_col: prior column read before the decoder wrote its extrinsics");

  a_col_flag_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dlr_pend |-> dlr_col < 96) and (irr_pend |-> irr_col < 96))
  else $error("kkp_sbuf_col: column read past the LLR region");

  a_store_read_load :
  assert property (@(posedge clk) disable iff (!rst_n) ld_rd |-> dl_take && !dl_own)
  else $error("kkp_sbuf_col: store read outside a load of the pass");

  a_combine_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) dlr_pend && dlr_comb |-> $past(
      ld_rd
  ) && dlr_shift != 3'd0)
  else $error("kkp_sbuf_col: combination without a store read in the grant cycle");

endmodule

bind kkp_sbuf_col kkp_sbuf_col_chk u_kkp_sbuf_col_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .dec_busy (dec_busy),
    .dj_slot  (dj_slot),
    .it_slot  (it_slot),
    .ir_take  (ir_take),
    .ir_col   (ir_col),
    .ext_mark (ext_mark),
    .dlr_pend (dlr_pend),
    .dlr_col  (dlr_col),
    .irr_pend (irr_pend),
    .irr_col  (irr_col),
    .dl_take  (dl_take),
    .dl_own   (dl_own),
    .ld_rd    (ld_rd),
    .dlr_comb (dlr_comb),
    .dlr_shift(dlr_shift)
);
