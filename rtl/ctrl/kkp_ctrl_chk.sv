// ============================================================================
// kkp_ctrl_chk.sv : control unit port assertions
// ============================================================================

module kkp_ctrl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pclk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] prdata,
    input logic        s_cmd_tready,
    input logic        m_stat_tvalid,
    input logic        m_stat_tready,
    input logic [63:0] m_stat_tdata,
    input logic [ 7:0] m_stat_tuser,
    input logic        rd_gate,
    input logic        wr_gate,
    input logic        servo_gate,
    input logic        ctl_rd_gate,
    input logic        ctl_rd_cmd_first,
    input logic        ctl_wr_gate,
    input logic        ctl_wr_cmd_first,
    input logic        ctl_fd_vld,
    input logic        ctl_fd_rdy,
    input logic [79:0] ctl_fd_data,
    input logic        ctl_wd_vld,
    input logic        ctl_wd_rdy,
    input logic [63:0] ctl_wd_data,
    input logic        sb_stat_vld,
    input logic        sb_stat_rdy,
    input logic [63:0] sb_stat_data,
    input logic        wr_stat_vld,
    input logic        wr_stat_rdy,
    input logic [63:0] wr_stat_data,
    input logic        ctl_sv_gate,
    input logic        ctl_sv_cmd_vld,
    input logic        ctl_sv_cmd_rdy,
    input logic [15:0] ctl_sv_cmd_wedge,
    input logic        av_clr,
    input logic        irq
);

  // ---------------------------------------------------------------------------
  // Closed in reset
  // ---------------------------------------------------------------------------
  // Reset held over a clock edge, so that a random start state has met it
  logic reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // Reset held over a clock edge, so that a random start state has met it
  logic preset_held = 1'b0;
  always @(posedge pclk) preset_held <= !presetn;

  a_reset_closed :
  assert property (@(posedge clk) !rst_n && reset_held |-> !s_cmd_tready && !m_stat_tvalid && !ctl_fd_vld &&
                   !ctl_wd_vld && !sb_stat_rdy && !wr_stat_rdy && !ctl_sv_cmd_vld && !av_clr)
  else $error("kkp_ctrl: port open while clk is in reset");

  a_apb_reset_closed :
  assert property (@(posedge pclk) !presetn && preset_held |-> !pready)
  else $error("kkp_ctrl: pready while pclk is in reset");

  // ---------------------------------------------------------------------------
  // Handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_stat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_stat_tvalid && !m_stat_tready |=> m_stat_tvalid && $stable(
      m_stat_tdata
  ) && $stable(
      m_stat_tuser
  ))
  else $error("kkp_ctrl: m_stat changed before it was taken");

  a_fd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_fd_vld && !ctl_fd_rdy |=> ctl_fd_vld && $stable(
      ctl_fd_data
  ))
  else $error("kkp_ctrl: read descriptor changed before it was taken");

  a_wd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_wd_vld && !ctl_wd_rdy |=> ctl_wd_vld && $stable(
      ctl_wd_data
  ))
  else $error("kkp_ctrl: write descriptor changed before it was taken");

  a_sv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_sv_cmd_vld && !ctl_sv_cmd_rdy |=> ctl_sv_cmd_vld && $stable(
      ctl_sv_cmd_wedge
  ))
  else $error("kkp_ctrl: servo command changed before it was taken");

  a_apb_ready_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable)
  else $error("kkp_ctrl: pready outside an access phase");

  // ---------------------------------------------------------------------------
  // Access in flight at a clk reset
  // ---------------------------------------------------------------------------
  // Counted from the setup edge to the edge at which pready rises
  int unsigned clk_resets = 0;
  int unsigned setup_resets = 0;
  logic        setup_in_reset = 1'b0;

  always @(negedge rst_n) clk_resets <= clk_resets + 1;

  always @(posedge pclk) begin
    if (psel && !penable) begin
      setup_resets   <= $sampled(clk_resets);
      setup_in_reset <= !$sampled(rst_n);
    end
  end

  a_apb_cut_error :
  assert property (@(posedge pclk) disable iff (!presetn)
      psel && penable && pready && (setup_in_reset || $past(clk_resets) != setup_resets)
      |-> pslverr && prdata == 32'd0)
  else $error("kkp_ctrl: access in flight at a clk reset completed without pslverr");

  a_apb_err_zero :
  assert property (@(posedge pclk) disable iff (!presetn) pready && pslverr |-> prdata == 32'd0)
  else $error("kkp_ctrl: pslverr with read data");

  a_apb_ready_pulse :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready)
  else $error("kkp_ctrl: pready longer than one cycle");

  // ---------------------------------------------------------------------------
  // Statuses keep their kind
  // ---------------------------------------------------------------------------
  a_read_status_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_stat_vld && sb_stat_rdy |-> sb_stat_data[63:60] == 4'h1)
  else $error("kkp_ctrl: read status of another kind");

  a_write_status_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stat_vld && wr_stat_rdy |-> wr_stat_data[63:60] == 4'h2)
  else $error("kkp_ctrl: write status of another kind");

  a_write_status_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_stat_tvalid && m_stat_tdata[63:60] == 4'h2 |-> m_stat_tuser == 8'd0)
  else $error("kkp_ctrl: write status with a user field");

  // ---------------------------------------------------------------------------
  // Write events and the store clear
  // ---------------------------------------------------------------------------
  a_wevent_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_fd_vld && ctl_fd_data[58] |-> ctl_fd_data[63:59] == 5'd0 && ctl_fd_data[57:32] == 26'd0)
  else $error("kkp_ctrl: write event with fields other than its LBA");

  a_avg_clr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) av_clr |=> !av_clr)
  else $error("kkp_ctrl: store clear longer than one cycle");

  // ---------------------------------------------------------------------------
  // Gates
  // ---------------------------------------------------------------------------
  a_one_gate :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_rd_gate && ctl_wr_gate))
  else $error("kkp_ctrl: read and write gates together");

  a_rd_gate_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_rd_gate |-> $past(rd_gate))
  else $error("kkp_ctrl: ctl_rd_gate without rd_gate");

  a_wr_gate_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_wr_gate |-> $past(wr_gate))
  else $error("kkp_ctrl: ctl_wr_gate without wr_gate");

  a_sv_gate_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sv_gate |-> $past(servo_gate))
  else $error("kkp_ctrl: ctl_sv_gate without servo_gate");

  a_rd_first_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_rd_cmd_first |-> ctl_rd_gate)
  else $error("kkp_ctrl: ctl_rd_cmd_first outside a fragment");

  a_wr_first_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_wr_cmd_first |-> ctl_wr_gate)
  else $error("kkp_ctrl: ctl_wr_cmd_first outside a fragment");

  a_rd_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ctl_rd_gate) |-> ctl_fd_vld)
  else $error("kkp_ctrl: read fragment without a descriptor");

  a_wr_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ctl_wr_gate) |-> ctl_wd_vld)
  else $error("kkp_ctrl: write fragment without a descriptor");

  a_sv_command :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ctl_sv_gate) |-> ctl_sv_cmd_vld)
  else $error("kkp_ctrl: servo gate without its command");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("kkp_ctrl: unknown interrupt");

