// ============================================================================
// kkp_smd_chk.sv : sync-mark detector outcome assertions
// ============================================================================

module kkp_smd_chk #(
    parameter int LANES = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       pk_vld,
    input logic [3:0] pk_cnt,
    input logic       pk_sof,
    input logic       pk_eof,
    input logic       sm_pre,
    input logic       sm_track,
    input logic       sm_align,
    input logic       sm_fail
);

  // ---------------------------------------------------------------------------
  // Packed stream contract
  // ---------------------------------------------------------------------------
  logic frag_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frag_open <= 1'b0;
    else if (pk_vld && pk_eof) frag_open <= 1'b0;
    else if (pk_vld && pk_sof) frag_open <= 1'b1;
  end

  a_pk_cnt_max :
  assert property (@(posedge clk) disable iff (!rst_n) pk_vld |-> pk_cnt <= 4'(LANES))
  else $error("kkp_smd: pk_cnt above LANES");

  a_pk_full :
  assert property (@(posedge clk) disable iff (!rst_n) pk_vld && !pk_eof |-> pk_cnt == 4'(LANES))
  else $error("kkp_smd: short group before the fragment end");

  a_pk_sof_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pk_vld && pk_sof |-> !frag_open)
  else $error("kkp_smd: fragment start before the previous fragment ended");

  // ---------------------------------------------------------------------------
  // One outcome and one track per fragment
  // ---------------------------------------------------------------------------
  // Events of a group appear two cycles after it, so the fragment start is
  // delayed to line up with them.
  logic sof_d1, sof_d2;
  logic outcome_due, track_due;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_d1      <= 1'b0;
      sof_d2      <= 1'b0;
      outcome_due <= 1'b0;
      track_due   <= 1'b0;
    end else begin
      sof_d1 <= pk_vld & pk_sof;
      sof_d2 <= sof_d1;
      outcome_due <= (outcome_due | sof_d2) & ~(sm_align | sm_fail);
      track_due <= (track_due | sof_d2) & ~sm_track;
    end
  end

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(sm_align && sm_fail))
  else $error("kkp_smd: alignment and failure together");

  a_outcome_once :
  assert property (@(posedge clk) disable iff (!rst_n) sm_align || sm_fail |-> outcome_due || sof_d2)
  else $error("kkp_smd: second outcome for a fragment");

  a_outcome_given :
  assert property (@(posedge clk) disable iff (!rst_n) sof_d2 |-> !outcome_due)
  else $error("kkp_smd: fragment ended without an outcome");

  a_track_once :
  assert property (@(posedge clk) disable iff (!rst_n) sm_track |-> track_due || sof_d2)
  else $error("kkp_smd: second track for a fragment");

  a_track_given :
  assert property (@(posedge clk) disable iff (!rst_n) sof_d2 |-> !track_due)
  else $error("kkp_smd: fragment ended without a track");

  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !sm_pre && !sm_track && !sm_align && !sm_fail)
  else $error("kkp_smd: event in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sm_pre, sm_track, sm_align, sm_fail}
  ))
  else $error("kkp_smd: unknown event output");

endmodule

bind kkp_smd kkp_smd_chk #(
    .LANES(LANES)
) u_kkp_smd_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .pk_vld  (pk_vld),
    .pk_cnt  (pk_cnt),
    .pk_sof  (pk_sof),
    .pk_eof  (pk_eof),
    .sm_pre  (sm_pre),
    .sm_track(sm_track),
    .sm_align(sm_align),
    .sm_fail (sm_fail)
);
