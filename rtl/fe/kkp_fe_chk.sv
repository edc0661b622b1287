// ============================================================================
// kkp_fe_chk.sv : front-end marker and loop invariants
// ============================================================================

module kkp_fe_chk #(
    parameter int LANES = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       fe_sof,
    input logic       fe_eof,
    input logic       fe_sof_next,
    input logic       fe_raw_sof,
    input logic       fe_raw_gate,
    input logic [9:0] ta_remain,
    input logic [8:0] ta_span
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Markers
  // --------------------------------------------------------------------------
  a_sof_next :
  assert property (fe_sof_next |=> fe_sof);
  a_sof_prev :
  assert property (fe_sof |-> $past(fe_sof_next));
  a_raw_sof_gate :
  assert property (fe_raw_sof |-> fe_raw_gate);

  logic in_frag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frag <= 1'b0;
    else if (fe_sof && !fe_eof) in_frag <= 1'b1;
    else if (fe_eof) in_frag <= 1'b0;
  end

  a_sof_once :
  assert property (fe_sof |-> !in_frag);
  a_eof_inside :
  assert property (fe_eof |-> (in_frag || fe_sof));

  // --------------------------------------------------------------------------
  // Guard counter never runs past the widest span
  // --------------------------------------------------------------------------
  a_remain :
  assert property (ta_remain <= {1'b0, ta_span} + 10'd1);

endmodule

bind kkp_fe kkp_fe_chk #(
    .LANES(LANES)
) u_kkp_fe_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fe_sof     (fe_sof),
    .fe_eof     (fe_eof),
    .fe_sof_next(fe_sof_next),
    .fe_raw_sof (fe_raw_sof),
    .fe_raw_gate(fe_raw_gate),
    .ta_remain  (u_ta.remain),
    .ta_span    (ta_span)
);
