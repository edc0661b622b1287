// ============================================================================
// tb_kkp_ram.sv : RAM wrapper test against array models
// ============================================================================

module ram_sp_harness #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter int SEED  = 1
) (
    input  logic clk,
    output int   reads,
    output int   errors
);

  logic                     en;
  logic                     we;
  logic [$clog2(DEPTH)-1:0] addr;
  logic [        WIDTH-1:0] wdata;
  logic [        WIDTH-1:0] rdata;

  kkp_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model    [DEPTH];
  bit               known    [DEPTH];
  bit               check_q;
  logic [WIDTH-1:0] expect_q;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = {word, $urandom()};
    return word;
  endfunction

  initial begin
    void'($urandom(SEED));
    reads = 0;
    errors = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    check_q = 0;
    foreach (known[i]) known[i] = 0;
  end

  always @(posedge clk) begin
    if (check_q) begin
      reads++;
      if (rdata !== expect_q) begin
        $error("ram_sp %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata, expect_q);
        errors++;
      end
    end
    check_q <= 1'b0;
    if (en && we) begin
      model[addr] = wdata;
      known[addr] = 1'b1;
    end else if (en && known[addr]) begin
      check_q  <= 1'b1;
      expect_q <= model[addr];
    end
    en    <= ($urandom_range(0, 3) != 0);
    we    <= ($urandom_range(0, 2) == 0);
    addr  <= $clog2(DEPTH)'($urandom_range(0, DEPTH - 1));
    wdata <= random_word();
  end

endmodule

module ram_1r1w_harness #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter int SEED  = 1
) (
    input  logic clk,
    output int   reads,
    output int   errors
);

  logic                     wen;
  logic [$clog2(DEPTH)-1:0] waddr;
  logic [        WIDTH-1:0] wdata;
  logic                     ren;
  logic [$clog2(DEPTH)-1:0] raddr;
  logic [        WIDTH-1:0] rdata;

  kkp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model    [DEPTH];
  bit               known    [DEPTH];
  bit               check_q;
  logic [WIDTH-1:0] expect_q;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = {word, $urandom()};
    return word;
  endfunction

  initial begin
    void'($urandom(SEED));
    reads = 0;
    errors = 0;
    wen = 0;
    ren = 0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    check_q = 0;
    foreach (known[i]) known[i] = 0;
  end

  always @(posedge clk) begin
    int next_raddr;
    int next_waddr;
    if (check_q) begin
      reads++;
      if (rdata !== expect_q) begin
        $error("ram_1r1w %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata, expect_q);
        errors++;
      end
    end
    check_q <= 1'b0;

    // Read sees the memory before this edge's write
    if (ren && known[raddr]) begin
      check_q  <= 1'b1;
      expect_q <= model[raddr];
    end
    if (wen) begin
      model[waddr] = wdata;
      known[waddr] = 1'b1;
    end

    next_raddr = $urandom_range(0, DEPTH - 1);
    next_waddr = $urandom_range(0, DEPTH - 1);
    if (next_waddr == next_raddr) next_waddr = (next_waddr + 1) % DEPTH;
    wen   <= ($urandom_range(0, 2) != 0);
    ren   <= ($urandom_range(0, 2) != 0);
    waddr <= $clog2(DEPTH)'(next_waddr);
    raddr <= $clog2(DEPTH)'(next_raddr);
    wdata <= random_word();
  end

endmodule

module tb_kkp_ram;

  logic clk = 1'b0;
  int reads[6];
  int errors[6];
  int cycles;
  int total_errors;

  always #5 clk = ~clk;

  ram_sp_harness #(
      .WIDTH(8),
      .DEPTH(16),
      .SEED (21)
  ) u_sp_small (
      .clk   (clk),
      .reads (reads[0]),
      .errors(errors[0])
  );

  ram_sp_harness #(
      .WIDTH(256),
      .DEPTH(64),
      .SEED (22)
  ) u_sp_zone (
      .clk   (clk),
      .reads (reads[1]),
      .errors(errors[1])
  );

  ram_sp_harness #(
      .WIDTH(39),
      .DEPTH(300),
      .SEED (23)
  ) u_sp_rows (
      .clk   (clk),
      .reads (reads[2]),
      .errors(errors[2])
  );

  ram_1r1w_harness #(
      .WIDTH(46),
      .DEPTH(32),
      .SEED (24)
  ) u_rf_small (
      .clk   (clk),
      .reads (reads[3]),
      .errors(errors[3])
  );

  ram_1r1w_harness #(
      .WIDTH(100),
      .DEPTH(200),
      .SEED (25)
  ) u_rf_rows (
      .clk   (clk),
      .reads (reads[4]),
      .errors(errors[4])
  );

  ram_1r1w_harness #(
      .WIDTH(2304),
      .DEPTH(96),
      .SEED (26)
  ) u_rf_wide (
      .clk   (clk),
      .reads (reads[5]),
      .errors(errors[5])
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    repeat (cycles) @(posedge clk);
    total_errors = 0;
    for (int i = 0; i < 6; i++) begin
      $display("harness %0d: %0d reads checked, %0d errors", i, reads[i], errors[i]);
      total_errors += errors[i];
      if (reads[i] < cycles / 20) begin
        $error("harness %0d: too few reads checked", i);
        total_errors++;
      end
    end
`ifdef KKP_RAM_TILE_MODEL
    $display("macro tiling model in use");
`endif
    if (total_errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * 1000000);
    $fatal(1, "watchdog");
  end

endmodule
