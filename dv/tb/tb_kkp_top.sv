// ============================================================================
// tb_kkp_top.sv : block testbench on the reference model
// ============================================================================

`timescale 1ps / 1ps

module tb_kkp_top #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer SLOTS   = 4
);

  import kkp_tb_pkg::*;

`include "kkp_regs.vh"

  localparam integer ADC_W       = READERS * LANES * 8;
  localparam integer CLK_HALF    = 1500;   // 333.33 MHz
  localparam integer PCLK_PERIOD = 10007;  // near 100 MHz, drifts against clk
  localparam integer PCLK_PHASE  = 1234;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  reg clk;
  reg pclk;
  reg rst_n;
  reg presetn;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Period and start delay of pclk in ps, both settable by plusargs
  int pclk_period;
  int pclk_phase;

  initial begin
    if (!$value$plusargs("pclk_period=%d", pclk_period)) pclk_period = PCLK_PERIOD;
    if (!$value$plusargs("pclk_phase=%d", pclk_phase)) pclk_phase = PCLK_PHASE;
    pclk = 1'b0;
    #(pclk_phase);
    forever begin
      #(pclk_period / 2) pclk = 1'b1;
      #(pclk_period - pclk_period / 2) pclk = 1'b0;
    end
  end

  // ==========================================================================
  // Block under test
  // ==========================================================================
  reg  [11:0]      paddr;
  reg              psel;
  reg              penable;
  reg              pwrite;
  reg  [31:0]      pwdata;
  reg  [3:0]       pstrb;
  wire [31:0]      prdata;
  wire             pready;
  wire             pslverr;

  reg              adc_vld;
  reg  [ADC_W-1:0] adc_smp;
  reg              rd_gate;
  reg              wr_gate;
  reg              servo_gate;

  reg              s_cmd_tvalid;
  wire             s_cmd_tready;
  reg  [63:0]      s_cmd_tdata;
  wire             m_stat_tvalid;
  reg              m_stat_tready;
  wire [63:0]      m_stat_tdata;
  wire [7:0]       m_stat_tuser;
  wire             m_rdata_tvalid;
  reg              m_rdata_tready;
  wire [63:0]      m_rdata_tdata;
  wire             m_rdata_tlast;
  reg              s_wdata_tvalid;
  wire             s_wdata_tready;
  reg  [63:0]      s_wdata_tdata;
  reg              s_wdata_tlast;
  wire             m_nrz_valid;
  reg              m_nrz_ready;
  wire [7:0]       m_nrz_data;
  wire [15:0]      m_nrz_pcomp;
  wire             m_servo_tvalid;
  wire             m_servo_tready;
  wire [63:0]      m_servo_tdata;
  wire             m_servo_tlast;
  wire             irq;