endmodule

bind kkp_ctrl kkp_ctrl_chk u_kkp_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pclk            (pclk),
    .presetn         (presetn),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .prdata          (prdata),
    .s_cmd_tready    (s_cmd_tready),
    .m_stat_tvalid   (m_stat_tvalid),
    .m_stat_tready   (m_stat_tready),
    .m_stat_tdata    (m_stat_tdata),
    .m_stat_tuser    (m_stat_tuser),
    .rd_gate         (rd_gate),
    .wr_gate         (wr_gate),
    .servo_gate      (servo_gate),
    .ctl_rd_gate     (ctl_rd_gate),
    .ctl_rd_cmd_first(ctl_rd_cmd_first),
    .ctl_wr_gate     (ctl_wr_gate),
    .ctl_wr_cmd_first(ctl_wr_cmd_first),
    .ctl_fd_vld      (ctl_fd_vld),
    .ctl_fd_rdy      (ctl_fd_rdy),
    .ctl_fd_data     (ctl_fd_data),
    .ctl_wd_vld      (ctl_wd_vld),
    .ctl_wd_rdy      (ctl_wd_rdy),
    .ctl_wd_data     (ctl_wd_data),
    .sb_stat_vld     (sb_stat_vld),
    .sb_stat_rdy     (sb_stat_rdy),
    .sb_stat_data    (sb_stat_data),
    .wr_stat_vld     (wr_stat_vld),
    .wr_stat_rdy     (wr_stat_rdy),
    .wr_stat_data    (wr_stat_data),
    .ctl_sv_gate     (ctl_sv_gate),
    .ctl_sv_cmd_vld  (ctl_sv_cmd_vld),
    .ctl_sv_cmd_rdy  (ctl_sv_cmd_rdy),
    .ctl_sv_cmd_wedge(ctl_sv_cmd_wedge),
    .av_clr          (av_clr),
    .irq             (irq)
);
