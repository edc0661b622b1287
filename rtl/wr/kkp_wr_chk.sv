// ============================================================================
// kkp_wr_chk.sv : write path handshake, buffer and order assertions
// ============================================================================

module kkp_wr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_wr_gate,
    input logic        ctl_wd_vld,
    input logic        ctl_wd_rdy,
    input logic [63:0] ctl_wd_data,
    input logic        wr_stat_vld,
    input logic        wr_stat_rdy,
    input logic [63:0] wr_stat_data,
    input logic        s_wdata_tvalid,
    input logic        s_wdata_tready,
    input logic [63:0] s_wdata_tdata,
    input logic        s_wdata_tlast,
    input logic        m_nrz_valid,
    input logic        m_nrz_ready,
    input logic [ 7:0] m_nrz_data,
    input logic [15:0] m_nrz_pcomp,
    input logic        wr_fault,
    input logic        wr_lba_push,
    input logic        wr_lba_room,
    input logic        wr_ram_wen,
    input logic        wr_ram_ren,
    input logic [11:0] wr_wptr,
    input logic [11:0] wr_rptr,
    input logic        wr_st_push,
    input logic        wr_st_room
);

  `include "kkp_defs.vh"
  // Only the column table of the generated code table is checked here
  /* verilator lint_off UNUSEDPARAM */
  `include "kkp_ldpc_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Failures counted for the testbench's verdict
  int unsigned chk_errors = 0;

  // ---------------------------------------------------------------------------
  // Code table shape the parity recursion relies on
  // ---------------------------------------------------------------------------
  function automatic logic [13:0] slot(int col, int k);
    return KKP_LDPC_COLTAB[(col*3+k)*KKP_LDPC_COL_SLOT_W+:KKP_LDPC_COL_SLOT_W];
  endfunction

  initial begin : table_shape
    logic [13:0] entry;
    logic        p0_ok;
    for (int col = 0; col < KKP_INFO_COLS; col++) begin
      for (int k = 0; k < 3; k++) begin
        entry = slot(col, k);
        a_info_slot :
        assert (entry[13] && entry[8:0] < 9'(KKP_Z) && entry[12:9] < 4'(KKP_ROWS))
        else begin
          chk_errors++;
          $error("kkp_wr: information column %0d slot %0d malformed", col, k);
        end
      end
    end
    p0_ok = (slot(86, 0) == {1'b1, 4'd0, 9'(KKP_LDPC_SHIFT_A)});
    p0_ok = p0_ok && (slot(86, 1) == {1'b1, 4'd5, 9'd0});
    p0_ok = p0_ok && (slot(86, 2) == {1'b1, 4'd9, 9'(KKP_LDPC_SHIFT_A)});
    a_p0_rows :
    assert (p0_ok)
    else begin
      chk_errors++;
      $error("kkp_wr: first parity column is not a, 0, a in rows 0, 5, 9");
    end
    for (int j = 1; j < 10; j++) begin
      a_dual_diagonal :
      assert (slot(86 + j, 0) == {1'b1, 4'(j - 1), 9'd0} && slot(86 + j, 1) == {1'b1, 4'(j), 9'd0})
      else begin
        chk_errors++;
        $error("kkp_wr: parity column %0d is not an identity pair", 86 + j);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_wd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_wd_vld && !ctl_wd_rdy |=> ctl_wd_vld && $stable(
      ctl_wd_data
  ))
  else begin
    chk_errors++;
    $error("kkp_wr: descriptor withdrawn or changed before it was taken");
  end

  a_wdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wdata_tvalid && !s_wdata_tready |=> s_wdata_tvalid && $stable(
      s_wdata_tdata
  ) && $stable(
      s_wdata_tlast
  ))
  else begin
    chk_errors++;
    $error("kkp_wr: write beat withdrawn or changed before it was taken");
  end

  a_stat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stat_vld && !wr_stat_rdy |=> wr_stat_vld && $stable(
      wr_stat_data
  ))
  else begin
    chk_errors++;
    $error("kkp_wr: status withdrawn or changed before it was taken");
  end

  a_nrz_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_nrz_valid && !m_nrz_ready && !wr_fault |=> m_nrz_valid && $stable(
      m_nrz_data
  ) && $stable(
      m_nrz_pcomp
  ))
  else begin
    chk_errors++;
    $error("kkp_wr: NRZ word withdrawn or changed without a write fault");
  end

  // ---------------------------------------------------------------------------
  // Fragment start
  // ---------------------------------------------------------------------------
  a_nrz_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ctl_wr_gate
  ) |-> !m_nrz_valid ##1 !m_nrz_valid)
  else begin
    chk_errors++;
    $error("kkp_wr: NRZ word valid before the third cycle of the write gate");
  end

  // ---------------------------------------------------------------------------
  // Sector length on the formatter side
  // ---------------------------------------------------------------------------
  logic [ 8:0] beat_q;
  logic [31:0] beat_sectors_q;
  logic [31:0] stat_sectors_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q         <= '0;
      beat_sectors_q <= '0;
      stat_sectors_q <= '0;
    end else begin
      if (s_wdata_tvalid && s_wdata_tready) begin
        beat_q <= beat_q + 9'd1;
        if (beat_q == 9'd511) beat_sectors_q <= beat_sectors_q + 1;
      end
      if (wr_stat_vld && wr_stat_rdy) stat_sectors_q <= stat_sectors_q + 1;
    end
  end

  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wdata_tvalid && s_wdata_tready |-> s_wdata_tlast == (beat_q == 9'd511))
  else begin
    chk_errors++;
    $error("kkp_wr: tlast not on the 512th beat of a sector");
  end

  a_stat_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stat_vld |-> beat_sectors_q > stat_sectors_q)
  else begin
    chk_errors++;
    $error("kkp_wr: status offered before the sector's 512 beats were taken");
  end

  // ---------------------------------------------------------------------------
  // Buffer, handoff and queue invariants
  // ---------------------------------------------------------------------------
  // Signed: the read pointer may skip ahead of the writes by one sector
  wire signed [11:0] held = wr_wptr - wr_rptr;

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 12'sd1024 && held >= -12'sd576)
  else begin
    chk_errors++;
    $error("kkp_wr: codeword buffer over capacity");
  end

  a_ring_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ram_wen |-> held < 12'sd1024)
  else begin
    chk_errors++;
    $error("kkp_wr: write into a full codeword buffer");
  end

  a_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ram_ren |-> held > 12'sd0)
  else begin
    chk_errors++;
    $error("kkp_wr: read from an empty codeword buffer");
  end

  a_lba_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_lba_push |-> wr_lba_room)
  else begin
    chk_errors++;
    $error("kkp_wr: sector LBA handed over with two already waiting");
  end

  a_stat_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_st_push |-> wr_st_room)
  else begin
    chk_errors++;
    $error("kkp_wr: status pushed into a full queue");
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Not checked at the first edge after time zero, where a random start can
  // leave the synchronized reset low without a falling edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 |=> (!rst_n |-> !ctl_wd_rdy && !s_wdata_tready &&
      !m_nrz_valid && !wr_stat_vld))
  else begin
    chk_errors++;
    $error("kkp_wr: a port is open in reset");
  end

  a_quiet_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !ctl_wd_rdy && !s_wdata_tready)
  else begin
    chk_errors++;
    $error("kkp_wr: a port is open in the first cycle after reset");
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ctl_wd_rdy, s_wdata_tready, m_nrz_valid, wr_stat_vld}
  ))
  else begin
    chk_errors++;
    $error("kkp_wr: unknown handshake output");
  end

