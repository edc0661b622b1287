// ============================================================================
// kkp_ldpc_core_chk.sv : decoder pipeline hazard and port assertions
// ============================================================================

module kkp_ldpc_core_chk #(
    parameter int COLS  = 96,
    parameter int COL_W = 7,
    parameter int DEPTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             dc_kill,
    input logic             dc_dec_start,
    input logic             halt,
    input logic             rd_vld_s0,
    input logic             rd_swp_s0,
    input logic [COL_W-1:0] rd_col_s0,
    input logic             dc_out_ren_s0,
    input logic             wr_vld_w2,
    input logic [COL_W-1:0] wr_col_w2,
    input logic             dc_ld_wen,
    input logic [      1:0] wr_pend,
    input logic             fifo_push,
    input logic             fifo_pop
);

  // ===========================================================================
  // Pending APP writes
  // ===========================================================================
  logic [COLS-1:0] pending;
  logic [COLS-1:0] pending_next;
  int              fifo_count;

  always_comb begin
    pending_next = pending;
    if (wr_vld_w2) pending_next[wr_col_w2] = 1'b0;
    if (rd_vld_s0 && !rd_swp_s0) pending_next[rd_col_s0] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending    <= '0;
      fifo_count <= 0;
    end else if (dc_kill || halt || dc_dec_start) begin
      pending    <= '0;
      fifo_count <= 0;
    end else begin
      pending    <= pending_next;
      fifo_count <= fifo_count + int'(fifo_push) - int'(fifo_pop);
    end
  end

  // A read of a column whose write-back is still owed would see a stale APP
  a_no_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_vld_s0 && !rd_swp_s0 |-> !pending[rd_col_s0])
  else $error("kkp_ldpc: column %0d read with its write pending", rd_col_s0);

  a_write_was_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_vld_w2 |-> pending[wr_col_w2])
  else $error("kkp_ldpc: column %0d written without a read", wr_col_w2);

  a_sweep_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_vld_s0 && rd_swp_s0 |-> !wr_vld_w2)
  else $error("kkp_ldpc: APP write during the syndrome sweep");

  // ===========================================================================
  // Ports and queues
  // ===========================================================================
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(dc_ld_wen && wr_vld_w2))
  else $error("kkp_ldpc: load and write-back share the APP write port");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_vld_s0 && dc_out_ren_s0))
  else $error("kkp_ldpc: decode and write-out share the APP read port");

  a_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pend <= 2'd2)
  else $error("kkp_ldpc: more than two layers wait for write-back");

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count >= 0 && fifo_count <= DEPTH && !(fifo_pop && fifo_count == 0))
  else $error("kkp_ldpc: variable FIFO count %0d out of range", fifo_count);

endmodule

bind kkp_ldpc_core kkp_ldpc_core_chk #(
    .COLS (KKP_COLS),
    .COL_W(COL_W),
    .DEPTH(KKP_LDPC_FIFO_DEPTH)
) u_kkp_ldpc_core_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dc_kill      (dc_kill),
    .dc_dec_start (dc_dec_start),
    .halt         (halt),
    .rd_vld_s0    (rd_vld_s0),
    .rd_swp_s0    (rd_swp_s0),
    .rd_col_s0    (rd_col_s0),
    .dc_out_ren_s0(dc_out_ren_s0),
    .wr_vld_w2    (wr_vld_w2),
    .wr_col_w2    (wr_col_w2),
    .dc_ld_wen    (dc_ld_wen),
    .wr_pend      (wr_pend),
    .fifo_push    (rd_vld_s4 && !rd_swp_s4),
    .fifo_pop     (wr_issue)
);