`ifdef KKP_TB_GATES
  // A netlist is built for one parameter set and takes none
  kkp_top u_dut (
`else
  kkp_top #(
      .READERS(READERS),
      .LANES  (LANES),
      .SLOTS  (SLOTS)
  ) u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .pclk          (pclk),
      .presetn       (presetn),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (3'b000),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .adc_vld       (adc_vld),
      .adc_smp       (adc_smp),
      .rd_gate       (rd_gate),
      .wr_gate       (wr_gate),
      .servo_gate    (servo_gate),
      .s_cmd_tvalid  (s_cmd_tvalid),
      .s_cmd_tready  (s_cmd_tready),
      .s_cmd_tdata   (s_cmd_tdata),
      .m_stat_tvalid (m_stat_tvalid),
      .m_stat_tready (m_stat_tready),
      .m_stat_tdata  (m_stat_tdata),
      .m_stat_tuser  (m_stat_tuser),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(m_rdata_tready),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .s_wdata_tvalid(s_wdata_tvalid),
      .s_wdata_tready(s_wdata_tready),
      .s_wdata_tdata (s_wdata_tdata),
      .s_wdata_tlast (s_wdata_tlast),
      .m_nrz_valid   (m_nrz_valid),
      .m_nrz_ready   (m_nrz_ready),
      .m_nrz_data    (m_nrz_data),
      .m_nrz_pcomp   (m_nrz_pcomp),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready),
      .m_servo_tdata (m_servo_tdata),
      .m_servo_tlast (m_servo_tlast),
      .irq           (irq)
  );

  kkp_tb_servo u_servo (
      .clk           (clk),
      .rst_n         (rst_n),
      .servo_gate    (servo_gate),
      .frag_gate     (rd_gate || wr_gate),
      .s_cmd_tvalid  (s_cmd_tvalid),
      .s_cmd_tready  (s_cmd_tready),
      .s_cmd_tdata   (s_cmd_tdata),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tdata (m_servo_tdata),
      .m_servo_tlast (m_servo_tlast),
      .pclk          (pclk),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .m_servo_tready(m_servo_tready)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================
  string   srcdir;
  string   case_path;
  string   case2_path;
  string   setup_path;    // register settings fed ahead of every episode
  int      tb_seed;
  int      bp_rdata;      // percent of cycles with m_rdata_tready high
  int      bp_stat;       // percent of cycles with m_stat_tready high
  int      cmd_gap;       // largest idle gap before a command word, cycles
  int      stall_limit;   // cycles without progress before the watchdog fires
  longint  max_cycles;
  longint  rst_clk_at;    // model cycle of the clk reset, -1 for none
  int      rst_clk_len;
  longint  rst_pclk_at;   // model cycle of the pclk reset, -1 for none
  int      rst_pclk_len;
  int      quiet_cycles;
  bit      release_check; // hold every read release to three sector times
  bit      release_print; // print every read sector's release time
  int      rst_need_passes; // clk reset waits for 2: a decoder and an iterative pass, 1: either
  int      need_preempt_wo; // passes that must see a preemption during their write-out
  int      need_abort;      // decoder passes that must be abandoned for an older sector
  int      need_conv_wo;    // converged passes whose iterative pass is cut at their end
  bit      sched_trace;     // print the decoder and iterative-detector events
  bit      writeback;     // every legal sector must come back with every bit

  string      activity;       // what the testbench waits for, for the watchdog
  bit [31:0]  zone_stage [8];
  bit [255:0] zone_table [64];

  kkp_rand rnd_cmd;
  kkp_rand rnd_rdata;
  kkp_rand rnd_stat;

  initial begin
    if (!$value$plusargs("srcdir=%s", srcdir)) srcdir = ".";
    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("case2=%s", case2_path)) case2_path = "";
    if (!$value$plusargs("setup=%s", setup_path)) setup_path = "";
    if (!$value$plusargs("tbseed=%d", tb_seed)) tb_seed = 1;
    if (!$value$plusargs("bp_rdata=%d", bp_rdata)) bp_rdata = 85;
    if (!$value$plusargs("bp_stat=%d", bp_stat)) bp_stat = 70;
    if (!$value$plusargs("cmd_gap=%d", cmd_gap)) cmd_gap = 12;
    if (!$value$plusargs("stall=%d", stall_limit)) stall_limit = 60000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd2_000_000;
    if (!$value$plusargs("rst_clk_at=%d", rst_clk_at)) rst_clk_at = -1;
    if (!$value$plusargs("rst_clk_len=%d", rst_clk_len)) rst_clk_len = 40;
    if (!$value$plusargs("rst_pclk_at=%d", rst_pclk_at)) rst_pclk_at = -1;
    if (!$value$plusargs("rst_pclk_len=%d", rst_pclk_len)) rst_pclk_len = 6;
    if (!$value$plusargs("quiet=%d", quiet_cycles)) quiet_cycles = 2000;
    release_check = $test$plusargs("release_check");
    release_print = $test$plusargs("release_print");
    if (!$value$plusargs("rst_need_passes=%d", rst_need_passes)) rst_need_passes = 0;
    if (!$value$plusargs("need_preempt_wo=%d", need_preempt_wo)) need_preempt_wo = 0;
    if (!$value$plusargs("need_abort=%d", need_abort)) need_abort = 0;
    if (!$value$plusargs("need_conv_wo=%d", need_conv_wo)) need_conv_wo = 0;
    sched_trace = $test$plusargs("sched_trace");
    writeback     = $test$plusargs("writeback");
    tb_readers = READERS;
    tb_lanes   = LANES;
    activity  = "reset";
    rnd_cmd   = new(tb_seed * 3 + 1);
    rnd_rdata = new(tb_seed * 5 + 2);
    rnd_stat  = new(tb_seed * 7 + 3);
  end

  // ==========================================================================
  // Episode state
  // ==========================================================================
  kkp_scoreboard sb;
  bit            adc_run;
  bit            wdata_run;
  bit            timeline_done;
  int            cmds_accepted;
  longint        stat_due;
  longint        stat_taken;
  longint        beats_due;
  longint        beats_taken;
  int            servo_due;
  int            servo_taken;
  longint        cycle;
  longint        last_progress;
  int            tb_errors;
  int            sb_errors;
  bit            cmd_nogap;
  bit            clk_reset_hit;
  bit            pclk_reset_done;

  function automatic void tb_fail(input string text);
    tb_errors++;
    $error("[tb] %s", text);
  endfunction

  // ==========================================================================
  // Cover points of the test plan seen at the ports
  // ==========================================================================
  covergroup cg_command with function sample (bit [63:0] first);
    cp_op: coverpoint first[63:60] {
      bins read  = {4'h1};
      bins write = {4'h2};
    }
    cp_count: coverpoint first[53:45] {
      bins zero    = {9'd0};
      bins one     = {9'd1};
      bins several = {[9'd2 : 9'd255]};
      bins most    = {9'd256};
      bins over    = {[9'd257 : 9'd511]};
    }
    cp_split: coverpoint {first[44], first[35:23]} {
      bins none    = {[14'h0000 : 14'h1FFF]};
      bins low     = {14'h2000 + 14'd256};
      bins middle  = {[14'h2000 + 14'd257 : 14'h2000 + 14'd4351]};
      bins high    = {14'h2000 + 14'd4352};
      bins below   = {[14'h2000 : 14'h2000 + 14'd255]};
      bins above   = {[14'h2000 + 14'd4353 : 14'h3FFF]};
    }
  endgroup

  covergroup cg_status with function sample (bit [63:0] word);
    cp_kind: coverpoint word[63:60] {
      bins read  = {4'h1};
      bins write = {4'h2};
    }
    cp_ok: coverpoint word[59];
    cp_recovered: coverpoint word[48+KKP_F_RECOVERED] {bins set = {1'b1};}
    cp_truncated: coverpoint word[48+KKP_F_TRUNCATED] {bins set = {1'b1};}
    cp_syncfail: coverpoint word[48+KKP_F_SYNCFAIL] {bins set = {1'b1};}
    cp_illegal: coverpoint word[48+KKP_F_ILLEGAL] {bins set = {1'b1};}
    cp_aborted: coverpoint word[48+KKP_F_ABORTED] {bins set = {1'b1};}
  endgroup

  covergroup cg_reset with function sample (int event_kind);
    coverpoint event_kind {
      bins clk_alone          = {0};
      bins pclk_alone         = {1};
      bins access_after_clk   = {2};
      bins access_after_pclk  = {3};
    }
  endgroup

  cg_command cov_command = new();
  cg_status  cov_status = new();
  cg_reset   cov_reset = new();

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > stall_limit)
      $fatal(1, "[tb] watchdog: no progress for %0d cycles (cycle %0d, model cycle %0d) while %s",
             stall_limit, cycle, model != null ? kkp_model_cycle(model) : 0, activity);
    if (cycle > max_cycles) $fatal(1, "[tb] watchdog: %0d cycles reached", max_cycles);
  end

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================
  localparam int APB_OK      = 0;
  localparam int APB_SLVERR  = 1;
  localparam int APB_ABORTED = 2;

  bit apb_busy;

  task automatic apb_lock();
    while (apb_busy) @(posedge pclk);
    apb_busy = 1'b1;
  endtask

  // One access from the next pclk edge. A pclk reset in the middle of it
  // drops the access, as a master in that domain would, unless hold is set:
  // then the master keeps the access on the bus through the reset, which the
  // block must not complete until its APB side is out of reset. With now
  // set, the setup phase is driven in the current instant, so that it is
  // sampled at the next pclk edge.
  task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output int result, input bit hold = 1'b0,
                            input bit now = 1'b0);
    apb_lock();
    activity = $sformatf("APB %s 0x%03h", write ? "write" : "read", addr);
    rdata  = 32'h0;
    result = APB_ABORTED;
    if (!now) @(posedge pclk);
    if (presetn) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= write;
      paddr   <= addr;
      pwdata  <= write ? wdata : 32'h0;
      pstrb   <= write ? 4'hF : 4'h0;
      @(posedge pclk or negedge presetn);
      if (presetn || hold) begin
        penable <= 1'b1;
        forever begin
          if (hold) @(posedge pclk);
          else @(posedge pclk or negedge presetn);
          if (!presetn && !hold) break;
          if (pready === 1'b1 && presetn) begin
            rdata  = prdata;
            result = pslverr === 1'b1 ? APB_SLVERR : APB_OK;
            if (pslverr !== 1'b0 && pslverr !== 1'b1) tb_fail($sformatf("PSLVERR is %b", pslverr));
            break;
          end
        end
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    if (result != APB_ABORTED) progress();
    apb_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Firmware tasks
  // --------------------------------------------------------------------------
  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] unused;
    int        result;
    apb_access(1'b1, addr, data, unused, result);
    if (result != APB_OK)
      tb_fail($sformatf("APB write 0x%03h = 0x%08h ended with %s", addr, data,
                        result == APB_SLVERR ? "PSLVERR" : "a reset"));
    else if (addr >= KKP_R_ZONE_W0 && addr < KKP_R_ZONE_W0 + 12'd32)
      zone_stage[(addr-KKP_R_ZONE_W0)>>2] = data;
    else if (addr == KKP_R_ZONE_CMD)
      for (int w = 0; w < 8; w++) zone_table[data[5:0]][32*w+:32] = zone_stage[w];
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
    int result;
    apb_access(1'b0, addr, 32'h0, data, result);
    if (result != APB_OK)
      tb_fail($sformatf("APB read 0x%03h ended with %s", addr,
                        result == APB_SLVERR ? "PSLVERR" : "a reset"));
  endtask

  // An address outside the map completes with PSLVERR, zero data and no
  // effect
  task automatic reg_unmapped(input bit [11:0] addr);
    bit [31:0] data;
    int        result;
    apb_access(1'b0, addr, 32'h0, data, result);
    if (result != APB_SLVERR || data !== 32'h0)
      tb_fail($sformatf("APB read of unmapped 0x%03h: result %0d data 0x%08h, PSLVERR and zero expected",
                        addr, result, data));
    apb_access(1'b1, addr, 32'hFFFF_FFFF, data, result);
    if (result != APB_SLVERR)
      tb_fail($sformatf("APB write of unmapped 0x%03h: result %0d, PSLVERR expected", addr, result));
  endtask

  // Validity of a zone entry by the rules of the zone table, read back from
  // ZONE_VLD0 and ZONE_VLD1 after the entry was written
  task automatic zone_check(input bit [5:0] entry);
    bit [31:0] valid_bits;
    bit        legal;
    legal = zone_table[entry][31] && zone_table[entry][23:0] >= 24'd4236671 &&
            zone_table[entry][23:0] <= 24'd8388608 && zone_table[entry][27:24] != 4'd0;
    reg_read(entry < 32 ? KKP_R_ZONE_VLD0 : KKP_R_ZONE_VLD1, valid_bits);
    if (valid_bits[entry[4:0]] !== legal)
      tb_fail($sformatf("zone %0d reads as %svalid, its fields make it %svalid", entry,
                        valid_bits[entry[4:0]] ? "" : "not ", legal ? "" : "not "));
  endtask

  task automatic reg_expect(input bit [11:0] addr, input bit [31:0] expected);
    bit [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      tb_fail($sformatf("APB read 0x%03h: expected 0x%08h, seen 0x%08h", addr, expected, data));
  endtask

  // ==========================================================================
  // Zone table and sector timing, as firmware and the formatter know them
  // ==========================================================================
  int         rd_frags   [$];  // fragments of each read sector, command order
  int         rd_zone    [$];
  longint     rd_end     [$];  // cycle that carried its last sample
  int         frags_left;
  int         rd_released;
  longint     release_worst;
  real        release_worst_st;

  // --------------------------------------------------------------------------
  // Scheduler events on the decoder job and iterative-detector wires
  // --------------------------------------------------------------------------
  // A decoder pass whose write-out has started cannot be abandoned. When an
  // iterative pass ends during that write-out and the decoder's next pass
  // goes to another slot right after dj_done, a preemption was due during
  // the write-out and was held off, which is the case the review asks for.
  // The last LLR group leads it_done by four cycles and the abort request
  // follows it by three more, so an iterative pass whose last group comes
  // up to eight cycles before the write-out still counts.
  localparam longint IT_DONE_LEAD = 8;
  bit     sched_dec_busy;
  bit     sched_it_busy;
  bit     dec_wo;
  longint dec_wo_start;
  longint dec_done_at;
  bit [1:0] dec_slot;
  bit     dec_wo_it_end;
  bit     dec_after_wo;
  longint it_last_group;
  longint it_end_at;
  int     cov_preempt;
  int     cov_preempt_wo;
  int     cov_dec_passes;

  // A pass that is neither final nor stopped writes its extrinsics before
  // its syndrome is known, and the iterative pass may start beside it from
  // the first dx handshake. When the pass then converges, that iterative
  // pass is cut. The case counts when the iterative input closes within
  // CONV_CUT_WINDOW cycles of such a dj_done, far sooner than a whole pass.
  localparam longint CONV_CUT_WINDOW = 16;
  bit     dec_dx;
  bit     dec_it_beside;
  longint conv_wo_done;
  int     cov_conv_wo;
  int     cov_conv_wo_cut;

  function automatic bit passes_running(input int need);
    case (need)
      0:       return 1'b1;
      1:       return sched_dec_busy || sched_it_busy;
      default: return sched_dec_busy && sched_it_busy;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      sched_dec_busy = 1'b0;
      sched_it_busy  = 1'b0;
      dec_wo         = 1'b0;
      dec_after_wo   = 1'b0;
      it_last_group  = -1000;
      it_end_at      = -1000;
      dec_dx         = 1'b0;
      dec_it_beside  = 1'b0;
      conv_wo_done   = -1;
`ifndef KKP_TB_GATES
    end else begin
`ifdef KKP_TB_IT_WIRES
      if (u_dut.it_pk_vld === 1'b1 || u_dut.it_sd_vld === 1'b1) it_last_group = cycle;
      if (u_dut.it_sd_vld === 1'b1 && u_dut.it_sd_eof === 1'b1) it_end_at = cycle;
      if (sched_trace && u_dut.it_pk_vld === 1'b1 && u_dut.it_pk_sof === 1'b1)
        $display("[tb] %0d: iterative pass fragment starts", cycle);
      if (sched_trace && u_dut.it_sd_vld === 1'b1 && u_dut.it_sd_eof === 1'b1)
        $display("[tb] %0d: iterative pass fragment ends", cycle);
      if (sched_dec_busy && dec_dx && u_dut.it_pk_vld === 1'b1 && u_dut.it_pk_sof === 1'b1)
        dec_it_beside = 1'b1;
      if (conv_wo_done >= 0 && u_dut.it_pk_vld === 1'b1 && u_dut.it_pk_eof === 1'b1) begin
        if (cycle - conv_wo_done <= CONV_CUT_WINDOW) begin
          cov_conv_wo_cut++;
          $display("[tb] %0d: iterative pass cut %0d cycles after a converged pass wrote out",
                   cycle, cycle - conv_wo_done);
        end
        conv_wo_done = -1;
      end
`endif
      if (sched_trace && u_dut.dj_start === 1'b1)
        $display("[tb] %0d: decoder pass starts, slot %0d", cycle, u_dut.dj_slot);
      if (sched_trace && u_dut.dj_abort === 1'b1) $display("[tb] %0d: decoder pass abandoned", cycle);
      if (sched_trace && u_dut.dj_done === 1'b1) $display("[tb] %0d: decoder pass done", cycle);
      if (sched_trace && !dec_wo && sched_dec_busy && (u_dut.dw_vld === 1'b1 || u_dut.dx_vld === 1'b1))
        $display("[tb] %0d: decoder write-out starts", cycle);
      sched_it_busy = cycle - it_last_group < 8;
      if (dec_after_wo && u_dut.dj_start === 1'b1) begin
        if (u_dut.dj_slot !== dec_slot && cycle - dec_done_at <= 4) cov_preempt_wo++;
        dec_after_wo = 1'b0;
      end
      if (u_dut.dj_start === 1'b1) begin
        sched_dec_busy = 1'b1;
        dec_slot       = u_dut.dj_slot;
        dec_wo         = 1'b0;
        dec_wo_it_end  = 1'b0;
        dec_dx         = 1'b0;
        dec_it_beside  = 1'b0;
        cov_dec_passes++;
      end
      if (sched_dec_busy && u_dut.dx_vld === 1'b1 && u_dut.dx_rdy === 1'b1) dec_dx = 1'b1;
      if (sched_dec_busy && !dec_wo && (u_dut.dw_vld === 1'b1 || u_dut.dx_vld === 1'b1)) begin
        dec_wo       = 1'b1;
        dec_wo_start = cycle;
      end
      if (dec_wo && it_end_at >= dec_wo_start - IT_DONE_LEAD) dec_wo_it_end = 1'b1;
      if (u_dut.dj_abort === 1'b1) begin
        cov_preempt++;
        sched_dec_busy = 1'b0;
      end
      if (u_dut.dj_done === 1'b1) begin
        sched_dec_busy = 1'b0;
        dec_after_wo   = dec_wo && dec_wo_it_end;
        dec_done_at    = cycle;
        if (dec_dx && u_dut.dj_ok === 1'b1) begin
          cov_conv_wo++;
          if (dec_it_beside && sched_it_busy) conv_wo_done = cycle;
        end
      end
`endif
    end
  end

  // Sector time of a zone in cycles, from its NCO step
  function automatic real sector_cycles(input int zone);
    return 37072.0 * real'(zone_table[zone][23:0]) / 4194304.0 / real'(LANES);
  endfunction

  // Worst-case pass lengths of the sector-buffer chapter, section "Scheduler",
  // with the largest local-iteration count, for the forced-flag rule
  localparam longint L_IT      = 19 + (37504 + 384) / LANES + (LANES == 8 ? 128 : 148) + 9;
  localparam longint L_DEC_MAX = 279 * 15 + 821;
  localparam longint T_RELEASE = 520;
  localparam longint T_PATH    = 2 * 192 / LANES + 48 + 48;

  // Whole cycles of a sector time, as the scheduler counts them
  function automatic longint sector_cycles_floor(input bit [23:0] step);
    return (longint'(37072) * longint'(step)) >> (22 + $clog2(LANES));
  endfunction

  // Slot occupancy from the descriptors, by LBA. A slot is taken when the
  // descriptor of a sector's first fragment is accepted and freed when its
  // status word is taken. With every slot taken, the new sector takes the
  // slot of the newest one when that one's descriptor came fewer than
  // T - floor(T/64) cycles before, which leaves every slot busy again. A
  // sector that was in the buffer while every slot was busy may be forced by
  // the pulled-in deadline. The pins of keep and avg sectors are left out, so
  // a pinned sector counts as reclaimed and its successor as slotted.
  int        occupied;
  bit        fd_slotted  [bit [31:0]];
  bit        fd_saw_full [bit [31:0]];
  longint    fd_sectime  [bit [31:0]];
  longint    fd_alloc_at [bit [31:0]];
  bit [31:0] fd_newest;
  int     rel_forced;
  int     rel_full_budget;
  int     rel_overrun;

  // Lag of every fragment's last packed group behind the read gate's fall,
  // which the deadline's path allowance must cover with eight cycles to spare
  longint path_fall;
  longint path_worst;
  bit     path_gate;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      path_fall = -1;
    end else begin
      if (u_dut.rd_gate !== 1'b1 && path_gate) path_fall = cycle;
`ifndef KKP_TB_GATES
      if (u_dut.pk_vld === 1'b1 && u_dut.pk_eof === 1'b1 && path_fall >= 0) begin
        if (cycle - path_fall > path_worst) path_worst = cycle - path_fall;
        if (release_check && cycle - path_fall + 8 > T_PATH)
          tb_fail($sformatf("last packed group %0d cycles after the read gate fell, allowance %0d",
                            cycle - path_fall, T_PATH));
      end
`endif
    end
    path_gate <= u_dut.rd_gate === 1'b1;
  end

`ifndef KKP_TB_GATES
  // A write event shares the descriptor port and takes no slot
  function automatic bit fd_wevent();
    return u_dut.ctl_fd_data[58] === 1'b1;
  endfunction
`endif

  function automatic void occupancy_clear();
    path_worst = 0;
    occupied = 0;
    fd_slotted.delete();
    fd_saw_full.delete();
    fd_sectime.delete();
    fd_alloc_at.delete();
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      occupancy_clear();
`ifndef KKP_TB_GATES
    end else if (u_dut.ctl_fd_vld === 1'b1 && u_dut.ctl_fd_rdy === 1'b1 &&
                 u_dut.ctl_fd_data[46] === 1'b0 && !fd_wevent()) begin
      bit [31:0] lba;
      lba             = u_dut.ctl_fd_data[31:0];
      fd_sectime[lba] = sector_cycles_floor(u_dut.ctl_zone[23:0]);
      fd_slotted[lba] = !u_dut.ctl_fd_data[47] && !u_dut.ctl_fd_data[48] && occupied < SLOTS;
      fd_saw_full[lba] = 1'b0;
      if (!u_dut.ctl_fd_data[47] && !u_dut.ctl_fd_data[48] && occupied == SLOTS &&
          fd_slotted.exists(fd_newest) && fd_slotted[fd_newest] &&
          cycle - fd_alloc_at[fd_newest] < fd_sectime[fd_newest] - fd_sectime[fd_newest] / 64) begin
        fd_slotted[fd_newest] = 1'b0;
        fd_slotted[lba]       = 1'b1;
        foreach (fd_slotted[other]) if (fd_slotted[other]) fd_saw_full[other] = 1'b1;
      end else if (fd_slotted[lba]) begin
        occupied++;
        if (occupied == SLOTS)
          foreach (fd_slotted[other]) if (fd_slotted[other]) fd_saw_full[other] = 1'b1;
      end
      if (fd_slotted[lba]) begin
        fd_newest        = lba;
        fd_alloc_at[lba] = cycle;
      end
`endif
    end
  end

  // Rules of the scheduler that need the time line: iterations within the
  // zone's budget, the forced flag only below it and only with a full buffer
  // or a deadline that no further pass fits, and release within three sector
  // times of the sector's last sample
  function automatic void check_read_schedule(input bit [63:0] word);
    int        zone;
    int        budget;
    longint    latency;
    longint    earliest;
    real       sector_times;
    bit [31:0] lba;
    bit        forced;
    if (rd_released >= rd_zone.size()) return;
    zone   = rd_zone[rd_released];
    budget = int'(zone_table[zone][27:24]);
    lba    = word[31:0];
    forced = word[48+KKP_F_FORCED_BIT];
    if (word[59] || word[57:48] == 10'h0) begin
      if (int'(word[47:44]) > budget)
        tb_fail($sformatf("LBA %0d used %0d global iterations, zone %0d budget %0d", word[31:0],
                          word[47:44], zone, budget));
    end
    if (forced && int'(word[47:44]) >= budget)
      tb_fail($sformatf("LBA %0d forced after %0d iterations, budget %0d", word[31:0], word[47:44],
                        budget));
    if (forced) rel_forced++;
    if (budget != 0 && int'(word[47:44]) == budget) rel_full_budget++;
    if (word[48+KKP_F_OVERRUN_BIT]) begin
      rel_overrun++;
      if (release_check) tb_fail($sformatf("LBA %0d released with the overrun flag", lba));
    end
    if (rd_released < rd_end.size() && zone_table[zone][31]) begin
      latency      = cycle - rd_end[rd_released];
      sector_times = real'(latency) / sector_cycles(zone);
      if (latency > release_worst) begin
        release_worst    = latency;
        release_worst_st = sector_times;
      end
      if (release_print)
        $display("[tb] release LBA %0d: %0d cycles, %.2f sector times (limit 3.00), %0d global iterations%s%s",
                 lba, latency, sector_times, word[47:44], forced ? ", forced" : "",
                 word[59] ? "" : ", failed");
      if (release_check && sector_times > 3.0)
        tb_fail($sformatf("LBA %0d released %0d cycles (%.2f sector times) after its last sample",
                          word[31:0], latency, sector_times));

      // The deadline is counted from the last packed group, which follows the
      // gate's fall, so this bound is on the safe side.
      if (forced && fd_sectime.exists(lba) && !fd_saw_full[lba]) begin
        earliest = rd_end[rd_released] + 3 * fd_sectime[lba] - T_RELEASE - T_PATH - L_IT -
                   L_DEC_MAX;
        if (cycle < earliest)
          tb_fail($sformatf("LBA %0d forced %0d cycles after its last sample with no full buffer, before its deadline less the longest pass (%0d cycles)",
                            lba, latency, earliest - rd_end[rd_released]));
      end
    end
`ifndef KKP_TB_GATES
    // A netlist has no descriptor wire to watch
    if (forced && !fd_sectime.exists(lba))
      tb_fail($sformatf("LBA %0d forced, but no descriptor of it was seen", lba));
`endif
    if (fd_slotted.exists(lba)) begin
      if (fd_slotted[lba]) occupied--;
      fd_slotted.delete(lba);
      fd_saw_full.delete(lba);
    end
    rd_released++;
  endfunction

  // ==========================================================================
  // Command driver
  // ==========================================================================
  // Words wait in a queue with the idle cycles to leave before each, and one
  // process drives the port, so every signal takes one assignment per edge.
  bit [95:0] cmd_q [$];
  bit        cmd_cur_vld;
  bit [63:0] cmd_cur;
  int        cmd_idle;
  longint    cmd_pushed;
  longint    cmd_sent;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cmd_cur_vld = 1'b0;
      s_cmd_tvalid <= 1'b0;
    end else begin
      if (s_cmd_tvalid && s_cmd_tready === 1'b1) begin
        cmd_cur_vld = 1'b0;
        cmd_sent++;
      end
      if (!cmd_cur_vld && cmd_q.size() != 0) begin
        if (cmd_idle < int'(cmd_q[0][95:64])) begin
          cmd_idle++;
        end else if (!cut_hold(cmd_q[0][63:0])) begin
          cmd_cur     = cmd_q.pop_front()[63:0];
          cmd_idle    = 0;
          cmd_cur_vld = 1'b1;
        end
      end
      s_cmd_tvalid <= cmd_cur_vld;
      s_cmd_tdata  <= cmd_cur_vld ? cmd_cur : {rnd_cmd.next(), rnd_cmd.next()};
    end
  end

  task automatic cmd_send(input bit [63:0] word, input int gap);
    activity = $sformatf("command word %h waits for s_cmd_tready", word);
    cmd_q.push_back({32'(gap), word});
    cmd_pushed++;
    while (cmd_sent < cmd_pushed) @(posedge clk);
  endtask

  // Presents a word at once, between clock edges, so that it is on the port
  // in the first cycle after a reset ends
  task automatic cmd_present_now(input bit [63:0] word);
    activity     = $sformatf("command word %h waits for s_cmd_tready", word);
    cmd_cur      = word;
    cmd_cur_vld  = 1'b1;
    s_cmd_tdata  = word;
    s_cmd_tvalid = 1'b1;
    cmd_pushed++;
    while (cmd_sent < cmd_pushed) @(posedge clk);
  endtask

  // Legality by the rules for illegal commands, with the zone table as
  // firmware loaded it. Every zone write of the cases comes before the
  // commands that use it.
  function automatic bit read_legal(input bit [63:0] first);
    bit [255:0] entry;
    int         count;
    entry = zone_table[first[59:54]];
    count = cmd_count(first);
    if (!entry[31] || entry[23:0] < 24'd4236671 || entry[23:0] > 24'd8388608 || entry[27:24] == 0)
      return 1'b0;
    if (count == 0 || count > 256) return 1'b0;
    if (first[44] && (int'(first[43:36]) >= count || first[35:23] < 13'd256 || first[35:23] > 13'd4352))
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic int read_frags(input bit [63:0] first);
    return cmd_count(first) == 0 ? 0 : cmd_count(first) + int'(first[44]);
  endfunction

  // Accepted words, counted per command for the model and the drain
  bit        cmd_second;
  bit [63:0] cmd_first;
  longint    wr_cmd_at = -1;  // edge that took the second word of the last write

  function automatic void watch_commands();
    if (rst_n !== 1'b1) begin
      cmd_second = 1'b0;
    end else if (s_cmd_tvalid && s_cmd_tready === 1'b1) begin
      progress();
      if (!cmd_second) begin
        if (cmd_words(s_cmd_tdata) == 2) begin
          cmd_second = 1'b1;
          cmd_first  = s_cmd_tdata;
        end else begin
          cmds_accepted++;
          if (cmd_op(s_cmd_tdata) == 3) servo_due++;
        end
      end else begin
        cmd_second = 1'b0;
        cov_command.sample(cmd_first);
        cmds_accepted++;
        if (cmd_op(cmd_first) == 2) wr_cmd_at = cycle;
        stat_due += cmd_count(cmd_first);
        if (cmd_op(cmd_first) == 1) begin
          for (int f = 0; f < read_frags(cmd_first); f++)
            frag_discard.push_back(!read_legal(cmd_first));
          beats_due += 512 * cmd_count(cmd_first);
          if (sb != null) sb.expect_read(s_cmd_tdata[31:0], cmd_count(cmd_first));
          for (int k = 0; k < cmd_count(cmd_first); k++) begin
            rd_frags.push_back(cmd_first[44] && k == int'(cmd_first[43:36]) ? 2 : 1);
            rd_zone.push_back(int'(cmd_first[59:54]));
          end
        end
      end
    end
  endfunction

`include "tb_kkp_top_need.svh"
`include "tb_kkp_top_cut.svh"
`include "tb_kkp_top_reclaim.svh"
`include "tb_kkp_top_slot.svh"

  // ==========================================================================
  // ADC and gates
  // ==========================================================================
  // The ADC never stalls: adc_vld is high from the first cycle, with zero
  // samples whenever no episode is playing. The model steps in the same
  // process that counts accepted commands, so every simulator orders the two
  // alike.
  bit [127:0] adc_word;
  int         gate_word;
  bit         nrz_hint;

  always @(posedge clk) begin
    watch_commands();
    if (adc_run && rst_n === 1'b1 && model != null) begin
      cut_played    = kkp_model_played(model);
      timeline_done = kkp_model_step(model, cmds_accepted, adc_word, gate_word) == 0;
      cut_model_step();
      adc_smp    <= adc_word[ADC_W-1:0];
      rd_gate    <= (gate_word & GATE_RD) != 0;
      wr_gate    <= (gate_word & GATE_WR) != 0;
      servo_gate <= (gate_word & GATE_SERVO) != 0;
      nrz_hint   <= (gate_word & GATE_NRZ) != 0;
      if ((gate_word & (GATE_RD | GATE_WR | GATE_SERVO)) != 0) progress();
      if (rd_gate && (gate_word & GATE_RD) == 0) begin
        if (frags_left == 0 && rd_end.size() < rd_frags.size())
          frags_left = rd_frags[rd_end.size()];
        if (frags_left > 0) frags_left--;
        if (frags_left == 0) rd_end.push_back(cycle);
      end
    end else begin
      adc_smp    <= '0;
      rd_gate    <= 1'b0;
      wr_gate    <= 1'b0;
      servo_gate <= 1'b0;
      nrz_hint   <= 1'b0;
    end
    if (stray_servo_on) servo_gate <= 1'b1;
    stray_edge(adc_run && rst_n === 1'b1 && model != null);
    adc_vld <= 1'b1;
    wdata_edge();
  end

`include "tb_kkp_top_wr.svh"
`include "tb_kkp_top_rst.svh"
`include "tb_kkp_top_cov.svh"
`include "tb_kkp_top_corner.svh"
`include "tb_kkp_top_avg.svh"
`include "tb_kkp_top_stray.svh"
`include "tb_kkp_top_take.svh"
`include "tb_kkp_top_apb.svh"

  // ==========================================================================
  // Receivers
  // ==========================================================================
  always @(posedge clk) begin
    bit nrz_ready_next;
    nrz_ready_next = serializer_edge();
    if (rst_n === 1'b1 && sb != null) begin
      if (m_rdata_tvalid === 1'b1 && m_rdata_tready) begin
        sb.got_rdata(m_rdata_tdata, m_rdata_tlast);
        beats_taken++;
        progress();
      end
      if (m_stat_tvalid === 1'b1 && m_stat_tready) begin
        if (m_stat_tdata[63:60] == 4'h1) sa_status(m_stat_tdata, m_stat_tuser);
        sb.got_stat(m_stat_tdata, m_stat_tuser);
        cov_status.sample(m_stat_tdata);
        avg_stat_taken(m_stat_tdata, m_stat_tuser);
        if (m_stat_tdata[63:60] == 4'h1) check_read_schedule(m_stat_tdata);
        check_spec_status(m_stat_tdata, m_stat_tuser);
        stat_taken++;
        progress();
      end
      if (m_servo_tvalid === 1'b1 && m_servo_tready) begin
        sb.got_servo(m_servo_tdata, m_servo_tlast);
        servo_taken++;
        progress();
      end
      if (m_nrz_valid === 1'b1 && m_nrz_ready) begin
        sb.got_nrz(wr_frag_now, m_nrz_data, m_nrz_pcomp);
        kkp_model_nrz_seen(model, wr_frag_now, m_nrz_data, m_nrz_pcomp);
        progress();
      end
      if (!sb.idle()) sb.match_all();
    end
    m_rdata_tready <= rnd_rdata.chance(bp_rdata) && !cut_out_hold && !reclaim_hold_on;
    m_stat_tready  <= rnd_stat.chance(bp_stat) && !stat_hold && !cut_out_hold;
    m_nrz_ready    <= nrz_ready_next;
  end

  // ==========================================================================
  // Script
  // ==========================================================================
  // Runs the actions of every line fed so far, strictly in order
  task automatic run_actions();
    int        kind;
    longint    a;
    longint    b;
    bit [31:0] data;
    int        result;
    longint    due;
    while (kkp_model_next(model, kind, a, b) != 0) begin
      case (kind)
        ACT_APB_WRITE: begin
          if (a[11:0] == KKP_R_CTRL && b[3]) avg_clear_wait();
          cut_reg_wait();
          reg_write(a[11:0], b[31:0]);
          if (a[11:0] == KKP_R_CTRL && b[3]) avg_clear_after();
          if (a[11:0] == KKP_R_ZONE_CMD && !b[8] && !zone_unchecked) zone_check(b[5:0]);
        end
        ACT_APB_READ:  reg_expect(a[11:0], b[31:0]);
        ACT_APB_PEEK: begin
          reg_read(a[11:0], data);
          $display("[tb] register 0x%03h = 0x%08h", a[11:0], data);
        end
        ACT_CMD: begin
          if (cmd_nogap) cmd_present_now(a);
          else if (cut_active) cut_queue(a);
          else cmd_send(a, rnd_cmd.below(cmd_gap + 1));
          cmd_nogap = 1'b0;
        end
        ACT_DRAIN: begin
          due = stat_due;
          activity = $sformatf("drain waits for status %0d", due);
          while (stat_taken < due) @(posedge clk);
        end
        ACT_STAT_SNAP, ACT_STAT_CLEAR: stat_marked_write(kind, a[11:0], b[31:0]);
        ACT_WAIT_PLAYED: begin
          activity = $sformatf("waiting for the model to play command %0d", a);
          while (kkp_model_played(model) <= a) @(posedge clk);
        end
        ACT_WAIT_CYCLES: begin
          activity = $sformatf("waiting %0d cycles", a);
          for (longint k = 0; k < a; k++) begin
            @(posedge clk);
            progress();
          end
        end
        default: tb_fail($sformatf("model action of unknown kind %0d", kind));
      endcase
    end
  endtask

  // --------------------------------------------------------------------------
  // Outcomes the specification fixes
  // --------------------------------------------------------------------------
  // A case line "expect lba=N ok=B flags=0xF [mask=0xM] [iter=K] [user=0xU]"
  // gives the status a read or write sector must report, from the rules of
  // the specification.
  // It is checked on top of the model's prediction and never goes to the
  // model. ok=2 leaves the ok bit open, mask selects the flags that are
  // fixed, iter fixes the global iterations and user fixes m_stat_tuser.
  // Lines for one LBA apply to its status words in order, so that the
  // retries of a sector each get their own.
  bit [21:0] spec_status [bit [31:0]][$];  // {ok decided, ok, mask, flags}
  int        spec_iter   [bit [31:0]][$];  // -1 when not fixed
  int        spec_user   [bit [31:0]][$];  // -1 when not fixed
  int        spec_seen;

  task automatic take_expect(input string path, input int number, input string line);
    int lba;
    int ok;
    int flags;
    int mask;
    int fields;
    int iter;
    int user;
    mask = 10'h3FF;
    iter = -1;
    user = -1;

    // One simulator's $sscanf gives -1 rather than a count when the text ends
    // before the format, so the optional fields are parsed on their own.
    fields = $sscanf(line, "expect lba=%d ok=%d flags=0x%h", lba, ok, flags);
    for (int i = 0; fields >= 3 && i + 5 < line.len(); i++) begin
      if (line.substr(i, i + 5) == " mask=") begin
        if ($sscanf(line.substr(i + 1, line.len() - 1), "mask=0x%h", mask) != 1) fields = 0;
      end else if (line.substr(i, i + 5) == " iter=") begin
        if ($sscanf(line.substr(i + 1, line.len() - 1), "iter=%d", iter) != 1) fields = 0;
      end else if (line.substr(i, i + 5) == " user=") begin
        if ($sscanf(line.substr(i + 1, line.len() - 1), "user=0x%h", user) != 1) fields = 0;
      end
    end
    if (fields < 3) begin
      tb_fail($sformatf("%s:%0d: cannot parse '%s'", path, number, line));
      return;
    end
    spec_status[lba].push_back({ok != 2, ok[0], mask[9:0], flags[9:0]});
    spec_iter[lba].push_back(iter);
    spec_user[lba].push_back(user);
  endtask

  function automatic void check_spec_status(input bit [63:0] word, input bit [7:0] tuser);
    bit [21:0] rule;
    int        iter;
    int        user;
    if (!spec_status.exists(word[31:0]) || spec_status[word[31:0]].size() == 0) return;
    rule = spec_status[word[31:0]].pop_front();
    iter = spec_iter[word[31:0]].pop_front();
    user = spec_user[word[31:0]].pop_front();
    if ((rule[21] && word[59] !== rule[20]) || (word[57:48] & rule[19:10]) !== (rule[9:0] & rule[19:10]))
      tb_fail($sformatf("LBA %0d: the specification gives %sflags=0x%03h (mask 0x%03h), seen %s",
                        word[31:0], rule[21] ? $sformatf("ok=%0d ", rule[20]) : "", rule[9:0],
                        rule[19:10], stat_text(word)));
    if (iter >= 0 && int'(word[47:44]) != iter)
      tb_fail($sformatf("LBA %0d: the specification gives %0d global iterations, seen %s", word[31:0],
                        iter, stat_text(word)));
    if (user >= 0 && tuser !== user[7:0])
      tb_fail($sformatf("LBA %0d: the specification gives m_stat_tuser 0x%02h (%s), seen 0x%02h (%s)",
                        word[31:0], user[7:0], tuser_text(user[7:0]), tuser, tuser_text(tuser)));
    spec_seen++;
  endfunction

  // Feeds one line to the model. The writer copy takes every read as a write
  // of the same sectors and leaves out the read impairments. The model's
  // line may differ from the case's own in a placement field.
  task automatic feed_line(input chandle target, input string path, input int number,
                           input string line, input string model_line, input bit writer);
    if (line.len() > 7 && line.substr(0, 6) == "expect ") begin
      if (!writer) take_expect(path, number, line);
      return;
    end
    if (!writer) take_line(line);
    if (writer) begin
      if (model_line.len() > 5 && model_line.substr(0, 4) == "read ")
        model_line = without_avg({"write ", model_line.substr(5, model_line.len() - 1)});
      else if (model_line.len() > 8 && model_line.substr(0, 8) == "asperity ") return;
      else if (model_line.len() > 4 && model_line.substr(0, 4) == "gate ") return;
      else if (model_line.len() > 4 && model_line.substr(0, 4) == "late ") return;
      else if (model_line.len() > 4 && model_line.substr(0, 4) == "zone ")
        model_line = without_queued(model_line);
    end
    if (kkp_model_line(target, model_line) != 0)
      tb_fail($sformatf("%s:%0d: model rejected '%s': %s", path, number, model_line,
                        kkp_model_error(target)));
  endtask

  // Feeds one file's lines. A line "reset clk" ends a part of the file, and
  // only the lines of the given part are fed. A cut line is expanded into
  // the reads it places.
  task automatic feed_file(input chandle target, input string path, input bit writer = 1'b0,
                           input int part = 0);
    int    fd;
    string line;
    int    number;
    int    at_part;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open case file %s", path));
      return;
    end
    number  = 0;
    at_part = 0;
    while ($fgets(line, fd) > 0) begin
      number++;
      line = trim(line);
      if (line.len() == 0 || line[0] == "#") continue;
      if (line == "reset clk") begin
        at_part++;
        continue;
      end
      if (at_part != part) continue;
      if (cut_line(line)) begin
        cut_expand(path, number, line, writer);
        foreach (cut_port_lines[k])
          feed_line(target, path, number, cut_port_lines[k], cut_model_lines[k], writer);
      end else begin
        if (!writer) cut_note(line);
        feed_line(target, path, number, line, line, writer);
      end
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Written data
  // --------------------------------------------------------------------------
  // A write command of the writer copy queues its user beats, 512 per sector,
  // and its command words carry the LBA and count. A command whose beats do
  // not come out whole is left out, so its sectors have no written data.
  task automatic load_written(input string path, input bit with_setup, input int part = 0);
    chandle    writer;
    int        kind;
    longint    a;
    longint    b;
    bit [63:0] first;
    bit        second;
    longint    beat;
    int        last;
    bit [63:0] beats [$];
    bit [31:0] crc;
    int        count;
    written_data.delete();
    written_crc.delete();
    writer = kkp_model_new(READERS, LANES, SLOTS);
    if (writer == null) begin
      tb_fail("the writer copy of the model was refused");
      return;
    end
    if (with_setup && setup_path != "") feed_file(writer, {srcdir, "/", setup_path}, 1'b1);
    feed_file(writer, path, 1'b1, part);
    second = 1'b0;
    while (kkp_model_next(writer, kind, a, b) != 0) begin
      if (kind != ACT_CMD) continue;
      if (!second) begin
        first  = a;
        second = cmd_words(a) == 2;
        continue;
      end
      second = 1'b0;
      if (cmd_op(first) != 2) continue;
      count = cmd_count(first);
      beats.delete();
      while (beats.size() < count * KKP_BEATS_N && kkp_model_wdata(writer, beat, last) != 0)
        beats.push_back(beat);
      if (beats.size() != count * KKP_BEATS_N) continue;
      for (int k = 0; k < count; k++) begin
        crc = crc_seed(a[31:0] + k);
        for (int n = 0; n < KKP_BEATS_N; n++) begin
          written_data[a[31:0]+k].push_back(beats[k*KKP_BEATS_N+n]);
          crc = crc_beat(crc, beats[k*KKP_BEATS_N+n]);
        end
        written_crc[a[31:0]+k] = crc;
      end
    end
    kkp_model_free(writer);
    $display("[tb] written data known for %0d sectors", written_crc.num());
  endtask

  // --------------------------------------------------------------------------
  // Episode: a fresh model, its script, and every output it predicts
  // --------------------------------------------------------------------------
  // Every line is fed ahead of the first step because a read fed while an
  // earlier read is still playing loses that read's later fragments in the
  // model. The model steps from the first cycle after rst_n is released
  // (adc_run set by the caller), as its stream predictions require. The
  // episode after a clk reset carries its own settings, so that its first
  // action is a command word.
  task automatic episode_open(input string path, input bit with_setup, input int part = 0);
    episode++;
    take_episode_open();
    cut_episode_open();
    sa_episode_open();
    adc_run = 1'b0;
    if (model != null) kkp_model_free(model);
    model = kkp_model_new(READERS, LANES, SLOTS);
    if (model == null)
      $fatal(1, "[tb] reference model refused the build %0d/%0d/%0d", READERS, LANES, SLOTS);
    if (with_setup && setup_path != "") feed_file(model, {srcdir, "/", setup_path});
    feed_file(model, path, 1'b0, part);
    load_written(path, with_setup, part);
    sb            = new($sformatf("episode %0d", episode));
    sb.writeback  = writeback;
    cmds_accepted = 0;
    stat_due      = 0;
    stat_taken    = 0;
    beats_due     = 0;
    beats_taken   = 0;
    servo_due     = 0;
    servo_taken   = 0;
    timeline_done = 1'b0;
    rd_frags.delete();
    rd_zone.delete();
    frag_discard.delete();
    rd_end.delete();
    it_clear();
    occupancy_clear();
    rel_forced      = 0;
    rel_full_budget = 0;
    rel_overrun     = 0;
    frags_left    = 0;
    rd_released   = 0;
    wdata_run     = 1'b1;
    $display("[tb] episode %0d: %s%s", episode, path, part != 0 ? $sformatf(", part %0d", part) : "");
  endtask

  task automatic episode_wait_done();
    int quiet;
    repeat (2) @(posedge clk);
    activity = "the model plays its time line";
    wait (timeline_done);
    while (stat_taken < stat_due || beats_taken < beats_due || servo_taken < servo_due) begin
      activity = $sformatf("waiting for outputs: status %0d of %0d, beats %0d of %0d, servo %0d of %0d",
                           stat_taken, stat_due, beats_taken, beats_due, servo_taken, servo_due);
      @(posedge clk);
    end
    activity = "quiet cycles at the end";
    quiet = 0;
    while (quiet < quiet_cycles) begin
      @(posedge clk);
      quiet = cycle - last_progress > 1 ? quiet + 1 : 0;
    end
  endtask

  // Stream records the block produced that the model never queued, and
  // records the model queued that the block never produced.
  task automatic streams_close(input bit cut);
    bit [2047:0] rec;
    int          extra;
    for (int s = 0; s < STREAMS; s++) begin
      if (!stream_seen[s] || stream_absent[s]) continue;
      if (stream_pending[s] != 0) begin
        tb_fail($sformatf("%s stream: %0d records of the block never predicted by the model",
                          stream_name(s), stream_pending[s]));
        stream_pending[s] = 0;
      end
      if (cut) continue;
      extra = 0;
      while (extra < 100000 && kkp_model_exp_stream(model, s, rec) == 1) extra++;
      if (extra != 0)
        tb_fail($sformatf("%s stream: %0d records predicted by the model never came", stream_name(s),
                          extra));
    end
  endtask

  task automatic episode_close(input bit cut);
    if (!cut)
      foreach (spec_status[lba])
        if (spec_status[lba].size() != 0)
          tb_fail($sformatf("LBA %0d: no status seen for %0d expected outcomes", lba,
                            spec_status[lba].size()));
    if (spec_seen != 0)
      $display("[tb] %0d sector outcomes checked against the specification's rules", spec_seen);
    spec_status.delete();
    spec_iter.delete();
    spec_user.delete();
    spec_seen = 0;
    streams_close(cut);
    avg_episode_close(cut);
    sb.close(cut);
    sb.report();
    sb_errors += sb.errors;
    if (rd_released != 0) begin
      $display("[tb] release: worst %0d cycles after the last sample, %.2f sector times (limit 3.00)%s",
               release_worst, release_worst_st, release_check ? "" : ", not held to the limit");
      $display("[tb] schedule: %0d read sectors, %0d at their full budget, %0d forced, %0d overrun",
               rd_released, rel_full_budget, rel_forced, rel_overrun);
      $display("[tb] read path: last packed group at most %0d cycles after the gate fell (allowance %0d)",
               path_worst, T_PATH);
    end
    if (cov_dec_passes != 0)
      $display("[tb] decoder: %0d passes started, %0d abandoned, %0d held to the end of a write-out for an older sector",
               cov_dec_passes, cov_preempt, cov_preempt_wo);
    adc_run   = 1'b0;
    wdata_run = 1'b0;
  endtask

  // ==========================================================================
  // Resets in mid-traffic
  // ==========================================================================
  bit [31:0] id_value;

  // clk alone: episode 1 is cut, APB sees PSLVERR meanwhile, and episode 2
  // starts with its first command word presented in the first cycle after
  task automatic reset_clk_alone(input string next_path);
    bit [31:0]  data;
    int         result;
    bit [127:0] adc;
    int         gates;
    $display("[tb] reset of clk at model cycle %0d", kkp_model_cycle(model));
    cov_reset.sample(0);
    @(posedge clk);
    #(CLK_HALF / 3);
    rst_n = 1'b0;
    cmd_q.delete();
    cmd_pushed = 0;
    cmd_sent   = 0;
    cmd_idle   = 0;

    // The model gives a wedge's words only when its play ends, so servo
    // words taken before the reset may still wait for it. The cut episode's
    // model is stepped on alone until they are matched.
    for (int step = 0; step < 4000 && sb.pend_servo.size() != 0; step++) begin
      void'(kkp_model_step(model, cmds_accepted, adc, gates));
      sb.match_servo();
    end
    episode_close(1'b1);
    sb = null;
    foreach (zone_table[z]) zone_table[z] = '0;

    apb_access(1'b0, KKP_R_ID, 32'h0, data, result);
    if (result != APB_SLVERR)
      tb_fail($sformatf("APB read during the clk reset ended with %0d, PSLVERR expected", result));
    apb_access(1'b1, KKP_R_TIMEOUT, 32'h5A5A_0F0F, data, result);
    if (result != APB_SLVERR)
      tb_fail($sformatf("APB write during the clk reset ended with %0d, PSLVERR expected", result));

    episode_open(next_path, 1'b0);
    repeat (rst_clk_len) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    adc_run = 1'b1;
  endtask

  // After a clk reset the synchronizer may still hold the register file, so
  // the first access may end with PSLVERR. It must then have no effect, and
  // a retry must read the same ID.
  task automatic first_access_after_clk_reset();
    bit [31:0] data;
    int        result;
    apb_access(1'b0, KKP_R_ID, 32'h0, data, result);
    cov_reset.sample(2);
    $display("[tb] first APB access after the clk reset: %s",
             result == APB_OK ? "completed" : "PSLVERR");
    // The clk side is ready within 3 clk and 6 pclk cycles, so one or two
    // retries are enough
    for (int retry = 0; retry < 3 && result == APB_SLVERR; retry++)
      apb_access(1'b0, KKP_R_ID, 32'h0, data, result);
    if (result != APB_OK || data !== id_value)
      tb_fail($sformatf("ID after the clk reset: 0x%08h (result %0d), before 0x%08h", data,
                        result, id_value));
  endtask

  // pclk alone: a write of IRQ_EN is in flight when presetn falls, and the
  // master, reset with its domain, drops it. The channel keeps running. The
  // dropped write lands at most once, so IRQ_EN then reads as before or as
  // written. The first access starts in the first pclk cycle after the reset.
  task automatic reset_pclk_alone();
    bit [31:0] data;
    bit [31:0] prior;
    int        result;
    $display("[tb] reset of pclk at model cycle %0d", kkp_model_cycle(model));
    cov_reset.sample(1);
    if (pclk_first) kept_regs_save();
    reg_read(KKP_R_IRQ_EN, prior);
    pclk_reset_traffic = pclk_first;
    fork
      apb_access(1'b1, KKP_R_IRQ_EN, 32'h0000_0015, data, result);
      begin
        repeat (3) @(posedge pclk);
        #(pclk_period / 3);
        presetn = 1'b0;
        repeat (rst_pclk_len) @(posedge pclk);
        #(pclk_period / 4);
        presetn = 1'b1;
      end
    join
    if (result != APB_ABORTED)
      tb_fail($sformatf("the write in flight at the pclk reset completed (result %0d)", result));
    pclk_reset_traffic = 1'b0;
    apb_access(1'b0, KKP_R_ID, 32'h0, data, result, 1'b0, pclk_first);
    cov_reset.sample(3);
    if (result != APB_OK || data !== id_value)
      tb_fail($sformatf("ID in the first access after the pclk reset: 0x%08h (result %0d), expected 0x%08h",
                        data, result, id_value));
    if (pclk_first) kept_regs_check();
    reg_read(KKP_R_IRQ_EN, data);
    if (data !== prior && data !== 32'h0000_0015)
      tb_fail($sformatf("IRQ_EN after the dropped write: 0x%08h, expected 0x%08h or 0x00000015",
                        data, prior));
    reg_write(KKP_R_IRQ_EN, prior);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    int     result;
    longint errors;

    rst_n          = 1'b1;
    presetn        = 1'b1;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    adc_vld        = 1'b1;
    adc_smp        = '0;
    rd_gate        = 1'b0;
    wr_gate        = 1'b0;
    servo_gate     = 1'b0;
    s_cmd_tvalid   = 1'b0;
    s_cmd_tdata    = '0;
    s_wdata_tvalid = 1'b0;
    s_wdata_tdata  = '0;
    s_wdata_tlast  = 1'b0;
    m_rdata_tready = 1'b0;
    m_stat_tready  = 1'b0;
    m_nrz_ready    = 1'b1;
    cycle          = 0;
    last_progress  = 0;
    episode        = 0;
    apb_busy       = 1'b0;

    // Both resets fall after time 0, so every process of the block sees the
    // edge, and before the first clock edge
    #100;
    rst_n   = 1'b0;
    presetn = 1'b0;
    if (case_path == "") $fatal(1, "[tb] no +case= given");
    $display("[tb] build READERS=%0d LANES=%0d SLOTS=%0d, seed %0d", READERS, LANES, SLOTS, tb_seed);

    episode_open({srcdir, "/", case_path}, 1'b1);

    // Resets leave in an order that differs from one seed to the next
    repeat (8) @(posedge pclk);
    #(pclk_period / 5);
    presetn = 1'b1;
    repeat (tb_seed % 5 + 3) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    adc_run = 1'b1;
    repeat (20) @(posedge clk);

    reg_read(KKP_R_ID, id_value);
    $display("[tb] ID 0x%08h", id_value);
    if (id_value !== 32'h4B4B_0102) tb_fail($sformatf("ID 0x%08h, expected 0x4B4B0102", id_value));
    reg_expect(KKP_R_BUILD, {8'd8, 8'(SLOTS), 8'(LANES), 8'(READERS)});
    reg_unmapped(12'h300);
    if (reset_regs) reset_regs_check("after power-up");
    if (apb_cut) apb_cut_run();

    fork
      begin
        run_actions();
        episode_wait_done();
      end
      begin
        if (rst_clk_at >= 0) begin
          while (!u_servo.reset_request && !avg_reset_request && !reclaim_reset_request &&
                 (kkp_model_cycle(model) < rst_clk_at ||
                  (!passes_running(rst_need_passes) && !timeline_done)))
            @(posedge clk);
          if (rst_need_passes != 0)
            $display("[tb] clk reset with a decoder pass %s and an iterative pass %s",
                     sched_dec_busy ? "running" : "idle", sched_it_busy ? "running" : "idle");
          if (!passes_running(rst_need_passes))
            tb_fail($sformatf("no cycle with %s running before the time line ended",
                              rst_need_passes == 2 ? "a decoder pass and an iterative pass" :
                              "a decoder or an iterative pass"));
          clk_reset_hit = 1'b1;
        end else begin
          wait (0);
        end
      end
      begin
        if (rst_pclk_at >= 0) begin
          while (kkp_model_cycle(model) < rst_pclk_at) @(posedge clk);
          reset_pclk_alone();
          pclk_reset_done = 1'b1;
        end
        wait (0);
      end
    join_any
    disable fork;
    psel     <= 1'b0;
    penable  <= 1'b0;
    apb_busy = 1'b0;
    presetn  = 1'b1;

    if (rst_clk_at >= 0 && !clk_reset_hit)
      tb_fail("the episode ended before the clk reset was due");
    if (rst_pclk_at >= 0 && !pclk_reset_done)
      tb_fail("the episode ended before the pclk reset was done");

    if (clk_reset_hit) begin
      reset_clk_alone({srcdir, "/", case2_path != "" ? case2_path : case_path});
      if (rst_ports) ports_first_cycle();
      cmd_nogap = 1'b1;
      fork
        begin
          first_access_after_clk_reset();
          if (reset_regs) reset_regs_check("after the clk reset");
          reset_regs_done = 1'b1;
        end
        begin
          if (reset_regs) wait (reset_regs_done);
          run_actions();
          episode_wait_done();
        end
      join
    end
    for (int part = 1; part < case_parts({srcdir, "/", case_path}); part++)
      episode_after_reset({srcdir, "/", case_path}, part);
    avg_regs_check();
    episode_close(1'b0);
    write_close();
    gate_errors_check();
    stray_gates_check();
    corner_regs_check();

    // Closing line
    void'(u_servo.report());
    errors = tb_errors + chk_errors + sb_errors;
    for (int s = 0; s < STREAMS; s++) begin
      if (!stream_seen[s])
        $display("[tb] stream %s: not monitored in this build", stream_name(s));
      else if (stream_absent[s])
        $display("[tb] stream %s: not predicted by the model, not compared", stream_name(s));
      else
        $display("[tb] stream %s: %0d records compared, %0d mismatches%s%s", stream_name(s),
                 stream_records[s], stream_errors[s],
                 stream_skipped[s] == 0 ? "" :
                 $sformatf(", %0d of discarded fragments left out", stream_skipped[s]),
                 stream_errors[s] == 0 ? "" :
                 $sformatf(" (records %0d to %0d, first at %0t)", stream_first[s], stream_last[s],
                           stream_first_t[s]));
      errors += stream_errors[s];
    end
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_seen[s] && !stream_absent[s] && stream_errors[s] != 0) begin
        $display("[tb] first unit boundary that differs from the model: %s stream, record %0d at %0t",
                 stream_name(s), stream_first[s], stream_first_t[s]);
        break;
      end
    end
    if (cov_preempt < need_abort) begin
      tb_fail($sformatf("%0d decoder passes abandoned for an older sector, the test needs %0d",
                        cov_preempt, need_abort));
      errors++;
    end
    if (need_conv_wo != 0)
      $display("[tb] case reached: %0d converged passes with an extrinsic write-out, %0d of them cut an iterative pass beside them, the test needs %0d",
               cov_conv_wo, cov_conv_wo_cut, need_conv_wo);
    if (cov_conv_wo_cut < need_conv_wo) begin
      tb_fail($sformatf("%0d converged passes cut an iterative pass beside their write-out, the test needs %0d",
                        cov_conv_wo_cut, need_conv_wo));
      errors++;
    end
    if (cov_preempt_wo < need_preempt_wo) begin
      tb_fail($sformatf("a preemption during a write-out was reached %0d times, the test needs %0d",
                        cov_preempt_wo, need_preempt_wo));
      errors++;
    end
    for (int k = 0; k < 16; k++)
      if (it_passes_hist[k] != 0)
        $display("[tb] read sectors released after %0d global iterations: %0d", k, it_passes_hist[k]);
    if (!it_mon_present) begin
      $display("[tb] stream it: no iterative soft-detector instance in this build, not monitored");
      if (it_frags_needed != 0) begin
        tb_fail($sformatf("%0d iterative-pass fragments reported by the status words, none monitored",
                          it_frags_needed));
        errors++;
      end
    end else begin
      $display("[tb] stream it: %0d fragments matched, %0d cut short, %0d mismatches, %0d expected from the status words",
               it_frags_matched, it_frags_cut, it_errors, it_frags_needed);
      errors += it_errors;
      if (it_frags_matched < it_frags_needed) begin
        tb_fail($sformatf("stream it: %0d fragments of reported iterative passes never seen",
                          it_frags_needed - it_frags_matched));
        errors++;
      end
    end
    errors += reset_cases_missed();
    errors += cover_cases_missed();
    errors += corner_cases_missed();
    errors += avg_cases_missed();
    errors += take_cases_missed();
    errors += apb_cases_missed();
    errors += cut_cases_missed();
    errors += reclaim_cases_missed();
    errors += sa_cases_missed();
    if (u_dut.u_top_chk.outstanding() != 0) begin
      tb_fail($sformatf("%0d commanded sectors never reported", u_dut.u_top_chk.outstanding()));
      errors++;
    end
    errors += need_close();
    $display("[tb] %0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
