// ============================================================================
// tb_kkp_fifo.sv : FIFO test with backpressure and resets
// ============================================================================

module fifo_harness #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter int SEED  = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic stop,
    output int   moved,
    output int   errors
);

  logic                       in_vld;
  logic                       in_rdy;
  logic [          WIDTH-1:0] in_data;
  logic                       out_vld;
  logic                       out_rdy;
  logic [          WIDTH-1:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] level;

  kkp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (in_vld),
      .in_rdy  (in_rdy),
      .in_data (in_data),
      .out_vld (out_vld),
      .out_rdy (out_rdy),
      .out_data(out_data),
      .level   (level)
  );

  // Reference queue
  logic [WIDTH-1:0] model[$];
  int push_pct;
  int pop_pct;
  int phase_cycles;
  bit first_after_reset;

  initial begin
    void'($urandom(SEED));
    moved = 0;
    errors = 0;
    in_vld = 0;
    in_data = '0;
    out_rdy = 0;
    push_pct = 50;
    pop_pct = 50;
    phase_cycles = 0;
  end

  always @(negedge rst_n) begin
    model.delete();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_rdy || out_vld) begin
        $error("fifo %0dx%0d: port open in reset", WIDTH, DEPTH);
        errors++;
      end
      first_after_reset <= 1'b1;
    end else begin
      // Transfers of this edge
      if (in_vld && in_rdy) begin
        model.push_back(in_data);
      end
      if (out_vld && out_rdy) begin
        if (model.size() == 0) begin
          $error("fifo %0dx%0d: data out of an empty model", WIDTH, DEPTH);
          errors++;
        end else begin
          if (out_data !== model[0]) begin
            $error("fifo %0dx%0d: got %h expected %h", WIDTH, DEPTH, out_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
          moved++;
        end
      end
      if (level != model.size() - ((in_vld && in_rdy) ? 1 : 0) + ((out_vld && out_rdy) ? 1 : 0)) begin
        $error("fifo %0dx%0d: level %0d, model %0d", WIDTH, DEPTH, level, model.size());
        errors++;
      end
      first_after_reset <= 1'b0;
    end

    // Traffic phases: fill, drain, random
    if (phase_cycles == 0) begin
      phase_cycles = $urandom_range(20, 200);
      case ($urandom_range(
          0, 3
      ))
        0: begin
          push_pct = 90;
          pop_pct  = 10;
        end
        1: begin
          push_pct = 10;
          pop_pct  = 90;
        end
        2: begin
          push_pct = 100;
          pop_pct  = 100;
        end
        default: begin
          push_pct = 50;
          pop_pct  = 50;
        end
      endcase
    end
    phase_cycles--;

    // Valid is held until taken; first cycle after reset always offers data
    if (!(in_vld && !in_rdy) || !rst_n) begin
      in_vld  <= !stop && (first_after_reset || ($urandom_range(1, 100) <= push_pct));
      in_data <= WIDTH'({$urandom(), $urandom()});
    end
    out_rdy <= first_after_reset || ($urandom_range(1, 100) <= pop_pct);
  end

endmodule

module tb_kkp_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stop = 1'b0;
  int moved[3];
  int errors[3];
  int cycles;

  always #5 clk = ~clk;

  fifo_harness #(
      .WIDTH(16),
      .DEPTH(4),
      .SEED (11)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .moved (moved[0]),
      .errors(errors[0])
  );

  fifo_harness #(
      .WIDTH(9),
      .DEPTH(5),
      .SEED (12)
  ) u_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .moved (moved[1]),
      .errors(errors[1])
  );

  fifo_harness #(
      .WIDTH(40),
      .DEPTH(150),
      .SEED (13)
  ) u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .moved (moved[2]),
      .errors(errors[2])
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic, then an access in the first cycle after it
    repeat (cycles / 2) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (cycles / 2) @(posedge clk);

    // Drain
    stop = 1'b1;
    repeat (2000) @(posedge clk);
    for (int i = 0; i < 3; i++) begin
      $display("harness %0d: %0d words moved, %0d errors", i, moved[i], errors[i]);
      if (moved[i] < cycles / 10) $error("harness %0d: too little traffic", i);
    end
    if (u_small.model.size() != 0 || u_odd.model.size() != 0 || u_ram.model.size() != 0)
      $error("data left in a FIFO after the drain");
    if (errors[0] + errors[1] + errors[2] == 0 && moved[0] >= cycles / 10 &&
        moved[1] >= cycles / 10 && moved[2] >= cycles / 10 &&
        u_small.model.size() == 0 && u_odd.model.size() == 0 && u_ram.model.size() == 0)
      $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * 1000000);
    $fatal(1, "watchdog");
  end

endmodule
