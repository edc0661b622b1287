// ============================================================================
// kkp_sdet_engine_chk.sv : engine schedule and output deadline assertions
// ============================================================================

module kkp_sdet_engine_chk #(
    parameter int LANES = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       disp_vld,
    input logic       pend_vld,
    input logic       can_load,
    input logic       llr_we,
    input logic [6:0] llr_addr,
    input logic       rd_en,
    input logic [1:0] rd_gen,
    input logic [4:0] rd_off
);

  // One flag per output buffer entry, set by the forward recursion and
  // cleared when the output stage takes it
  logic [127:0] written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      logic [127:0] next;
      next = written;
      if (rd_en) begin
        for (int l = 0; l < LANES; l++) next[{rd_gen, 5'(rd_off+l)}] = 1'b0;
      end
      if (llr_we) begin
        if (llr_addr[4:0] == 5'd0) next[{llr_addr[6:5], 5'd0}+:32] = '0;
        next[llr_addr] = 1'b1;
      end
      written <= next;
    end
  end

  function automatic logic group_ready(logic [127:0] flags, logic [1:0] gen, logic [4:0] off);
    group_ready = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (!flags[{gen, 5'(off+l)}]) group_ready = 1'b0;
    end
  endfunction

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) disp_vld && pend_vld |-> can_load)
  else $error("kkp_sdet_engine: window dispatched with the queue full");

  a_llr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> group_ready(
      written, rd_gen, rd_off
  ))
  else $error("kkp_sdet_engine: LLR group read before the engine wrote it");

endmodule

bind kkp_sdet_engine kkp_sdet_engine_chk #(
    .LANES(LANES)
) u_kkp_sdet_engine_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .disp_vld(disp_vld),
    .pend_vld(pend_vld),
    .can_load(can_load),
    .llr_we  (llr_we),
    .llr_addr(llr_addr),
    .rd_en   (rd_en),
    .rd_gen  (rd_gen),
    .rd_off  (rd_off)
);
