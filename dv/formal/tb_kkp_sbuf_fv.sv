// ============================================================================
// tb_kkp_sbuf_fv.sv : random run of the proof harness
// ============================================================================

`timescale 1ns / 1ps

module tb_kkp_sbuf_fv;

  // corner cases that the run must reach
  localparam int C_RELEASE = 0;
  localparam int C_ABORT = 1;
  localparam int C_SHARE = 2;
  localparam int C_SWEEP = 3;
  localparam int C_COMBINE = 4;
  localparam int C_CLAIM = 5;
  localparam int C_LOST_WO = 6;
  localparam int C_LOST_IT = 7;
  localparam int C_DISPLACED = 8;
  localparam int C_JOIN = 9;
  localparam int C_STALE = 10;
  localparam int C_SLOTLESS_RUN = 11;
  localparam int NCASES = 12;

  // ---------------------------------------------------------------------------
  // Harness
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [ 3:0] cfg_iters;
  logic        al_vld;
  logic        al_slot;
  logic        al_reclaim;
  logic [ 3:0] al_lba;
  logic [ 3:0] al_budget;
  logic [15:0] al_sectime;
  logic        al_split;
  logic        al_illegal;
  logic        al_aborted;
  logic        al_keep;
  logic        al_avg;
  logic        rc_join;
  logic        sl_vld;
  logic [ 3:0] sl_lba;
  logic [ 2:0] sl_flags;
  logic        sl_join;
  logic        fe_vld;
  logic        fe_slot;
  logic [ 1:0] fe_tag;
  logic        fe_close;
  logic        fe_fail;
  logic        fl_vld;
  logic        fl_slot;
  logic [ 1:0] fl_tag;
  logic        fl_second;
  logic        sx_vld;
  logic        sx_slot;
  logic [ 1:0] sx_tag;
  logic        dj_done;
  logic        dj_ok;
  logic        dj_crc_ok;
  logic        dw_vld;
  logic        dw_rdy;
  logic        dx_vld;
  logic        dx_rdy;
  logic        it_done;
  logic        iw_vld;
  logic        iw_rdy;
  logic        m_rdata_tready;
  logic        sb_stat_rdy;
  logic        we_vld;
  logic [ 3:0] we_lba;
  logic        sw_end;
  logic        av_clr;

  kkp_sbuf_fv u_fv (.*);

  bind kkp_sbuf_fv kkp_sbuf_fv_sva #(.LOST_END(LOST_END)) u_sva (.*);

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned cycles;
  int unsigned seed;
  int unsigned count  [NCASES];

  // percent chance
  function automatic logic pick(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // A fragment event mostly carries its slot's current tag, so that events
  // reach the scheduler, and sometimes an old one.
  function automatic logic [1:0] event_tag(input logic slot);
    return pick(85) ? u_fv.tag[slot] : 2'($urandom);
  endfunction

  task automatic drive();
    cfg_iters      <= 4'($urandom % 5);
    al_vld         <= pick(12);
    al_slot        <= 1'($urandom);
    al_reclaim     <= pick(60);
    al_lba         <= 4'($urandom % 3);
    al_budget      <= 4'($urandom % 4);
    al_sectime     <= pick(80) ? 16'(3000 + $urandom % 7000) : 16'($urandom % 1200);
    al_split       <= pick(20);
    al_illegal     <= pick(5);
    al_aborted     <= pick(5);
    al_keep        <= pick(30);
    al_avg         <= pick(30);
    rc_join        <= pick(70);
    sl_vld         <= pick(8);
    sl_lba         <= 4'($urandom % 6);
    sl_flags       <= pick(60) ? 3'b001 : 3'($urandom);
    sl_join        <= pick(70);
    fe_slot        <= 1'($urandom);
    fl_slot        <= 1'($urandom);
    sx_slot        <= 1'($urandom);
    fe_vld         <= pick(10);
    fe_close       <= pick(5);
    fe_fail        <= pick(10);
    fl_vld         <= pick(10);
    fl_second      <= pick(50);
    sx_vld         <= pick(8);
    dj_done        <= pick(6);
    dj_ok          <= pick(40);
    dj_crc_ok      <= pick(80);
    dw_vld         <= pick(30);
    dw_rdy         <= pick(70);
    dx_vld         <= pick(30);
    dx_rdy         <= pick(70);
    it_done        <= pick(1);
    iw_vld         <= pick(30);
    iw_rdy         <= pick(70);
    m_rdata_tready <= pick(85);
    sb_stat_rdy    <= pick(85);
    we_vld         <= pick(3);
    we_lba         <= 4'($urandom % 3);
    sw_end         <= pick(25);
    av_clr         <= pick(1);
  endtask

  // The tags are read after the edge, so events are driven from the state of
  // the cycle they belong to.
  always @(negedge clk) begin
    drive();
    fe_tag <= event_tag(fe_slot);
    fl_tag <= event_tag(fl_slot);
    sx_tag <= event_tag(sx_slot);
  end

  // ---------------------------------------------------------------------------
  // Corner counts
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.fr_vld) count[C_RELEASE]++;
      if (u_fv.dj_abort) count[C_ABORT]++;
      if (u_fv.it_start && u_fv.dec_busy) count[C_SHARE]++;
      if (u_fv.sw_start) count[C_SWEEP]++;
      if (u_fv.dj_start && u_fv.dj_shift != 3'd0) count[C_COMBINE]++;
      if (u_fv.claim) count[C_CLAIM]++;
      if (u_fv.dec_orph_now && u_fv.wo) count[C_LOST_WO]++;
      if (u_fv.it_orph_now) count[C_LOST_IT]++;
      if (u_fv.stat_take && u_fv.q_n != 0 && u_fv.q_sl[0]
          && u_fv.stat_flags[u_fv.KKP_F_OVERRUN]) begin
        count[C_DISPLACED]++;
      end
      if (u_fv.rc_join_take) count[C_JOIN]++;
      if (u_fv.fe_vld && u_fv.capturing[u_fv.fe_slot] && u_fv.fe_tag != u_fv.tag[u_fv.fe_slot]) begin
        count[C_STALE]++;
      end
      if (u_fv.stat_take && u_fv.q_n != 0 && u_fv.q_sl[0] && u_fv.st_idx != 0) begin
        count[C_SLOTLESS_RUN]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    int missing;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drive();
    fe_tag = '0;
    fl_tag = '0;
    sx_tag = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);

    missing = 0;
    for (int c = 0; c < NCASES; c++) begin
      $display("case %0d: %0d", c, count[c]);
      if (count[c] == 0) missing++;
    end
    if (missing == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d cases not reached", missing);
    $finish;
  end

endmodule
