// ============================================================================
// kkp_servo_chk.sv : servo demodulator handshake and result assertions
// ============================================================================

module kkp_servo_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_sv_cmd_vld,
    input logic        ctl_sv_cmd_rdy,
    input logic [15:0] ctl_sv_cmd_wedge,
    input logic        m_servo_tvalid,
    input logic        m_servo_tready,
    input logic [63:0] m_servo_tdata,
    input logic [ 1:0] state_q,
    input logic [ 1:0] out_cnt_q,
    input logic        inject,
    input logic        word_vld,
    input logic        queue_rdy
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_sv_cmd_vld && !ctl_sv_cmd_rdy |=> ctl_sv_cmd_vld && $stable(
      ctl_sv_cmd_wedge
  ))
  else $error("kkp_servo: servo command dropped or changed before it was taken");

  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_servo_tvalid && !m_servo_tready |=> m_servo_tvalid && $stable(
      m_servo_tdata
  ))
  else $error("kkp_servo: result word dropped or changed under backpressure");

  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !ctl_sv_cmd_rdy && !m_servo_tvalid)
  else $error("kkp_servo: port active in reset");

  a_rdy_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !ctl_sv_cmd_rdy)
  else $error("kkp_servo: command ready in the first cycle after reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ctl_sv_cmd_rdy, m_servo_tvalid}
  ) && (!m_servo_tvalid || !$isunknown(
      m_servo_tdata
  )))
  else $error("kkp_servo: unknown output");

  // ---------------------------------------------------------------------------
  // One result per command
  // ---------------------------------------------------------------------------
  logic [2:0] pending;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= 3'd0;
    else
      pending <= pending + 3'(ctl_sv_cmd_vld && ctl_sv_cmd_rdy) - 3'(m_servo_tvalid && m_servo_tready);
  end

  a_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 3'd3)
  else $error("kkp_servo: more than three commands without a result");

  a_no_extra_word :
  assert property (@(posedge clk) disable iff (!rst_n) m_servo_tvalid |-> pending != 3'd0)
  else $error("kkp_servo: result word with no command");

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sv_cmd_vld && ctl_sv_cmd_rdy |-> state_q == 2'd0)
  else $error("kkp_servo: command taken during a wedge");

  a_inject_busy :
  assert property (@(posedge clk) disable iff (!rst_n) inject |-> state_q != 2'd0)
  else $error("kkp_servo: result formed with no wedge");

  // ---------------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------------
  a_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n) out_cnt_q <= 2'd2)
  else $error("kkp_servo: more than two results held");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_vld |-> queue_rdy)
  else $error("kkp_servo: result word with a full queue");

endmodule

bind kkp_servo kkp_servo_chk u_kkp_servo_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_sv_cmd_vld  (ctl_sv_cmd_vld),
    .ctl_sv_cmd_rdy  (ctl_sv_cmd_rdy),
    .ctl_sv_cmd_wedge(ctl_sv_cmd_wedge),
    .m_servo_tvalid  (m_servo_tvalid),
    .m_servo_tready  (m_servo_tready),
    .m_servo_tdata   (m_servo_tdata),
    .state_q         (state_q),
    .out_cnt_q       (out_cnt_q),
    .inject          (inject),
    .word_vld        (word_vld),
    .queue_rdy       (queue_rdy)
);
