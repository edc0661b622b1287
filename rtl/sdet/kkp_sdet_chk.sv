// ============================================================================
// kkp_sdet_chk.sv : soft-detector stream condition assertions
// ============================================================================

module kkp_sdet_chk #(
    parameter int LANES = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        pk_vld,
    input logic [ 3:0] pk_cnt,
    input logic        pk_sof,
    input logic        pk_eof,
    input logic        in_act,
    input logic [15:0] in_pos,
    input logic        da_vld,
    input logic        db_vld,
    input logic        sd_vld,
    input logic [ 3:0] sd_cnt,
    input logic        sd_sof,
    input logic        sd_eof
);

  int unsigned idle_run;
  int unsigned since_eof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run  <= 0;
      since_eof <= 1000;
    end else begin
      idle_run  <= (pk_vld || !in_act) ? 0 : idle_run + 1;
      since_eof <= (pk_vld && pk_eof) ? 1 : ((since_eof < 1000) ? since_eof + 1 : since_eof);
    end
  end

  // ---------------------------------------------------------------------------
  // Packed stream conditions
  // ---------------------------------------------------------------------------
  a_cnt_range :
  assert property (@(posedge clk) disable iff (!rst_n) pk_vld |-> pk_cnt >= 1 && pk_cnt <= LANES)
  else $error("kkp_sdet: group count out of range");

  a_partial_at_eof :
  assert property (@(posedge clk) disable iff (!rst_n) pk_vld && pk_cnt != LANES |-> pk_eof)
  else $error("kkp_sdet: partial group before the fragment end");

  a_inside_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) pk_vld |-> (in_act != pk_sof))
  else $error("kkp_sdet: group outside a fragment or fragment start inside one");

  a_group_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_act && !pk_vld |-> idle_run < 2)
  else $error("kkp_sdet: more than two idle cycles inside a fragment");

  a_gap_after_eof :
  assert property (@(posedge clk) disable iff (!rst_n) pk_vld && pk_sof |-> since_eof >= 4)
  else $error("kkp_sdet: fragment start within four cycles of the previous end");

  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pk_vld && !pk_sof |-> in_pos <= 16'hFFFF - LANES)
  else $error("kkp_sdet: fragment longer than the position counter");

  // ---------------------------------------------------------------------------
  // Fragment set
  // ---------------------------------------------------------------------------
  // The engines copy the latest set in the three cycles after a dispatch.
  a_set_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   da_vld || db_vld |-> !(pk_vld && pk_sof) [* 3])
  else $error("kkp_sdet: fragment start while a dispatched window copies its set");

  // ---------------------------------------------------------------------------
  // LLR stream
  // ---------------------------------------------------------------------------
  a_quiet_markers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !sd_vld |-> sd_cnt == 0 && !sd_sof && !sd_eof)
  else $error("kkp_sdet: markers without sd_vld");

endmodule

bind kkp_sdet kkp_sdet_chk #(
    .LANES(LANES)
) u_kkp_sdet_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .pk_vld(pk_vld),
    .pk_cnt(pk_cnt),
    .pk_sof(pk_sof),
    .pk_eof(pk_eof),
    .in_act(in_act),
    .in_pos(in_pos),
    .da_vld(da_vld),
    .db_vld(db_vld),
    .sd_vld(sd_vld),
    .sd_cnt(sd_cnt),
    .sd_sof(sd_sof),
    .sd_eof(sd_eof)
);
