// ============================================================================
// tb_kkp_ldpc.sv : LDPC decoder testbench against the reference decoder
// ============================================================================

`timescale 1ns / 1ps

module tb_kkp_ldpc;

  import "DPI-C" function int ldpc_case(
    int seed,
    int snr_centi_db,
    int erase_start,
    int erase_len,
    int lba
  );
  import "DPI-C" function int ldpc_llr_word(
    int col,
    int word
  );
  import "DPI-C" function int ldpc_tx_word(
    int col,
    int word
  );
  import "DPI-C" function void ldpc_load_words(
    int seed,
    int mode,
    int spread
  );
  import "DPI-C" function int ldpc_load_plain();
  import "DPI-C" function int ldpc_load_word(
    int col,
    int word
  );
  import "DPI-C" function int ldpc_ref_decode(
    int iters,
    int final_pass,
    int shift
  );
  import "DPI-C" function int ldpc_ref_result(int which);
  import "DPI-C" function int ldpc_ref_dw_word(
    int col,
    int word
  );
  import "DPI-C" function int ldpc_ref_dx_word(
    int col,
    int word
  );
  import "DPI-C" function void ldpc_set_lba(int lba);
  import "DPI-C" function int ldpc_mdl_decode(int iters);
  import "DPI-C" function int ldpc_mdl_result(int which);
  import "DPI-C" function int ldpc_mdl_dw_word(
    int col,
    int word
  );
  import "DPI-C" function int ldpc_mdl_dx_word(
    int col,
    int word
  );

  localparam int COLS = 96;
  localparam int INFO_COLS = 86;
  localparam int LLR_BITS = 2304;
  localparam int PASS_LIMIT = 30000;
  localparam int SHIFT_MAX = 4;

  // Latency figures of the numerics chapter, at a return latency of 3 with
  // every grant and ready high
  localparam int LOAD_CYCLES = 103;
  localparam int LAST_RETURN_TO_READ = 4;
  localparam int WRITE_TO_FIRST_DW = 8;
  localparam int WRITE_TO_FIRST_DX = 12;
  localparam int LAST_DX_TO_SWEEP = 2;
  localparam int SWEEP_TO_DONE = 288;

  // Port round of the sector buffer while the feed shares the slot
  localparam int ROUND = 4;
  localparam bit [1:0] PH_DX = 2'd0;
  localparam bit [1:0] PH_DL = 2'd1;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================
  logic                clk = 1'b0;
  logic                rst_n;
  logic                dj_start = 1'b0;
  logic [         1:0] dj_slot = 2'd0;
  logic [        31:0] dj_lba = 32'd0;
  logic [         3:0] dj_iters = 4'd4;
  logic                dj_final = 1'b0;
  logic [         2:0] dj_shift = 3'd0;
  logic                dj_abort = 1'b0;
  logic                dj_done;
  logic                dj_ok;
  logic                dj_crc_ok;
  logic [        11:0] dj_unsat;
  logic [         3:0] dj_iters_used;
  logic                dl_req;
  logic [         6:0] dl_col;
  logic                dl_own;
  logic                dl_gnt = 1'b0;
  logic                dl_vld = 1'b0;
  logic [LLR_BITS-1:0] dl_data = '0;
  logic                dw_vld;
  logic [         6:0] dw_col;
  logic [       383:0] dw_data;
  logic                dw_rdy = 1'b0;
  logic                dx_vld;
  logic [         6:0] dx_col;
  logic [LLR_BITS-1:0] dx_data;
  logic                dx_rdy = 1'b0;

  always #1.5 clk = ~clk;

  // A chained start is raised in the cycle of dj_done itself
  logic chain = 1'b0;
  wire  dj_start_w = dj_start || (chain && dj_done);

  kkp_ldpc u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dj_start     (dj_start_w),
      .dj_slot      (dj_slot),
      .dj_lba       (dj_lba),
      .dj_iters     (dj_iters),
      .dj_final     (dj_final),
      .dj_shift     (dj_shift),
      .dj_abort     (dj_abort),
      .dj_done      (dj_done),
      .dj_ok        (dj_ok),
      .dj_crc_ok    (dj_crc_ok),
      .dj_unsat     (dj_unsat),
      .dj_iters_used(dj_iters_used),
      .dl_req       (dl_req),
      .dl_col       (dl_col),
      .dl_own       (dl_own),
      .dl_gnt       (dl_gnt),
      .dl_vld       (dl_vld),
      .dl_data      (dl_data),
      .dw_vld       (dw_vld),
      .dw_col       (dw_col),
      .dw_data      (dw_data),
      .dw_rdy       (dw_rdy),
      .dx_vld       (dx_vld),
      .dx_col       (dx_col),
      .dx_data      (dx_data),
      .dx_rdy       (dx_rdy)
  );

  // ===========================================================================
  // Sector buffer model
  // ===========================================================================
  logic   [LLR_BITS-1:0] slot           [     COLS];
  logic   [LLR_BITS-1:0] chan           [     COLS];
  logic   [LLR_BITS-1:0] image          [     COLS];
  logic   [       383:0] dw_got         [INFO_COLS];
  logic   [LLR_BITS-1:0] dx_got         [     COLS];
  int                    dw_count;
  int                    dx_count;
  int                    gnt_pct = 100;
  int                    rdy_pct = 100;
  int                    lat_min = 3;
  int                    lat_max = 3;
  int                    port_mode = 0;
  logic   [         1:0] phase = 2'd0;
  longint                cycle = 0;
  longint                last_due = 0;
  int                    ret_col        [        $];
  bit                    ret_own        [        $];
  longint                ret_due        [        $];
  int                    req_seen = 0;
  int                    n_req_load = 0;
  int                    n_req_own = 0;
  bit                    sbuf_on = 1'b0;
  int                    errors = 0;
  bit                    done_seen;
  logic                  done_ok;
  logic                  done_crc;
  logic   [        11:0] done_unsat;
  logic   [         3:0] done_used;
  longint                done_cycle;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  // Port rules: 0 random grants and readies; 1 the sector buffer alone on
  // the slot, where the write of a dx column takes the port in the cycle
  // after its handshake; 2 the round of four cycles shared with the feed.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= phase + 2'd1;
    if (!rst_n || !sbuf_on) begin
      ret_col.delete();
      ret_own.delete();
      ret_due.delete();
      dl_vld <= 1'b0;
      dl_gnt <= 1'b0;
      dw_rdy <= 1'b0;
      dx_rdy <= 1'b0;
    end else begin
      // Grants, with returns in order one or more cycles later
      if (dl_req && dl_gnt) begin
        longint due;
        due = cycle + $urandom_range(lat_max, lat_min);
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        ret_col.push_back(int'(dl_col));
        ret_own.push_back(dl_own);
        ret_due.push_back(due);
      end
      if (ret_due.size() > 0 && ret_due[0] <= cycle + 1) begin
        dl_vld  <= 1'b1;
        dl_data <= ret_own[0] ? slot[ret_col[0]] : image[ret_col[0]];
        void'(ret_col.pop_front());
        void'(ret_own.pop_front());
        void'(ret_due.pop_front());
      end else begin
        dl_vld  <= 1'b0;
        dl_data <= {LLR_BITS{1'bx}};
      end

      // Write-out handshakes; extrinsic columns replace the slot's LLRs. Those
      // of an abort cycle belong to the abandoned pass and are not recorded,
      // and the slot keeps its channel LLRs for the restart.
      if (dw_vld && dw_rdy && !dj_abort) begin
        if (dw_count >= INFO_COLS || int'(dw_col) != dw_count) begin
          fail($sformatf("dw column %0d out of order (expected %0d)", dw_col, dw_count));
        end else begin
          dw_got[dw_count] = dw_data;
        end
        dw_count++;
      end
      if (dx_vld && dx_rdy && !dj_abort) begin
        if (dx_count >= COLS || int'(dx_col) != dx_count) begin
          fail($sformatf("dx column %0d out of order (expected %0d)", dx_col, dx_count));
        end else begin
          dx_got[dx_count] = dx_data;
          slot[dx_count]   = dx_data;
        end
        dx_count++;
      end
      case (port_mode)
        1: begin
          dl_gnt <= !(dx_vld && dx_rdy);
          dw_rdy <= 1'b1;
          dx_rdy <= 1'b1;
        end
        2: begin
          dl_gnt <= (phase + 2'd1 == PH_DL) && !(dx_vld && dx_rdy);
          dw_rdy <= 1'b1;
          dx_rdy <= (phase + 2'd1 == PH_DX - 2'd1);
        end
        default: begin
          dl_gnt <= ($urandom_range(99, 0) < gnt_pct);
          dw_rdy <= ($urandom_range(99, 0) < rdy_pct);
          dx_rdy <= ($urandom_range(99, 0) < rdy_pct);
        end
      endcase
    end

    // The first 96 requests of a pass are loads, every later one re-reads
    // the slot's own column for the extrinsics. Requests of an abort cycle
    // still belong to the pass that ends there.
    if (rst_n && dl_req) begin
      if (dl_own !== (req_seen >= COLS)) begin
        fail($sformatf("dl_own %0b on request %0d of the pass", dl_own, req_seen));
      end
      if (dl_gnt) begin
        if (dl_own) n_req_own++;
        else n_req_load++;
        req_seen++;
      end
    end
    if (!rst_n || dj_start_w) req_seen = 0;
    if (dj_done) begin
      done_seen  = 1'b1;
      done_ok    = dj_ok;
      done_crc   = dj_crc_ok;
      done_unsat = dj_unsat;
      done_used  = dj_iters_used;
      done_cycle = cycle;
    end
    if (dj_start_w) begin
      done_seen = 1'b0;
      dw_count  = 0;
      dx_count  = 0;
    end
  end

  // ===========================================================================
  // Cycles per local iteration, from the first edge of each iteration
  // ===========================================================================
  longint iter_start = -1;
  int     iter_max = 0;
  int     iter_min = 1 << 30;
  int     iter_samples = 0;

  always @(posedge clk) begin
    if (!rst_n || u_dut.u_core.dc_kill || u_dut.u_core.dc_dec_start) begin
      iter_start = -1;
    end else if (u_dut.u_core.rd_vld_s0 && !u_dut.u_core.rd_swp_s0 &&
                 u_dut.u_core.rd_edge_s0 == 9'd0) begin
      if (iter_start >= 0) begin
        int span;
        span = int'(cycle - iter_start);
        iter_max = (span > iter_max) ? span : iter_max;
        iter_min = (span < iter_min) ? span : iter_min;
        iter_samples++;
      end
      iter_start = cycle;
    end
  end

  // ===========================================================================
  // Pass timing probes
  // ===========================================================================
  longint t_start;
  longint t_last_ret;
  longint t_first_read;
  longint t_last_write;
  longint t_first_dw;
  longint t_last_dw;
  longint t_last_rd;
  longint t_swp_start;
  longint t_first_dx;
  longint t_last_dx;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dj_start_w) begin
        t_start      = cycle;
        t_first_read = -1;
        t_first_dw   = -1;
        t_first_dx   = -1;
      end
      if (dl_vld) t_last_ret = cycle;
      if (u_dut.u_core.rd_vld_s0 && !u_dut.u_core.rd_swp_s0) begin
        if (t_first_read < 0) t_first_read = cycle;
        t_last_rd = cycle;
      end
      if (u_dut.u_core.wr_vld_w2) t_last_write = cycle;
      if (u_dut.u_core.dc_swp_start) t_swp_start = cycle;
      if (dx_vld && dx_rdy) begin
        if (t_first_dx < 0) t_first_dx = cycle;
        t_last_dx = cycle;
      end
      if (dw_vld && dw_rdy) begin
        if (t_first_dw < 0) t_first_dw = cycle;
        t_last_dw = cycle;
      end
    end
  end

  // ===========================================================================
  // Case set-up and checks
  // ===========================================================================
  int n_pass = 0;
  int n_conv = 0;
  int n_sent = 0;
  int n_fail = 0;
  int n_xout = 0;
  int n_abort = 0;
  int n_model = 0;
  int n_model_sat = 0;
  int n_model_dx = 0;
  int n_sat = 0;
  int n_image_x = 0;
  int n_sat_bits = 0;
  int n_clamp_bits = 0;
  int n_shift_x[SHIFT_MAX+1];
  bit use_model;
  int hist[16];

  task automatic load_case(input int seed, input int snr, input int es, input int el,
                           input int lba);
    if (ldpc_case(seed, snr, es, el, lba) != 0) fail("reference encoder produced a non-codeword");
    for (int c = 0; c < COLS; c++) begin
      for (int w = 0; w < LLR_BITS / 32; w++) begin
        chan[c][w*32+:32] = ldpc_llr_word(c, w);
      end
      slot[c]  = chan[c];
      image[c] = chan[c];
    end
  endtask

  // Load image of a combining pass (mode 1 any 6-bit words, mode 2 the
  // channel LLRs moved by up to plus or minus spread); the slot keeps its own
  task automatic load_image(input int seed, input int mode, input int spread);
    ldpc_load_words(seed, mode, spread);
    for (int c = 0; c < COLS; c++) begin
      for (int w = 0; w < LLR_BITS / 32; w++) begin
        image[c][w*32+:32] = ldpc_load_word(c, w);
      end
    end
  endtask

  task automatic restore_slot();
    for (int c = 0; c < COLS; c++) slot[c] = chan[c];
  endtask

  // Starts a pass at the next edge and returns with dj_start dropped
  // The shift is changed after the start, because the decoder holds its own copy
  task automatic start_pass(input int iters, input bit final_pass, input int lba,
                            input bit with_abort, input int shift = 0);
    @(posedge clk);
    dj_start <= 1'b1;
    dj_abort <= with_abort;
    dj_iters <= iters[3:0];
    dj_final <= final_pass;
    dj_lba   <= lba;
    dj_shift <= shift[2:0];
    dj_slot  <= $urandom_range(3, 0);
    @(posedge clk);
    dj_start <= 1'b0;
    dj_abort <= 1'b0;
    dj_shift <= $urandom_range(SHIFT_MAX, 0);
    #0.1;
  endtask

  task automatic check_pass(input int iters, input bit final_pass, input string tag,
                            input int shift = 0);
    int ref_ok;
    int ref_crc;
    int ref_unsat;
    int ref_used;
    int h_unsat;
    bit xmode;
    bit mdl_ok;
    int bad = 0;
    logic [383:0] want_w;
    logic [LLR_BITS-1:0] want_x;

    ref_ok    = ldpc_ref_decode(iters, final_pass, shift);
    ref_crc   = ldpc_ref_result(1);
    ref_unsat = ldpc_ref_result(2);
    ref_used  = ldpc_ref_result(3);
    h_unsat   = ldpc_ref_result(5);
    xmode     = !ldpc_ref_result(6) && !final_pass;

    if (done_ok !== ref_ok[0] || done_crc !== ref_crc[0] || int'(done_unsat) != ref_unsat ||
        int'(done_used) != ref_used) begin
      fail($sformatf(
           "%s: result ok=%0d crc=%0d unsat=%0d used=%0d, reference %0d %0d %0d %0d",
           tag,
           done_ok,
           done_crc,
           done_unsat,
           done_used,
           ref_ok,
           ref_crc,
           ref_unsat,
           ref_used
           ));
    end
    if (!done_ok && int'(done_unsat) != h_unsat) begin
      fail($sformatf("%s: unsat %0d, syndrome of the final decisions %0d", tag, done_unsat, h_unsat
           ));
    end
    if (!done_ok && done_unsat == 12'd0) begin
      fail($sformatf("%s: failed with every check satisfied", tag));
    end
    if (dw_count != INFO_COLS) fail($sformatf("%s: %0d dw columns", tag, dw_count));
    if (dx_count != (xmode ? COLS : 0)) fail($sformatf("%s: %0d dx columns", tag, dx_count));
    for (int c = 0; c < INFO_COLS && c < dw_count; c++) begin
      for (int w = 0; w < 12; w++) want_w[w*32+:32] = ldpc_ref_dw_word(c, w);
      if (dw_got[c] !== want_w) bad++;
    end
    if (bad != 0) fail($sformatf("%s: %0d decoded columns differ from the reference", tag, bad));
    bad = 0;
    for (int c = 0; c < COLS && c < dx_count; c++) begin
      for (int w = 0; w < LLR_BITS / 32; w++) want_x[w*32+:32] = ldpc_ref_dx_word(c, w);
      if (dx_got[c] !== want_x) bad++;
    end
    if (bad != 0) fail($sformatf("%s: %0d extrinsic columns differ from the reference", tag, bad));

    // The project's reference model, decoded from the same LLRs
    if (use_model) begin
      bad = 0;
      if (ldpc_mdl_decode(iters) != 0) begin
        fail($sformatf("%s: the reference model is not linked or cannot load its code table", tag));
      end else begin
        // A pass that ends on a codeword without a rule stop has converged,
        // so zero unsatisfied checks from the model count as ok. Passes the
        // model reports failed that way are counted in the summary.
        mdl_ok = ldpc_mdl_result(0) != 0 || ldpc_mdl_result(2) == 0;
        if (mdl_ok && ldpc_mdl_result(0) == 0) n_model_sat++;
        if (done_ok !== mdl_ok || done_crc !== ldpc_mdl_result(
                1
            ) || int'(done_unsat) != ldpc_mdl_result(
                2
            ) || int'(done_used) != ldpc_mdl_result(
                3
            )) begin
          fail($sformatf(
               "%s: result ok=%0d crc=%0d unsat=%0d used=%0d, model %0d %0d %0d %0d",
               tag,
               done_ok,
               done_crc,
               done_unsat,
               done_used,
               mdl_ok,
               ldpc_mdl_result(
                   1
               ),
               ldpc_mdl_result(
                   2
               ),
               ldpc_mdl_result(
                   3
               )
               ));
        end
        for (int c = 0; c < INFO_COLS && c < dw_count; c++) begin
          for (int w = 0; w < 12; w++) want_w[w*32+:32] = ldpc_mdl_dw_word(c, w);
          if (dw_got[c] !== want_w) bad++;
        end
        // The model forms extrinsics against the loaded values, unscaled
        if (shift == 0 && ldpc_load_plain() != 0) begin
          for (int c = 0; c < COLS && c < dx_count; c++) begin
            for (int w = 0; w < LLR_BITS / 32; w++) want_x[w*32+:32] = ldpc_mdl_dx_word(c, w);
            if (dx_got[c] !== want_x) bad++;
          end
          if (dx_count != 0) n_model_dx++;
        end
        if (bad != 0) fail($sformatf("%s: %0d columns differ from the model", tag, bad));
        n_model++;
      end
    end

    n_pass++;
    if (done_ok && !ldpc_ref_result(6)) n_sat++;
    if (done_ok) begin
      n_conv++;
      hist[done_used]++;
      if (ldpc_ref_result(4) != 0) n_sent++;
      if (!done_crc) $display("%s: converged with a CRC mismatch", tag);
    end else begin
      n_fail++;
    end
    if (xmode) begin
      n_xout++;
      n_shift_x[shift]++;
      if (ldpc_load_plain() == 0) n_image_x++;
      if (shift != 0) n_sat_bits += ldpc_ref_result(7);
      n_clamp_bits += ldpc_ref_result(8);
    end
  endtask

  task automatic wait_done(input string tag);
    int waited = 0;
    while (!done_seen) begin
      @(posedge clk);
      waited++;
      if (waited > PASS_LIMIT) $fatal(1, "%s: no dj_done after %0d cycles", tag, PASS_LIMIT);
    end
    @(posedge clk);
  endtask

  task automatic run_case(input int seed, input int snr, input int es, input int el,
                          input int iters, input bit final_pass, input string tag,
                          input int shift = 0, input int mode = 0, input int spread = 0);
    int lba = $urandom();
    load_case(seed, snr, es, el, lba);
    if (mode != 0) load_image(seed, mode, spread);
    start_pass(iters, final_pass, lba, 1'b0, shift);
    wait_done(tag);
    check_pass(iters, final_pass, tag, shift);
  endtask

  // A pass whose last local iteration ends on a codeword before the clean-layer
  // rule could stop it has converged, after the write-out of a non-final pass
  task automatic sat_case(input int seed, input int snr, input int iters, input bit final_pass,
                          input int lba, input int told_lba, input string tag);
    load_case(seed, snr, 0, 0, lba);
    ldpc_set_lba(told_lba);
    start_pass(iters, final_pass, told_lba, 1'b0);
    wait_done(tag);
    check_pass(iters, final_pass, tag);
    if (ldpc_ref_result(6) != 0 || ldpc_ref_result(5) != 0) begin
      fail($sformatf("%s: the case does not end on an unstopped codeword", tag));
    end
    if (!done_ok || done_unsat != 12'd0 || int'(done_used) != iters) begin
      fail($sformatf(
           "%s: ok=%0d unsat=%0d used=%0d, expected a converged pass using %0d",
           tag,
           done_ok,
           done_unsat,
           done_used,
           iters
           ));
    end
    if (done_crc !== (lba == told_lba)) begin
      fail($sformatf(
           "%s: crc_ok=%0d with the LBA %0s",
           tag,
           done_crc,
           (lba == told_lba) ? "written" : "changed"
           ));
    end
    if (dx_count != (final_pass ? 0 : COLS)) begin
      fail($sformatf("%s: %0d dx columns", tag, dx_count));
    end
  endtask

  // Abort after a given number of cycles, then run the same sector again
  task automatic abort_case(input int seed, input int snr, input int after, input bit restart_now,
                            input string tag, input int shift = 0);
    int lba = $urandom();
    int iters = $urandom_range(6, 2);
    load_case(seed, snr, 0, 0, lba);
    if (shift != 0) load_image(seed, 2, 6);
    start_pass(iters, 1'b0, lba, 1'b0, shift);
    repeat (after) begin
      @(posedge clk);
      if (done_seen) break;
    end
    if (done_seen) begin
      @(posedge clk);
      check_pass(iters, 1'b0, {tag, " (done before abort)"}, shift);
      restore_slot();
      start_pass(iters, 1'b0, lba, 1'b0, shift);
    end else begin
      n_abort++;
      if (restart_now) begin
        start_pass(iters, 1'b0, lba, 1'b1, shift);
        restore_slot();
      end else begin
        @(posedge clk);
        dj_abort <= 1'b1;
        @(posedge clk);
        dj_abort <= 1'b0;
        repeat ($urandom_range(
            20, 1
        )) begin
          @(posedge clk);
          if (dw_vld || dx_vld) fail({tag, ": write-out after the abort"});
          if (dj_done) fail({tag, ": dj_done after the abort"});
        end
        restore_slot();
        start_pass(iters, 1'b0, lba, 1'b0, shift);
      end
    end
    wait_done(tag);
    check_pass(iters, 1'b0, tag, shift);
  endtask

  // Abort a few cycles into the extrinsic write-out of a failing pass
  task automatic abort_writeout(input int seed, input bit restart_now, input string tag,
                                input int shift = 0);
    int lba = $urandom();
    load_case(seed, 300, 0, 0, lba);
    if (shift != 0) load_image(seed, 1, 0);
    start_pass(2, 1'b0, lba, 1'b0, shift);
    while (!(dx_vld && dx_rdy)) @(posedge clk);
    repeat ($urandom_range(30, 0)) @(posedge clk);
    n_abort++;
    if (restart_now) begin
      start_pass(2, 1'b0, lba, 1'b1, shift);
      restore_slot();
    end else begin
      dj_abort <= 1'b1;
      @(posedge clk);
      dj_abort <= 1'b0;
      @(posedge clk);
      restore_slot();
      repeat ($urandom_range(
          20, 1
      )) begin
        @(posedge clk);
        if (dw_vld || dx_vld) fail({tag, ": write-out after the abort"});
      end
      start_pass(2, 1'b0, lba, 1'b0, shift);
    end
    wait_done(tag);
    check_pass(2, 1'b0, tag, shift);
  endtask

  // Reset in mid-pass, then a start in the first cycle after reset ends
  task automatic reset_case(input int seed, input int after, input string tag);
    int lba = $urandom();
    load_case(seed, 450, 0, 0, lba);
    start_pass(4, 1'b0, lba, 1'b0);
    repeat (after) @(posedge clk);
    rst_n   <= 1'b0;
    sbuf_on <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n   <= 1'b1;
    sbuf_on <= 1'b1;
    restore_slot();
    dj_start <= 1'b1;
    dj_iters <= 4'd4;
    dj_final <= 1'b0;
    dj_shift <= 3'd0;
    dj_lba   <= lba;
    @(posedge clk);
    dj_start <= 1'b0;
    #0.1;
    wait_done(tag);
    check_pass(4, 1'b0, tag);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    int cases;
    int seed;
    int snr;
    string tag;

    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    if (!$value$plusargs("cases=%d", cases)) cases = 12;
    use_model = $test$plusargs("model");
    if (!$value$plusargs("case_seed=%d", seed)) seed = 1;
    void'($urandom(32'd20261220 + seed));
    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    sbuf_on <= 1'b1;
    repeat (2) @(posedge clk);

    // Clean channel, fixed latency, measured load time
    load_case(seed++, 1500, 0, 0, 32'h1234_5678);
    start_pass(4, 1'b0, 32'h1234_5678, 1'b0);
    wait_done("clean");
    check_pass(4, 1'b0, "clean");
    $display("MEASURED ldpc_load_cycles %0d", int'(t_first_read - t_start));
    $display("MEASURED ldpc_last_return_to_first_read %0d", int'(t_first_read - t_last_ret));
    $display("MEASURED ldpc_write_to_first_dw %0d", int'(t_first_dw - t_last_write));
    $display("MEASURED ldpc_dw_cycles %0d", int'(t_last_dw - t_first_dw + 1));
    $display("MEASURED ldpc_last_dw_to_done %0d", int'(done_cycle - t_last_dw));
    if (t_first_read - t_start != LOAD_CYCLES || t_first_read - t_last_ret != LAST_RETURN_TO_READ ||
        t_first_dw - t_last_write != WRITE_TO_FIRST_DW) begin
      fail("clean: load or write-out cycles differ from the latency table");
    end

    // A start in the cycle of dj_done runs the same sector again
    chain <= 1'b1;
    start_pass(4, 1'b0, 32'h1234_5678, 1'b0);
    dj_shift <= 3'd0;
    while (!dj_done) @(posedge clk);
    chain <= 1'b0;
    #0.1;
    wait_done("chained");
    check_pass(4, 1'b0, "chained");

    // Fully erased sector: never converges, every check of odd degree fails
    load_case(seed++, 1500, 0, 36864, 32'h0);
    start_pass(2, 1'b0, 32'h0, 1'b0);
    wait_done("erased");
    check_pass(2, 1'b0, "erased");

    // Noise near the waterfall with erasure spans, random handshakes. Every
    // third pass combines: a shifted write-out over a load image of its own.
    for (int i = 0; i < cases; i++) begin
      int shift;
      int mode;
      gnt_pct = (i % 3 == 0) ? 100 : $urandom_range(100, 40);
      rdy_pct = (i % 4 == 0) ? 100 : $urandom_range(100, 30);
      lat_min = (i % 2 == 0) ? 3 : 1;
      lat_max = (i % 2 == 0) ? 3 : 5;
      shift = (i % 3 == 1) ? $urandom_range(SHIFT_MAX, 1) : 0;
      mode = (i % 3 == 1) ? $urandom_range(2, 1) : 0;
      snr = 425 + 25 * (i % 4);
      tag = $sformatf("case %0d snr %0d shift %0d", i, snr, shift);
      run_case(seed++, snr, $urandom_range(36000, 0), (i % 3 == 0) ? $urandom_range(800, 0) : 0,
               $urandom_range(8, 3), (i % 5 == 4), tag, shift, mode, $urandom_range(12, 1));
    end
    gnt_pct = 100;
    rdy_pct = 100;
    lat_min = 3;
    lat_max = 3;

    // Every shift on a failing pass, over any 6-bit words and over a load
    // image near the channel LLRs
    for (int k = 0; k <= SHIFT_MAX; k++) begin
      run_case(seed++, 300, 0, 0, 2, 1'b0, $sformatf("shift %0d, any words", k), k, 1);
      run_case(seed++, 350, 0, 0, 3, 1'b0, $sformatf("shift %0d, near image", k), k, 2, 8);
    end

    // A clean sector decoded under the wrong LBA converges with a CRC mismatch
    load_case(seed++, 1500, 0, 0, 32'h0000_7000);
    ldpc_set_lba(32'h0000_7001);
    start_pass(4, 1'b0, 32'h0000_7001, 1'b0);
    wait_done("wrong lba");
    check_pass(4, 1'b0, "wrong lba");
    if (!done_ok || done_crc) fail("wrong lba: expected a converged pass with a CRC mismatch");

    // Codeword at the end of the last local iteration, without a rule stop
    sat_case(9101, 450, 3, 1'b0, 9101, 9101, "unstopped codeword");
    sat_case(9101, 450, 3, 1'b1, 9101, 9101, "unstopped codeword, final");
    sat_case(9101, 450, 3, 1'b0, 9101, 9102, "unstopped codeword, wrong lba");

    // Failing passes: extrinsic write-out, final pass, a zero iteration limit
    run_case(seed++, 300, 0, 0, 2, 1'b0, "fail extrinsic");
    $display("MEASURED ldpc_drain_cycles %0d", int'(t_last_write - t_last_rd));
    $display("MEASURED ldpc_write_to_first_dx %0d", int'(t_first_dx - t_last_write));
    $display("MEASURED ldpc_dx_cycles %0d", int'(t_last_dx - t_first_dx + 1));
    $display("MEASURED ldpc_last_dx_to_sweep %0d", int'(t_swp_start - t_last_dx));
    $display("MEASURED ldpc_sweep_to_done %0d", int'(done_cycle - t_swp_start));
    if (t_first_dx - t_last_write != WRITE_TO_FIRST_DX || t_last_dx - t_first_dx + 1 != COLS ||
        t_swp_start - t_last_dx != LAST_DX_TO_SWEEP || done_cycle - t_swp_start != SWEEP_TO_DONE)
        begin
      fail("fail extrinsic: write-out or sweep cycles differ from the latency table");
    end

    // Write-out under the sector buffer's port rules, at return latencies of
    // 2 and 3: the extra cycle must not slow the extrinsic columns
    begin
      int span[2][2];
      int case_seed;
      case_seed = seed++;
      for (int m = 0; m < 2; m++) begin
        for (int l = 0; l < 2; l++) begin
          port_mode = m + 1;
          lat_min   = 2 + l;
          lat_max   = 2 + l;
          run_case(case_seed, 300, 0, 0, 2, 1'b0, $sformatf(
                   "port rule %0d, latency %0d", port_mode, lat_min), 2, 1);
          span[m][l] = int'(t_last_dx - t_first_dx + 1);
        end
      end
      port_mode = 0;
      lat_min   = 3;
      lat_max   = 3;
      $display("MEASURED ldpc_dx_cycles_alone %0d (latency 2: %0d)", span[0][1], span[0][0]);
      $display("MEASURED ldpc_dx_cycles_round %0d (latency 2: %0d)", span[1][1], span[1][0]);
      if (span[0][1] != span[0][0] || span[1][1] != span[1][0]) begin
        fail("the write-out is slower at a return latency of 3");
      end
      if (span[1][1] > (COLS - 1) * ROUND + 1) begin
        fail($sformatf("write-out takes %0d cycles in the port round", span[1][1]));
      end
    end

    gnt_pct = 70;
    rdy_pct = 60;
    lat_min = 1;
    lat_max = 4;
    gnt_pct = 70;
    rdy_pct = 60;
    lat_min = 1;
    lat_max = 4;
    run_case(seed++, 300, 0, 0, 3, 1'b1, "fail final");
    run_case(seed++, 350, 100, 600, 0, 1'b0, "fail zero iters");
    run_case(seed++, 300, 0, 0, 15, 1'b1, "fail fifteen iters");
    run_case(seed++, 1500, 0, 0, 1, 1'b0, "clean one iter");

    // Aborts at random cycles, with and without a start in the same cycle
    for (int i = 0; i < 4; i++) begin
      abort_case(seed++, 450, $urandom_range(1800, 0), i[0], $sformatf("abort %0d", i),
                 i[1] ? $urandom_range(SHIFT_MAX, 1) : 0);
    end
    abort_writeout(seed++, 1'b1, "abort in write-out, restart", 3);
    abort_writeout(seed++, 1'b0, "abort in write-out");

    // Reset in mid-pass
    gnt_pct = 100;
    rdy_pct = 100;
    lat_min = 3;
    lat_max = 3;
    reset_case(seed++, 700, "reset");

    // Summary
    $display(
        "LDPC passes %0d: converged %0d (to the sent word %0d), failed %0d, extrinsic %0d, aborts %0d",
        n_pass, n_conv, n_sent, n_fail, n_xout, n_abort);
    $display("LDPC passes converged on the last iteration without a rule stop: %0d", n_sat);
    $display("LDPC passes compared with the reference model: %0d (extrinsics %0d)", n_model,
             n_model_dx);
    $display("LDPC extrinsic passes by shift: %0d %0d %0d %0d %0d, over a load image %0d",
             n_shift_x[0], n_shift_x[1], n_shift_x[2], n_shift_x[3], n_shift_x[4], n_image_x);
    $display("LDPC extrinsics at the clamp %0d, scaled APPs past the subtractor's range %0d",
             n_clamp_bits, n_sat_bits);
    $display("LDPC requests granted: loads %0d, own re-reads %0d", n_req_load, n_req_own);
    if (n_model_sat != 0) begin
      $display("LDPC passes the model reports failed with every check satisfied: %0d", n_model_sat);
    end
    if (use_model && n_model != n_pass) fail("not every pass was compared with the model");
    for (int k = 1; k < 16; k++) if (hist[k] != 0) $display("  iterations %0d: %0d", k, hist[k]);
    $display("MEASURED ldpc_cycles_per_iteration %0d 300", iter_max);
    if (iter_samples == 0) fail("no local iteration was measured");
    if (iter_max >= 300 || iter_min != iter_max) begin
      fail($sformatf("cycles per iteration %0d to %0d", iter_min, iter_max));
    end
    if (n_conv == 0 || n_fail == 0 || n_xout == 0 || n_sat == 0) begin
      fail("a pass outcome was not exercised");
    end
    for (int k = 0; k <= SHIFT_MAX; k++) begin
      if (n_shift_x[k] == 0) fail($sformatf("no extrinsic write-out with shift %0d", k));
    end
    if (n_image_x == 0 || n_sat_bits == 0 || n_clamp_bits == 0) begin
      fail("the load image, the saturated scaling or the clamp was not reached");
    end
    if (n_req_load == 0 || n_req_own == 0) fail("a request kind was not exercised");
    if (use_model && n_model_dx == 0) fail("no extrinsics were compared with the model");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    wait (cycle > limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

endmodule