endmodule

bind kkp_wr kkp_wr_chk u_kkp_wr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_wr_gate   (ctl_wr_gate),
    .ctl_wd_vld    (ctl_wd_vld),
    .ctl_wd_rdy    (ctl_wd_rdy),
    .ctl_wd_data   (ctl_wd_data),
    .wr_stat_vld   (wr_stat_vld),
    .wr_stat_rdy   (wr_stat_rdy),
    .wr_stat_data  (wr_stat_data),
    .s_wdata_tvalid(s_wdata_tvalid),
    .s_wdata_tready(s_wdata_tready),
    .s_wdata_tdata (s_wdata_tdata),
    .s_wdata_tlast (s_wdata_tlast),
    .m_nrz_valid   (m_nrz_valid),
    .m_nrz_ready   (m_nrz_ready),
    .m_nrz_data    (m_nrz_data),
    .m_nrz_pcomp   (m_nrz_pcomp),
    .wr_fault      (wr_fault),
    .wr_lba_push   (wr_lba_push),
    .wr_lba_room   (wr_lba_room),
    .wr_ram_wen    (wr_ram_wen),
    .wr_ram_ren    (wr_ram_ren),
    .wr_wptr       (wr_wptr),
    .wr_rptr       (wr_rptr),
    .wr_st_push    (wr_st_push),
    .wr_st_room    (wr_st_room)
);
