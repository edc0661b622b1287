// ============================================================================
// tb_kkp_top_apb.svh : APB accesses cut by a reset of clk
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  bit apb_cut;  // each access kind cut by rst_n in every cycle of its span

  initial apb_cut = $test$plusargs("apb_cut");

  // ==========================================================================
  // Access kinds
  // ==========================================================================
  localparam int APB_KINDS      = 4;
  localparam int APB_TIMEOUT_WR = 0;
  localparam int APB_ID_RD      = 1;
  localparam int APB_ZONE_WR    = 2;
  localparam int APB_ZONE_LD    = 3;

  localparam int        APB_CUT_MAX    = 160;           // offsets per kind
  localparam int        APB_CUT_DELAY  = CLK_HALF / 3;  // fall after the clk edge, ps
  localparam int        APB_HOLD_MIN   = 2;
  localparam int        APB_HOLD_MAX   = 12;
  localparam int        APB_READY_CLK  = 3;             // clk side ready after the release
  localparam int        APB_READY_PCLK = 6;
  localparam bit [5:0]  APB_WR_ENTRY   = 6'd21;
  localparam bit [5:0]  APB_LD_ENTRY   = 6'd42;
  localparam bit [31:0] APB_ID_VALUE   = 32'h4B4B_0102;

  string apb_kind_name[APB_KINDS] = '{"TIMEOUT write", "ID read", "ZONE_CMD write", "ZONE_CMD load"};

  int         apb_last      [APB_KINDS];  // last offset whose fall precedes pready
  int         apb_span_min  [APB_KINDS];
  int         apb_span_max  [APB_KINDS];
  int         apb_cuts      [APB_KINDS];
  int         apb_errored   [APB_KINDS];
  bit         apb_reached   [APB_KINDS][APB_CUT_MAX];
  bit         apb_cut_done;
  bit         apb_ld_valid;    // validity of the load entry as ZONE_W0 bit 31 shows it
  bit [255:0] apb_wr_content;  // entry of the write kind before the cut access
  bit [255:0] apb_ld_content;

  initial foreach (apb_last[k]) apb_last[k] = -1;

  // ==========================================================================
  // Zone entries
  // ==========================================================================
  // A valid entry whose unlisted bits (29, 30 and 63:56) are zero, so that a
  // load gives back exactly what was written
  function automatic bit [255:0] apb_entry(input int index);
    bit [255:0] entry;
    bit [31:0]  mix;
    mix          = 32'(index) * 32'h9E37_79B1 + 32'h7F4A_7C15;
    entry[23:0]  = 24'd4473925 + 24'((index * 9973) % 3000000);
    entry[27:24] = 4'(1 + index % 15);
    entry[28]    = index[0];
    entry[30:29] = 2'b00;
    entry[31]    = 1'b1;
    entry[55:32] = mix[23:0];
    entry[63:56] = 8'h00;
    for (int w = 2; w < 8; w++) entry[32*w+:32] = mix ^ {w[7:0], w[7:0], ~w[7:0], w[7:0]};
    return entry;
  endfunction

  task automatic apb_stage(input bit [255:0] entry);
    for (int w = 0; w < 8; w++) reg_write(KKP_R_ZONE_W0 + 12'(4 * w), entry[32*w+:32]);
  endtask

  task automatic apb_staging(output bit [255:0] staged);
    bit [31:0] data;
    for (int w = 0; w < 8; w++) begin
      reg_read(KKP_R_ZONE_W0 + 12'(4 * w), data);
      staged[32*w+:32] = data;
    end
  endtask

  task automatic apb_zone_valid(input bit [5:0] entry, output bit valid);
    bit [31:0] data;
    reg_read(entry < 32 ? KKP_R_ZONE_VLD0 : KKP_R_ZONE_VLD1, data);
    valid = data[entry[4:0]];
  endtask

  // ==========================================================================
  // One access
  // ==========================================================================
  function automatic void apb_kind_bus(input int kind, input bit [31:0] value, output bit write,
                                       output bit [11:0] addr, output bit [31:0] wdata);
    case (kind)
      APB_TIMEOUT_WR: {write, addr, wdata} = {1'b1, KKP_R_TIMEOUT, value};
      APB_ID_RD:      {write, addr, wdata} = {1'b0, KKP_R_ID, 32'h0};
      APB_ZONE_WR:    {write, addr, wdata} = {1'b1, KKP_R_ZONE_CMD, 32'(APB_WR_ENTRY)};
      default:        {write, addr, wdata} = {1'b1, KKP_R_ZONE_CMD, 32'h100 | 32'(APB_LD_ENTRY)};
    endcase
  endfunction

  // An access from the next pclk edge. Offsets count the clk edges after the
  // edge that drives the setup phase. Undisturbed (offset -1), it returns the
  // last offset whose reset would still fall before pready is sampled in the
  // access phase. Otherwise rst_n falls APB_CUT_DELAY after clk edge offset
  // (1 ps after the setup phase is driven for offset 0) and is held low for
  // hold clk edges.
  task automatic apb_cut_access(input int kind, input bit [31:0] value, input int offset,
                                input int hold, output bit [31:0] rdata, output int result,
                                output int last, output bit reached);
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    longint    edges[$];
    longint    ready_at;
    apb_kind_bus(kind, value, write, addr, wdata);
    last    = -1;
    reached = 1'b0;
    fork
      apb_access(write, addr, wdata, rdata, result);
      begin
        // The previous access may still show its access phase in this instant
        wait (psel === 1'b1 && penable === 1'b0);
        if (offset < 0) begin
          fork
            forever begin
              @(posedge clk);
              edges.push_back($time);
            end
          join_none
          wait (penable === 1'b1 && pready === 1'b1);
          ready_at = $time;
          disable fork;
          last = 0;
          foreach (edges[i]) if (edges[i] + APB_CUT_DELAY < ready_at) last = i + 1;
        end else begin
          if (offset == 0) begin
            #1;
          end else begin
            repeat (offset) @(posedge clk);
            #(APB_CUT_DELAY);
          end
          reached = psel === 1'b1 && !(penable === 1'b1 && pready === 1'b1);
          cov_reset.sample(0);
          rst_n = 1'b0;
          repeat (hold) @(posedge clk);
          @(negedge clk);
          rst_n = 1'b1;
        end
      end
    join
  endtask

  // ==========================================================================
  // Undisturbed accesses
  // ==========================================================================
  // Each completes normally with its data, and gives the span of its kind
  task automatic apb_plain(input int kind, input int index);
    bit [31:0]  rdata;
    bit [31:0]  data;
    bit [255:0] staged;
    bit [255:0] expected;
    bit         valid;
    int         result;
    int         last;
    bit         reached;
    bit [31:0]  value;

    value = 32'd1000 + 32'(7 * index);
    if (kind == APB_ZONE_WR) begin
      apb_wr_content = apb_entry(2 * index);
      apb_stage(apb_wr_content);
    end

    apb_cut_access(kind, value, -1, 0, rdata, result, last, reached);
    if (result != APB_OK)
      tb_fail($sformatf("APB cut, %s %0d: an undisturbed access ended with %s",
                        apb_kind_name[kind], index, result == APB_SLVERR ? "PSLVERR" : "a reset"));
    if (apb_last[kind] < 0 || last < apb_span_min[kind]) apb_span_min[kind] = last;
    if (last > apb_span_max[kind]) apb_span_max[kind] = last;
    if (last > apb_last[kind]) apb_last[kind] = last;

    case (kind)
      APB_TIMEOUT_WR: begin
        reg_read(KKP_R_TIMEOUT, data);
        if (data !== value)
          tb_fail($sformatf("APB cut: TIMEOUT reads 0x%08h after a write of 0x%08h", data, value));
      end
      APB_ID_RD: begin
        if (rdata !== APB_ID_VALUE)
          tb_fail($sformatf("APB cut: ID reads 0x%08h, expected 0x%08h", rdata, APB_ID_VALUE));
      end
      APB_ZONE_WR: begin
        apb_zone_valid(APB_WR_ENTRY, valid);
        if (valid !== 1'b1)
          tb_fail($sformatf("APB cut: zone %0d not valid after a completed write", APB_WR_ENTRY));
        for (int w = 0; w < 8; w++) zone_table[APB_WR_ENTRY][32*w+:32] = apb_wr_content[32*w+:32];
      end
      default: begin
        apb_staging(staged);
        expected     = apb_ld_content;
        expected[31] = apb_ld_valid;
        if (staged !== expected)
          tb_fail($sformatf("APB cut: zone %0d loaded as %h, expected %h", APB_LD_ENTRY, staged,
                            expected));
      end
    endcase
  endtask

  // ==========================================================================
  // Cut accesses
  // ==========================================================================
  task automatic apb_cut_one(input int kind, input int offset, input int hold);
    bit [31:0]  rdata;
    bit [31:0]  data;
    bit [255:0] staged;
    bit [255:0] loaded;
    bit [255:0] cut_content;
    bit         valid;
    int         result;
    int         last;
    bit         reached;

    if (kind == APB_ZONE_WR) begin
      cut_content = apb_entry(2 * offset + 1);
      apb_stage(cut_content);
    end

    apb_cut_access(kind, 32'd2000 + 32'(offset), offset, hold, rdata, result, last, reached);
    apb_cuts[kind]++;
    if (reached) apb_reached[kind][offset] = 1'b1;
    if (result != APB_SLVERR || rdata !== 32'h0) begin
      apb_errored[kind]++;
      tb_fail($sformatf("APB cut, %s, reset in clk cycle %0d held %0d: %s, prdata 0x%08h; PSLVERR and zero expected",
                        apb_kind_name[kind], offset, hold,
                        result == APB_OK ? "pslverr low" : result == APB_SLVERR ? "PSLVERR" : "dropped",
                        rdata));
    end

    // The reset clears the zone valid bits
    foreach (zone_table[z]) zone_table[z] = '0;
    apb_ld_valid = 1'b0;

    repeat (APB_READY_CLK) @(posedge clk);
    repeat (APB_READY_PCLK) @(posedge pclk);
    cov_reset.sample(2);

    // Nothing of the cut access after the reset
    case (kind)
      APB_TIMEOUT_WR: begin
        reg_read(KKP_R_TIMEOUT, data);
        if (data !== 32'h0)
          tb_fail($sformatf("APB cut: TIMEOUT reads 0x%08h after a write cut in clk cycle %0d, reset value 0 expected",
                            data, offset));
      end
      APB_ZONE_WR: begin
        apb_zone_valid(APB_WR_ENTRY, valid);
        if (valid !== 1'b0)
          tb_fail($sformatf("APB cut: zone %0d valid after a write cut in clk cycle %0d",
                            APB_WR_ENTRY, offset));
        apb_staging(staged);
        if (staged !== '0)
          tb_fail($sformatf("APB cut: zone staging %h after a write cut in clk cycle %0d, reset value 0 expected",
                            staged, offset));

        // The entry itself is kept, either as before or as written
        apb_access(1'b1, KKP_R_ZONE_CMD, 32'h100 | 32'(APB_WR_ENTRY), data, result);
        if (result != APB_OK) tb_fail("APB cut: a zone load after the reset did not complete");
        apb_staging(loaded);
        if (loaded[31] !== 1'b0 ||
            ({loaded[255:32], loaded[30:0]} !== {apb_wr_content[255:32], apb_wr_content[30:0]} &&
             {loaded[255:32], loaded[30:0]} !== {cut_content[255:32], cut_content[30:0]}))
          tb_fail($sformatf("APB cut: zone %0d loads as %h after a write cut in clk cycle %0d, not valid and %h or %h expected",
                            APB_WR_ENTRY, loaded, offset, apb_wr_content, cut_content));
      end
      APB_ZONE_LD: begin
        apb_staging(staged);
        if (staged !== '0)
          tb_fail($sformatf("APB cut: zone staging %h after a load cut in clk cycle %0d, reset value 0 expected",
                            staged, offset));
      end
      default: ;
    endcase
  endtask

  task automatic apb_cut_kind(input int kind);
    int hold;
    if (kind == APB_ZONE_LD) begin
      apb_ld_content = apb_entry(1001);
      apb_stage(apb_ld_content);
      reg_write(KKP_R_ZONE_CMD, 32'(APB_LD_ENTRY));
      apb_ld_valid = 1'b1;
    end

    apb_plain(kind, 0);
    for (int offset = 0; offset <= apb_last[kind] && offset < APB_CUT_MAX; offset++) begin
      hold = APB_HOLD_MIN + (offset * 5 + kind * 3 + tb_seed) % (APB_HOLD_MAX - APB_HOLD_MIN + 1);
      apb_cut_one(kind, offset, hold);
      apb_plain(kind, offset + 1);
    end

    $display("[tb] APB cut, %s: %0d to %0d clk edges before pready, %0d cuts, %0d of offsets 0 to %0d reached, %0d without PSLVERR and zero data",
             apb_kind_name[kind], apb_span_min[kind], apb_span_max[kind], apb_cuts[kind],
             apb_reached_count(kind), apb_last[kind], apb_errored[kind]);
  endtask

  task automatic apb_cut_run();
    $display("[tb] APB cut: pclk period %0d ps, clk period %0d ps", pclk_period, 2 * CLK_HALF);
    for (int kind = 0; kind < APB_KINDS; kind++) apb_cut_kind(kind);
    apb_cut_done = 1'b1;
  endtask

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int apb_reached_count(input int kind);
    int count;
    count = 0;
    for (int offset = 0; offset <= apb_last[kind] && offset < APB_CUT_MAX; offset++)
      if (apb_reached[kind][offset]) count++;
    return count;
  endfunction

  function automatic int apb_cases_missed();
    int missed;
    missed = 0;
    if (!apb_cut) return 0;
    if (!apb_cut_done) begin
      tb_fail("APB cut: the accesses did not run");
      return 1;
    end
    for (int kind = 0; kind < APB_KINDS; kind++) begin
      if (apb_last[kind] < 0 || apb_last[kind] >= APB_CUT_MAX) begin
        tb_fail($sformatf("APB cut, %s: span of %0d clk edges not measured or too long",
                          apb_kind_name[kind], apb_last[kind]));
        missed++;
        continue;
      end
      for (int offset = 0; offset <= apb_last[kind]; offset++) begin
        if (!apb_reached[kind][offset]) begin
          tb_fail($sformatf("APB cut, %s: no reset fell in clk cycle %0d with the access in flight",
                            apb_kind_name[kind], offset));
          missed++;
        end
      end
    end
    return missed;
  endfunction
