// ============================================================================
// kkp_eq_chk.sv : equalizer stream and alignment assertions
// ============================================================================

module kkp_eq_chk #(
    parameter int READERS    = 2,
    parameter int LANES      = 8,
    parameter int FIR_STAGES = 2,
    parameter int CMD_DEPTH  = 22
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [                    3:0] bd_cnt,
    input logic                           bd_sof,
    input logic                           bd_sof_cmd,
    input logic                           bd_eof,
    input logic [                    3:0] ld_cnt,
    input logic                           ld_sof,
    input logic                           ld_eof,
    input logic [                    3:0] eq_cnt,
    input logic                           eq_sof,
    input logic                           eq_sof_cmd,
    input logic                           eq_eof,
    input logic [                   23:0] eq_tgt,
    input logic                           eq_mse_vld,
    input logic                           cmd_push,
    input logic                           cmd_drop,
    input logic                           cmd_head_vld,
    input logic [$clog2(CMD_DEPTH+1)-1:0] cmd_count
);

  // cycles since reset, saturating, for the fixed-latency checks
  int unsigned up_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_cycles <= 0;
    else if (up_cycles < 8) up_cycles <= up_cycles + 1;
  end

  // ---------------------------------------------------------------------------
  // Baud stream contract
  // ---------------------------------------------------------------------------
  a_bd_cnt_max :
  assert property (@(posedge clk) disable iff (!rst_n) bd_cnt <= 4'(LANES))
  else $error("kkp_eq: bd_cnt above LANES");

  a_bd_sof_baud :
  assert property (@(posedge clk) disable iff (!rst_n) bd_sof |-> bd_cnt != 4'd0)
  else $error("kkp_eq: bd_sof without a baud");

  a_bd_eof_baud :
  assert property (@(posedge clk) disable iff (!rst_n) bd_eof |-> bd_cnt != 4'd0)
  else $error("kkp_eq: bd_eof without a baud");

  a_bd_sof_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) bd_sof_cmd |-> bd_sof)
  else $error("kkp_eq: bd_sof_cmd without bd_sof");

  // ---------------------------------------------------------------------------
  // Fixed latencies
  // ---------------------------------------------------------------------------
  localparam int LAG = FIR_STAGES + 3;

  a_eq_latency :
  assert property (@(posedge clk) disable iff (!rst_n) up_cycles >= FIR_STAGES |-> eq_cnt == $past(
      bd_cnt, FIR_STAGES
  ) && eq_sof == $past(
      bd_sof, FIR_STAGES
  ) && eq_sof_cmd == $past(
      bd_sof_cmd, FIR_STAGES
  ) && eq_eof == $past(
      bd_eof, FIR_STAGES
  ))
  else $error("kkp_eq: equalized stream not FIR_STAGES cycles behind the baud stream");

  // The LMS takes its tap inputs LAG cycles back, so the decision stream
  // must follow the baud stream by exactly that.
  a_ld_alignment :
  assert property (@(posedge clk) disable iff (!rst_n) up_cycles >= LAG |-> ld_cnt == $past(
      bd_cnt, LAG
  ) && ld_sof == $past(
      bd_sof, LAG
  ) && ld_eof == $past(
      bd_eof, LAG
  ))
  else $error("kkp_eq: decision stream not LAG cycles behind the baud stream");

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_tgt_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(eq_tgt) |-> eq_sof)
  else $error("kkp_eq: eq_tgt changed outside a fragment start");

  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> eq_cnt == 4'd0 && !eq_sof && !eq_eof && !eq_mse_vld)
  else $error("kkp_eq: output active in reset");

  // ---------------------------------------------------------------------------
  // Command entry queue
  // ---------------------------------------------------------------------------
  a_cmd_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_count <= CMD_DEPTH)
  else $error("kkp_eq: command queue count above its depth");

  a_cmd_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> !cmd_drop)
  else $error("kkp_eq: command entry dropped by a full queue");

  a_cmd_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) bd_sof && bd_sof_cmd |-> cmd_head_vld)
  else $error("kkp_eq: command load with no entry at the head");

  // An entry waits in the FIFO only behind the head
  a_cmd_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_count != 0 |-> cmd_head_vld || $past(
      cmd_head_vld
  ))
  else $error("kkp_eq: command queue head empty with entries behind it");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {eq_cnt, eq_sof, eq_sof_cmd, eq_eof, eq_tgt, eq_mse_vld}
  ))
  else $error("kkp_eq: unknown control output");

endmodule

bind kkp_eq kkp_eq_chk #(
    .READERS   (READERS),
    .LANES     (LANES),
    .FIR_STAGES(FIR_STAGES),
    .CMD_DEPTH (CMD_DEPTH)
) u_kkp_eq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bd_cnt      (bd_cnt),
    .bd_sof      (bd_sof),
    .bd_sof_cmd  (bd_sof_cmd),
    .bd_eof      (bd_eof),
    .ld_cnt      (ld_cnt),
    .ld_sof      (ld_sof),
    .ld_eof      (ld_eof),
    .eq_cnt      (eq_cnt),
    .eq_sof      (eq_sof),
    .eq_sof_cmd  (eq_sof_cmd),
    .eq_eof      (eq_eof),
    .eq_tgt      (eq_tgt),
    .eq_mse_vld  (eq_mse_vld),
    .cmd_push    (cmd_push),
    .cmd_drop    (cmd_drop),
    .cmd_head_vld(cmd_head_vld),
    .cmd_count   (cmd_count)
);
