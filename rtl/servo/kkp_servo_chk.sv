// ============================================================================
// kkp_servo_chk.sv : servo demodulator handshake and result assertions
// ============================================================================

module kkp_servo_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_sv_cmd_vld,
    input logic        ctl_sv_cmd_rdy,
    input logic [15:0] ctl_sv_cmd_wedge,
    input logic        take_rro,
    input logic        m_servo_tvalid,
    input logic        m_servo_tready,
    input logic [63:0] m_servo_tdata,
    input logic        m_servo_tlast,
    input logic [ 1:0] state_q,
    input logic        inject,
    input logic        rro_vld,
    input logic        rro_open,
    input logic        queue_vld,
    input logic        queue_rdy,
    input logic        pes_vld,
    input logic        hold_rdy,
    input logic [ 1:0] due_q,
    input logic [ 1:0] wedges_q
);

  localparam int TYPE_BIT = 7;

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
  ) && $stable(
      m_servo_tlast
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
      {m_servo_tlast, m_servo_tdata}
  )))
  else $error("kkp_servo: unknown output");

  // ---------------------------------------------------------------------------
  // Words of each command, in command order
  // ---------------------------------------------------------------------------
  // Each command taken is kept with its wedge number and latched enable. Its
  // PES word comes first, then its RRO word when the enable was set, and the
  // last of them carries tlast.
  logic [16:0] cmd_q    [4];
  logic [ 1:0] rd_q;
  logic [ 1:0] wr_q;
  logic [ 2:0] count_q;
  logic        second_q;
  logic [16:0] head;
  logic        pop;
  logic        take;
  logic        pop_cmd;

  assign pop     = m_servo_tvalid && m_servo_tready;
  assign take    = ctl_sv_cmd_vld && ctl_sv_cmd_rdy;
  assign head    = cmd_q[rd_q];
  assign pop_cmd = pop && (count_q != 3'd0) && (second_q || !head[16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q     <= 2'd0;
      wr_q     <= 2'd0;
      count_q  <= 3'd0;
      second_q <= 1'b0;
    end else begin
      if (pop && count_q != 3'd0) second_q <= !pop_cmd;
      if (pop_cmd) rd_q <= rd_q + 2'd1;
      if (take) begin
        cmd_q[wr_q] <= {take_rro, ctl_sv_cmd_wedge};
        wr_q        <= wr_q + 2'd1;
      end
      count_q <= count_q + 3'(take) - 3'(pop_cmd);
    end
  end

  a_no_extra_word :
  assert property (@(posedge clk) disable iff (!rst_n) m_servo_tvalid |-> count_q != 3'd0)
  else $error("kkp_servo: result word with no command");

  a_word_wedge :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_servo_tvalid && count_q != 3'd0 |-> m_servo_tdata[63:48] == head[15:0])
  else $error("kkp_servo: result word out of command order");

  a_word_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_servo_tvalid && count_q != 3'd0 |-> m_servo_tdata[TYPE_BIT] == second_q)
  else $error("kkp_servo: PES or RRO word missing or repeated for a wedge");

  a_word_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_servo_tvalid && count_q != 3'd0 |-> m_servo_tlast == (second_q || !head[16]))
  else $error("kkp_servo: tlast does not close the wedge's words");

  a_commands_max :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 3'd2)
  else $error("kkp_servo: more than two wedges with words held");

  // ---------------------------------------------------------------------------
  // Wedge control
  // ---------------------------------------------------------------------------
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sv_cmd_vld && ctl_sv_cmd_rdy |-> state_q == 2'd0)
  else $error("kkp_servo: command taken during a wedge");

  a_inject_busy :
  assert property (@(posedge clk) disable iff (!rst_n) inject |-> state_q != 2'd0)
  else $error("kkp_servo: result formed with no wedge");

  a_rro_open_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rro_open |-> state_q != 2'd0)
  else $error("kkp_servo: RRO field open with no wedge");

  // ---------------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------------
  // Words held or reserved: one per command, two with the RRO fields enabled
  logic [3:0] words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) words_q <= 4'd0;
    else
      words_q <= words_q + ((ctl_sv_cmd_vld && ctl_sv_cmd_rdy) ? (take_rro ? 4'd2 : 4'd1) : 4'd0)
          - 4'(pop);
  end

  a_words_max :
  assert property (@(posedge clk) disable iff (!rst_n) words_q <= 4'd4)
  else $error("kkp_servo: more than four words held or reserved");

  a_wedges_max :
  assert property (@(posedge clk) disable iff (!rst_n) wedges_q <= 2'd2)
  else $error("kkp_servo: wedge count above two");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_vld |-> queue_rdy)
  else $error("kkp_servo: result word written to a full queue");

  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) rro_vld |-> hold_rdy)
  else $error("kkp_servo: RRO word with no room to wait for its PES word");

  a_pes_after_rro :
  assert property (@(posedge clk) disable iff (!rst_n) pes_vld |-> due_q == 2'd0)
  else $error("kkp_servo: PES word ahead of the previous wedge's RRO word");

endmodule

bind kkp_servo kkp_servo_chk u_kkp_servo_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_sv_cmd_vld  (ctl_sv_cmd_vld),
    .ctl_sv_cmd_rdy  (ctl_sv_cmd_rdy),
    .ctl_sv_cmd_wedge(ctl_sv_cmd_wedge),
    .take_rro        (take_rro),
    .m_servo_tvalid  (m_servo_tvalid),
    .m_servo_tready  (m_servo_tready),
    .m_servo_tdata   (m_servo_tdata),
    .m_servo_tlast   (m_servo_tlast),
    .state_q         (state_q),
    .inject          (inject),
    .rro_vld         (rro_vld),
    .rro_open        (rro_open),
    .queue_vld       (u_outq.queue_vld),
    .queue_rdy       (u_outq.queue_rdy),
    .pes_vld         (pes_vld),
    .hold_rdy        (u_outq.hold_rdy),
    .due_q           (u_outq.due_q),
    .wedges_q        (u_outq.wedges_q)
);
