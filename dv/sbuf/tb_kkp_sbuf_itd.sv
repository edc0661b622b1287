// ============================================================================
// tb_kkp_sbuf_itd.sv : iterative detector feed testbench
// ============================================================================

`timescale 1ns / 1ps

`ifndef KKP_ITD_LANES
`define KKP_ITD_LANES 8
`endif

module tb_kkp_sbuf_itd;

  localparam int LANES = `KKP_ITD_LANES;
  localparam int SMP_WORDS = (LANES == 8) ? 2344 : 4688;
  localparam int SMP_AW = $clog2(SMP_WORDS);
  localparam int LAT = (LANES == 8) ? 128 : 148;
  localparam int COLS = 96;
  localparam int ROWS = 384;
  localparam int COL_W = ROWS * 6;

  localparam int F_TGT = 0;
  localparam int F_ALIGN0 = 1;
  localparam int F_ALIGN1 = 2;
  localparam int F_LEN0 = 3;
  localparam int F_LEN1 = 4;
  localparam int F_SPLIT = 5;
  localparam int F_BYTES = 6;

  typedef enum int {
    MODE_FULL,
    MODE_RAND,
    MODE_ABORT,
    MODE_RESET,
    MODE_DROUGHT
  } mode_t;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sdet_seed(int seed);
  import "DPI-C" function int sdet_rand(int range);
  import "DPI-C" function void sdet_ref_reset();
  import "DPI-C" function void sdet_ref_write(
    int idx,
    int data
  );
  import "DPI-C" function void itd_job_new(
    int kind,
    int lanes
  );
  import "DPI-C" function int itd_get(int field);
  import "DPI-C" function int itd_smp(
    int f,
    int b
  );
  import "DPI-C" function int itd_era(
    int f,
    int b
  );
  import "DPI-C" function int itd_prior(
    int f,
    int b
  );
  import "DPI-C" function int itd_llr(
    int f,
    int b
  );
  import "DPI-C" function void itd_region(
    int col,
    int row,
    int value
  );
  import "DPI-C" function void itd_prepare();
  import "DPI-C" function void itd_obs(
    int f,
    int b,
    int llr
  );
  import "DPI-C" function void itd_finish(int observed);
  import "DPI-C" function int itd_expect(
    int col,
    int row
  );
  import "DPI-C" function int itd_placed(int col);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;

  logic                it_start = 1'b0;
  logic [         1:0] it_slot = '0;
  logic                it_abort = 1'b0;
  wire                 it_done;
  wire                 it_busy;
  logic [        23:0] it_desc_tgt = '0;
  logic [        15:0] it_desc_align0 = '0;
  logic [        15:0] it_desc_align1 = '0;
  logic [        15:0] it_desc_len0 = '0;
  logic [        15:0] it_desc_len1 = '0;
  logic                it_desc_split = 1'b0;
  logic [        12:0] it_desc_bytes = '0;

  wire                 sr_en;
  wire  [  SMP_AW-1:0] sr_addr;
  logic [LANES*18-1:0] sr_data;

  wire                 ir_req;
  wire  [         6:0] ir_col;
  logic                ir_gnt = 1'b0;
  logic                ir_vld;
  logic [      2303:0] ir_data;
  wire                 iw_vld;
  wire  [         6:0] iw_col;
  wire  [      2303:0] iw_data;
  logic                iw_rdy = 1'b0;

  wire                 it_pk_vld;
  wire  [         3:0] it_pk_cnt;
  wire  [ LANES*8-1:0] it_pk_smp;
  wire  [   LANES-1:0] it_pk_era;
  wire                 it_pk_sof;
  wire                 it_pk_eof;
  wire  [        23:0] it_tgt;
  wire  [ LANES*6-1:0] it_prior;
  wire                 it_sd_vld;
  wire  [         3:0] it_sd_cnt;
  wire  [ LANES*6-1:0] it_sd_llr;
  wire                 it_sd_sof;
  wire                 it_sd_eof;

  logic                cfg_np_wr = 1'b0;
  logic [        31:0] cfg_np_idx = '0;
  logic [        31:0] cfg_np_data = '0;

  always #1.5 clk = ~clk;

  kkp_sbuf_itd #(
      .LANES (LANES),
      .SMP_AW(SMP_AW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .it_start      (it_start),
      .it_slot       (it_slot),
      .it_abort      (it_abort),
      .it_done       (it_done),
      .it_busy       (it_busy),
      .it_desc_tgt   (it_desc_tgt),
      .it_desc_align0(it_desc_align0),
      .it_desc_align1(it_desc_align1),
      .it_desc_len0  (it_desc_len0),
      .it_desc_len1  (it_desc_len1),
      .it_desc_split (it_desc_split),
      .it_desc_bytes (it_desc_bytes),
      .sr_en         (sr_en),
      .sr_addr       (sr_addr),
      .sr_data       (sr_data),
      .ir_req        (ir_req),
      .ir_col        (ir_col),
      .ir_gnt        (ir_gnt),
      .ir_vld        (ir_vld),
      .ir_data       (ir_data),
      .iw_vld        (iw_vld),
      .iw_col        (iw_col),
      .iw_data       (iw_data),
      .iw_rdy        (iw_rdy),
      .it_pk_vld     (it_pk_vld),
      .it_pk_cnt     (it_pk_cnt),
      .it_pk_smp     (it_pk_smp),
      .it_pk_era     (it_pk_era),
      .it_pk_sof     (it_pk_sof),
      .it_pk_eof     (it_pk_eof),
      .it_tgt        (it_tgt),
      .it_prior      (it_prior),
      .it_sd_vld     (it_sd_vld),
      .it_sd_cnt     (it_sd_cnt),
      .it_sd_llr     (it_sd_llr),
      .it_sd_sof     (it_sd_sof),
      .it_sd_eof     (it_sd_eof)
  );

  kkp_sdet #(
      .LANES(LANES)
  ) u_sdet (
      .clk        (clk),
      .rst_n      (rst_n),
      .pk_vld     (it_pk_vld),
      .pk_cnt     (it_pk_cnt),
      .pk_smp     (it_pk_smp),
      .pk_era     (it_pk_era),
      .pk_sof     (it_pk_sof),
      .pk_eof     (it_pk_eof),
      .eq_tgt     (it_tgt),
      .sd_prior   (it_prior),
      .cfg_np_wr  (cfg_np_wr),
      .cfg_np_idx (cfg_np_idx),
      .cfg_np_data(cfg_np_data),
      .sd_vld     (it_sd_vld),
      .sd_cnt     (it_sd_cnt),
      .sd_llr     (it_sd_llr),
      .sd_sof     (it_sd_sof),
      .sd_eof     (it_sd_eof)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  mode_t  mode = MODE_FULL;
  longint cyc = 0;
  int     errors = 0;
  int     passes_done = 0;
  int     groups_checked = 0;
  longint llr_checked = 0;
  int     timing_checked = 0;
  int     early_aborts = 0;
  int     empty_first = 0;

  bit     pass_live = 0;
  int     job_len            [2];
  int     job_bytes = 0;
  bit     job_split = 0;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Samples region
  // ---------------------------------------------------------------------------
  logic [LANES*18-1:0] smp_mem[SMP_WORDS];

  always @(posedge clk) begin
    if (rst_n && sr_en) begin
      if (sr_addr >= SMP_AW'(SMP_WORDS)) fail("samples read beyond the region");
      sr_data <= smp_mem[sr_addr];
    end else begin
      sr_data <= {(LANES * 18) {1'bx}};
    end
  end

  // ---------------------------------------------------------------------------
  // LLR region and its port
  // ---------------------------------------------------------------------------
  logic [COL_W-1:0] llr_mem          [COLS];
  logic [COL_W-1:0] llr_start        [COLS];
  bit               llr_flag         [COLS];
  logic [COL_W-1:0] rd_p1_data;
  logic [COL_W-1:0] rd_p2_data;
  logic             rd_p1_vld = 1'b0;
  logic             rd_p2_vld = 1'b0;
  bit               wrote_last = 0;
  int               wait_w = 0;
  int               drought = 0;

  assign ir_vld  = rd_p2_vld;
  assign ir_data = rd_p2_data;

  // Column reads see the region at the grant
  always @(posedge clk) begin
    rd_p2_vld  <= rd_p1_vld;
    rd_p2_data <= rd_p1_data;
    rd_p1_vld  <= rst_n && ir_req && ir_gnt;
    rd_p1_data <= llr_flag[ir_col] ? llr_mem[ir_col] : '0;
  end

  // Grants and write ready, by mode
  always @(posedge clk) begin
    wrote_last <= iw_vld && iw_rdy;
    wait_w     <= (iw_vld && !iw_rdy) ? wait_w + 1 : 0;
    case (mode)
      MODE_RAND: begin
        if (drought > 0) begin
          drought <= drought - 1;
          ir_gnt  <= 1'b0;
        end else begin
          ir_gnt <= (sdet_rand(100) < 55);
          if (sdet_rand(400) == 0) drought <= 1 + sdet_rand(24);
        end
        iw_rdy <= (sdet_rand(100) < 40) || (wait_w >= 10);
      end
      // Grants withheld for up to 300 cycles, writes still taken in time
      MODE_DROUGHT: begin
        if (drought > 0) begin
          drought <= drought - 1;
          ir_gnt  <= 1'b0;
        end else begin
          ir_gnt <= (sdet_rand(100) < 50);
          if (sdet_rand(300) == 0) drought <= 40 + sdet_rand(260);
        end
        iw_rdy <= (sdet_rand(100) < 40) || (wait_w >= 10);
      end
      default: begin
        ir_gnt <= !(iw_vld && iw_rdy);
        iw_rdy <= 1'b1;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Column writes
  // ---------------------------------------------------------------------------
  bit     col_written    [COLS];
  int     write_order    [   $];
  longint last_write = 0;

  always @(posedge clk) begin
    if (rst_n && iw_vld && iw_rdy) begin
      if (!pass_live) fail($sformatf("column %0d written outside a pass", iw_col));
      if (iw_col >= 7'd96) fail($sformatf("column %0d out of range", iw_col));
      else begin
        if (col_written[iw_col]) fail($sformatf("column %0d written twice", iw_col));
        col_written[iw_col] = 1;
        llr_mem[iw_col]  <= iw_data;
        llr_flag[iw_col] <= 1'b1;
        write_order.push_back(int'(iw_col));
        last_write = cyc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Presented groups
  // ---------------------------------------------------------------------------
  int     pres_f = -1;
  int     pres_b = 0;
  bit     pres_open = 0;
  bit     close_due = 0;
  longint start_cyc = 0;
  longint first_grp            [2];
  longint last_grp             [2];
  longint prev_grp = 0;
  longint last_sof_cyc = -1000;
  longint prev_sof_cyc = -1000;
  int     gaps = 0;
  int     out_tags             [$];
  bit     out_live             [$];

  function automatic int next_frag(input int f);
    int n;
    n = f + 1;
    while (n < 2 && job_len[n] == 0) n++;
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n && it_start) start_cyc = cyc;
    if (rst_n && it_pk_vld) begin
      if (close_due) begin
        close_due = 0;
        if (!(it_pk_eof && !it_pk_sof && it_pk_cnt == 4'd1 && it_pk_smp == '0
              && it_pk_era == '0 && it_prior == '0))
          fail("closing group after the abort is not a single zero baud with eof");
        pres_open = 0;
      end else if (!pass_live) begin
        fail("group presented outside a pass");
      end else begin
        int cnt;
        if (pres_open && cyc - prev_grp > 3) gaps++;
        prev_grp = cyc;
        if (it_pk_sof) begin
          if (pres_open) fail("fragment start inside an open fragment");
          pres_f = next_frag(pres_f);
          pres_b = 0;
          pres_open = 1;
          if (pres_f < 2) first_grp[pres_f] = cyc;
          if (pres_f == 0) prev_sof_cyc = last_sof_cyc;
          last_sof_cyc = cyc;
          out_tags.push_back(pres_f);
          out_live.push_back(1);
        end
        if (!pres_open || pres_f >= 2) begin
          fail("group outside a fragment");
        end else begin
          cnt = (job_len[pres_f] - pres_b > LANES) ? LANES : job_len[pres_f] - pres_b;
          if (int'(it_pk_cnt) != cnt)
            fail($sformatf("group count %0d, expected %0d", it_pk_cnt, cnt));
          if (it_pk_eof != (pres_b + cnt == job_len[pres_f])) fail("eof flag wrong");
          for (int l = 0; l < LANES; l++) begin
            int smp, era, prior;
            smp   = (l < cnt) ? (itd_smp(pres_f, pres_b + l) & 255) : 0;
            era   = (l < cnt) ? itd_era(pres_f, pres_b + l) : 0;
            prior = (l < cnt) ? (itd_prior(pres_f, pres_b + l) & 63) : 0;
            if (int'(it_pk_smp[l*8+:8]) != smp || int'(it_pk_era[l]) != era
                || int'(it_prior[l*6+:6]) != prior)
              fail($sformatf(
                   "fragment %0d baud %0d: smp %0d era %0d prior %0d, expected %0d %0d %0d",
                   pres_f,
                   pres_b + l,
                   it_pk_smp[l*8+:8],
                   it_pk_era[l],
                   it_prior[l*6+:6],
                   smp,
                   era,
                   prior
                   ));
          end
          pres_b += cnt;
          groups_checked++;
          if (it_pk_eof) begin
            pres_open = 0;
            last_grp[pres_f] = cyc;
          end
        end
      end
    end
    if (rst_n && it_abort) close_due = pres_open;
  end

  // ---------------------------------------------------------------------------
  // Returned LLRs
  // ---------------------------------------------------------------------------
  int     out_f = -1;
  bit     out_ok = 0;
  int     out_b = 0;
  longint last_out = 0;

  always @(posedge clk) begin
    if (rst_n && it_abort) begin
      foreach (out_live[i]) out_live[i] = 0;
      out_ok = 0;
    end
    if (rst_n && it_sd_vld) begin
      if (it_sd_sof) begin
        if (out_tags.size() == 0) begin
          fail("LLR fragment with no fragment presented");
          out_ok = 0;
        end else begin
          out_f  = out_tags.pop_front();
          out_ok = out_live.pop_front();
        end
        out_b = 0;
      end
      if (out_ok && out_f < 2) begin
        for (int l = 0; l < int'(it_sd_cnt); l++) begin
          int llr;
          llr = int'($signed(it_sd_llr[l*6+:6]));
          itd_obs(out_f, out_b + l, llr);
          if (mode != MODE_DROUGHT && llr != itd_llr(out_f, out_b + l))
            fail($sformatf(
                 "fragment %0d baud %0d: detector LLR %0d, reference %0d",
                 out_f,
                 out_b + l,
                 llr,
                 itd_llr(
                     out_f, out_b + l
                 )
                 ));
          llr_checked++;
        end
        if (it_sd_eof) last_out = cyc;
      end
      out_b += int'(it_sd_cnt);
    end
  end

  // ---------------------------------------------------------------------------
  // Pass end checks
  // ---------------------------------------------------------------------------
  task automatic check_region(input bit aborted);
    int n_placed;
    int idx;
    bit zero_phase;
    int prev;
    itd_finish(1);
    for (int c = 0; c < COLS; c++) begin
      bit match;
      match = 1;
      for (int r = 0; r < ROWS; r++) begin
        if (int'($signed(llr_mem[c][r*6+:6])) != itd_expect(c, r)) match = 0;
      end
      if (!aborted) begin
        if (!col_written[c]) fail($sformatf("column %0d not written", c));
        if (!match) fail($sformatf("column %0d holds wrong channel LLRs", c));
      end else if (col_written[c] && !match) begin
        fail($sformatf("column %0d written before the abort holds wrong LLRs", c));
      end else if (!col_written[c] && llr_mem[c] !== llr_start[c]) begin
        fail($sformatf("column %0d changed without a write", c));
      end
    end
    // placed columns rising, then zero columns rising
    zero_phase = 0;
    prev = -1;
    foreach (write_order[i]) begin
      idx = write_order[i];
      if (!itd_placed(idx) && !zero_phase) begin
        zero_phase = 1;
        prev = -1;
      end
      if (zero_phase && itd_placed(idx))
        fail($sformatf("placed column %0d after a zero column", idx));
      if (idx <= prev) fail($sformatf("column %0d written after column %0d", idx, prev));
      prev = idx;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pass driver
  // ---------------------------------------------------------------------------
  // K = 1 and R = 5 in the detector and the reference, again after each reset
  task automatic write_table();
    @(posedge clk);
    cfg_np_wr   <= 1'b1;
    cfg_np_idx  <= 32'd8;
    cfg_np_data <= 32'h51;
    sdet_ref_write(8, 32'h51);
    @(posedge clk);
    cfg_np_wr <= 1'b0;
  endtask

  task automatic load_job(input int kind, input bit fresh_region);
    int base1;
    itd_job_new(kind, LANES);
    job_len[0] = itd_get(F_LEN0);
    job_len[1] = itd_get(F_LEN1);
    if (job_len[0] == 0) empty_first++;
    job_split = itd_get(F_SPLIT) != 0;
    job_bytes = itd_get(F_BYTES);

    // samples: stored bauds by the capture layout, other lanes left random
    for (int w = 0; w < SMP_WORDS; w++) begin
      for (int k = 0; k < LANES * 18; k += 16) smp_mem[w][k+:16] = 16'(sdet_rand(65536));
    end
    base1 = (8 * job_bytes + 304 + 2 * LANES - 1) / (2 * LANES);
    for (int f = 0; f < 2; f++) begin
      for (int b = 0; b < job_len[f]; b++) begin
        int w, j;
        w = (f == 0 ? 0 : base1) + b / (2 * LANES);
        j = b % (2 * LANES);
        smp_mem[w][9*j+:9] = {1'(itd_era(f, b)), 8'(itd_smp(f, b))};
      end
    end

    // region: random extrinsics, some columns never written
    if (fresh_region) begin
      for (int c = 0; c < COLS; c++) begin
        llr_flag[c] = (sdet_rand(10) != 0);
        for (int r = 0; r < ROWS; r++) llr_mem[c][r*6+:6] = 6'(sdet_rand(64));
      end
    end
    for (int c = 0; c < COLS; c++) begin
      llr_start[c] = llr_mem[c];
      for (int r = 0; r < ROWS; r++)
      itd_region(c, r, llr_flag[c] ? int'($signed(llr_mem[c][r*6+:6])) : 0);
    end
    itd_prepare();
  endtask

  // After a reset the pass starts, and the table is written, in the first
  // cycle with the reset released
  bit reset_held = 0;

  // early 1 raises it_abort with it_start, early 2 in the cycle after it
  task automatic start_pass(input int early);
    for (int c = 0; c < COLS; c++) col_written[c] = 0;
    write_order.delete();
    pres_f    = -1;
    pres_open = 0;
    first_grp[0] = 0;
    first_grp[1] = 0;
    @(posedge clk);
    if (reset_held) begin
      reset_held = 0;
      rst_n       <= 1'b1;
      cfg_np_wr   <= 1'b1;
      cfg_np_idx  <= 32'd8;
      cfg_np_data <= 32'h51;
    end
    pass_live      <= 1'b1;
    it_start       <= 1'b1;
    it_abort       <= (early == 1);
    it_slot        <= 2'(sdet_rand(4));
    it_desc_tgt    <= 24'(itd_get(F_TGT));
    it_desc_align0 <= 16'(itd_get(F_ALIGN0));
    it_desc_align1 <= 16'(itd_get(F_ALIGN1));
    it_desc_len0   <= 16'(job_len[0]);
    it_desc_len1   <= 16'(job_len[1]);
    it_desc_split  <= job_split;
    it_desc_bytes  <= 13'(job_bytes);
    @(posedge clk);
    cfg_np_wr     <= 1'b0;
    it_start      <= 1'b0;
    it_abort      <= (early == 2);
    it_desc_tgt   <= 24'(sdet_rand(1 << 24));
    it_desc_len0  <= 16'(sdet_rand(65536));
    it_desc_bytes <= 13'(sdet_rand(8192));
    if (early != 0) begin
      @(posedge clk);
      it_abort  <= 1'b0;
      pass_live <= 1'b0;
    end
  endtask

  // Latencies of the chapter, checked where every grant was given
  task automatic check_timing();
    longint want;
    int     skip;
    // the first group also keeps the detector spacing after the previous one
    if (job_len[0] != 0) begin
      want = start_cyc + 8;
      if (want < prev_sof_cyc + LAT) want = prev_sof_cyc + LAT;
      timing_checked++;
      if (first_grp[0] != want)
        fail($sformatf(
             "first group in cycle s + %0d, expected s + %0d",
             first_grp[0] - start_cyc,
             want - start_cyc
             ));
    end
    if (job_split && job_len[0] != 0 && job_len[1] != 0) begin
      skip = ((8 * job_bytes) % 384) / LANES;
      want = last_grp[0] + 7 + skip;
      if (want < first_grp[0] + LAT) want = first_grp[0] + LAT;
      if (first_grp[1] < want)
        fail($sformatf(
             "fragment 1 starts in e + %0d, earliest e + %0d",
             first_grp[1] - last_grp[0],
             want - last_grp[0]
             ));
      else if (first_grp[1] == want) timing_checked++;
      else
        $display(
            "note: fragment 1 start e + %0d held by a write (earliest e + %0d)",
            first_grp[1] - last_grp[0],
            want - last_grp[0]
        );
    end
  endtask

  longint done_cyc = 0;

  always @(posedge clk) begin
    if (rst_n && it_done) done_cyc = cyc;
  end

  task automatic run_pass(input int kind);
    int     limit;
    longint want;
    bit     aborted;
    longint abort_at;
    int     early;

    early = (mode == MODE_ABORT) ? sdet_rand(6) : 0;
    if (early > 2) early = 0;
    start_pass(early);
    limit   = 30000 * 8 / LANES;
    aborted = 0;
    if (early != 0) begin
      aborted = 1;
      repeat (LAT + 20) begin
        @(posedge clk);
        if (it_busy || it_pk_vld || iw_vld || ir_req || it_done)
          fail("activity after an early abort");
      end
      early_aborts++;
    end
    abort_at = (mode == MODE_ABORT || mode == MODE_RESET) ? cyc + 1 + sdet_rand(limit / 3) : -1;
    while (!aborted && !it_done) begin
      @(posedge clk);
      if (cyc >= start_cyc + limit) begin
        fail("pass did not end");
        break;
      end
      if (cyc == abort_at && !it_done) begin
        if (mode == MODE_ABORT) begin
          it_abort <= 1'b1;
          @(posedge clk);
          it_abort  <= 1'b0;
          pass_live <= 1'b0;
          @(posedge clk);
          if (it_busy) fail("it_busy high after it_abort");
        end else begin
          rst_n <= 1'b0;
          pass_live <= 1'b0;
          repeat (1 + sdet_rand(
              4
          )) begin
            @(posedge clk);
            if (it_busy || it_pk_vld || iw_vld || ir_req) fail("outputs active in reset");
          end
          reset_held = 1;
          last_sof_cyc = -1000;
          close_due = 0;
          out_tags.delete();
          out_live.delete();
          out_ok = 0;
        end
        aborted = 1;
        break;
      end
    end
    if (!aborted) begin
      @(posedge clk);
      pass_live <= 1'b0;
      want = last_out + 5;
      if (last_write + 1 > want) want = last_write + 1;
      if (job_len[0] + job_len[1] == 0) want = done_cyc;
      if (done_cyc != want) fail($sformatf("it_done in cycle %0d, expected %0d", done_cyc, want));
      if (mode != MODE_RAND && mode != MODE_DROUGHT) check_timing();
      passes_done++;
    end
    check_region(aborted);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int passes;
    string mode_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("passes=%d", passes)) passes = 8;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "full";
    case (mode_name)
      "rand": mode = MODE_RAND;
      "abort": mode = MODE_ABORT;
      "reset": mode = MODE_RESET;
      "drought": mode = MODE_DROUGHT;
      default: mode = MODE_FULL;
    endcase
    sdet_seed(seed);
    sdet_ref_reset();

    // A late grant leaves a gap in the packed stream, after which the
    // detector's LLRs are not defined. The columns are then checked against
    // the LLRs that came back, and the detector's own checks are off.
    if (mode == MODE_DROUGHT) begin
      $assertoff(0, tb_kkp_sbuf_itd.u_sdet);
      $assertoff(0, tb_kkp_sbuf_itd.dut.u_kkp_sbuf_itd_chk.a_no_gap);
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    write_table();

    for (int p = 0; p < passes; p++) begin
      bit keep;
      keep = (p > 0) && (mode == MODE_ABORT || mode == MODE_RESET) && (sdet_rand(2) == 0);
      load_job((p < 3) ? (p == 0 ? 1 : p + 2) : 0, !keep);
      if (!reset_held) repeat (sdet_rand(3)) @(posedge clk);
      run_pass(0);
    end

    rst_n <= 1'b1;
    repeat (LAT + 20) @(posedge clk);
    if (mode == MODE_DROUGHT) $display("gaps of more than three cycles in a fragment: %0d", gaps);
    if (mode == MODE_DROUGHT && gaps == 0) fail("no drought reached the packed stream");
    if (mode != MODE_DROUGHT && gaps != 0) fail("gap in the packed stream with grants in time");
    if (mode == MODE_ABORT)
      $display("aborts with it_start or in the next cycle: %0d", early_aborts);
    $display("passes with nothing stored for fragment 0: %0d", empty_first);
    $display(
        "itd %s LANES=%0d: %0d passes ended, %0d groups, %0d LLRs, %0d latencies checked, %0d errors",
        mode_name, LANES, passes_done, groups_checked, llr_checked, timing_checked, errors);
    if (errors == 0 && groups_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
