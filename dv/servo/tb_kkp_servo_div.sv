// ============================================================================
// tb_kkp_servo_div.sv : PES divider against integer division
// ============================================================================

module tb_kkp_servo_div;

  localparam int TAG_W = 16;
  localparam int STAGES = 14;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_vld = 1'b0;
  logic [     39:0] in_dividend = '0;
  logic [     28:0] in_divisor = '0;
  logic [TAG_W-1:0] in_tag = '0;
  wire              out_vld;
  wire  [     12:0] out_quotient;
  wire  [TAG_W-1:0] out_tag;

  kkp_servo_div #(
      .TAG_W(TAG_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_vld      (in_vld),
      .in_dividend (in_dividend),
      .in_divisor  (in_divisor),
      .in_tag      (in_tag),
      .out_vld     (out_vld),
      .out_quotient(out_quotient),
      .out_tag     (out_tag)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Operands as the PES stages form them
  // ---------------------------------------------------------------------------
  typedef struct {
    longint dividend;
    longint divisor;
    int     tag;
  } op_t;

  op_t    sent                          [$];
  int     errors = 0;
  int     checks = 0;
  int     exact = 0;
  longint rng = 64'h2545_F491_4F6C_DD1D;

  function automatic longint next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng & 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // Numerator at most the sum, as the amplitudes guarantee
  function automatic op_t make_op(input int kind, input int tag);
    op_t    op;
    longint sum;
    longint num;
    sum = 1 + next_rand() % ((64'd1 << 28) - 1);
    case (kind)
      0: num = next_rand() % (sum + 1);
      1: num = sum;
      2: num = 0;
      3: begin
        // S = 8192 t and N = t (2 j + 1) divide exactly, so a stage sees a
        // trial equal to the divisor
        longint t;
        t   = 1 + next_rand() % 32767;
        sum = 8192 * t;
        num = t * (2 * (next_rand() % 4096) + 1);
      end
      default: begin
        sum = 1 + next_rand() % 64;
        num = next_rand() % (sum + 1);
      end
    endcase
    // a difference of two amplitudes stays below 2^26
    if (num > (64'd1 << 26) - 1) num = (64'd1 << 26) - 1;
    op.dividend = 8192 * num + sum;
    op.divisor  = 2 * sum;
    op.tag      = tag;
    return op;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_vld) begin
      op_t    op;
      longint expected;
      op = sent.pop_front();
      expected = op.dividend / op.divisor;
      checks++;
      if (op.dividend % op.divisor == 0) exact++;
      if (out_quotient !== 13'(expected) || out_tag !== TAG_W'(op.tag)) begin
        errors++;
        $error("%0d / %0d: quotient %0d tag %0h, expected %0d tag %0h", op.dividend, op.divisor,
               out_quotient, out_tag, expected, op.tag);
      end
    end
  end

  initial begin
    int total;
    if (!$value$plusargs("ops=%d", total)) total = 20000;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < total; i++) begin
      op_t op;
      @(negedge clk);
      in_vld = (next_rand() % 4) != 0;
      if (in_vld) begin
        op          = make_op(int'(next_rand() % 5), i);
        in_dividend = 40'(op.dividend);
        in_divisor  = 29'(op.divisor);
        in_tag      = TAG_W'(i);
        sent.push_back(op);
      end
    end
    @(negedge clk);
    in_vld = 1'b0;
    repeat (STAGES + 4) @(posedge clk);
    if (sent.size() != 0) begin
      errors++;
      $error("%0d quotients never left", sent.size());
    end
    if (exact < 100) begin
      errors++;
      $error("too few exact quotients: %0d", exact);
    end
    $display("servo divider: %0d quotients checked, %0d exact", checks, exact);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
