// ============================================================================
// kkp_sbuf_stage_chk.sv : staging region port assertions
// ============================================================================

module kkp_sbuf_stage_chk #(
    parameter int COLS = 96
) (
    input logic       clk,
    input logic       rst_n,
    input logic       sg_clr,
    input logic       sg_wr,
    input logic [6:0] sg_wr_col,
    input logic       sg_rd,
    input logic [6:0] sg_rd_col
);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sg_clr, sg_wr, sg_rd}))
  else $error("kkp_sbuf_stage: unknown control input");

  a_write_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(sg_wr && sg_rd))
  else $error("kkp_sbuf_stage: capture write during a sweep read");

  a_write_col :
  assert property (@(posedge clk) disable iff (!rst_n) sg_wr |-> sg_wr_col < COLS)
  else $error("kkp_sbuf_stage: write column beyond the region");

  a_read_col :
  assert property (@(posedge clk) disable iff (!rst_n) sg_rd |-> sg_rd_col < COLS)
  else $error("kkp_sbuf_stage: read column beyond the region");

endmodule

bind kkp_sbuf_stage kkp_sbuf_stage_chk #(
    .COLS(COLS)
) u_kkp_sbuf_stage_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .sg_clr   (sg_clr),
    .sg_wr    (sg_wr),
    .sg_wr_col(sg_wr_col),
    .sg_rd    (sg_rd),
    .sg_rd_col(sg_rd_col)
);
