// ============================================================================
// tb_kkp_gl_reset.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module tb_kkp_gl_reset #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    /* verilator lint_off UNUSEDPARAM */  // taken so that both builds share one command line
    parameter integer SLOTS   = 4
    /* verilator lint_on UNUSEDPARAM */
);

  localparam integer ADC_W        = READERS * LANES * 8;
  localparam integer CLK_HALF     = 1500;
  localparam integer PCLK_PERIOD  = 10007;
  localparam integer RESET_CLKS   = 40;
  localparam integer RESET_PCLKS  = 8;
  localparam integer WATCH_CLKS   = 3000;
  localparam integer APB_LIMIT    = 200;
  localparam integer CLK_CONTROLS = 7;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  reg clk;
  reg pclk;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(1234);
    forever begin
      #(PCLK_PERIOD / 2) pclk = 1'b1;
      #(PCLK_PERIOD - PCLK_PERIOD / 2) pclk = 1'b0;
    end
  end

  // ==========================================================================
  // Netlist, with every stream idle
  // ==========================================================================
  reg         rst_n;
  reg         presetn;
  reg  [11:0] paddr;
  reg         psel;
  reg         penable;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        s_cmd_tready;
  wire        m_stat_tvalid;
  wire [63:0] m_stat_tdata;
  wire        m_rdata_tvalid;
  wire [63:0] m_rdata_tdata;
  wire        m_rdata_tlast;
  wire        s_wdata_tready;
  wire        m_nrz_valid;
  wire [ 7:0] m_nrz_data;
  wire [15:0] m_nrz_pcomp;
  wire        m_servo_tvalid;
  wire [63:0] m_servo_tdata;
  wire        m_servo_tlast;
  wire        irq;

  kkp_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pclk          (pclk),
      .presetn       (presetn),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (1'b0),
      .pwdata        (32'h0),
      .pstrb         (4'h0),
      .pprot         (3'b000),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .adc_vld       (1'b0),
      .adc_smp       ({ADC_W{1'b0}}),
      .rd_gate       (1'b0),
      .wr_gate       (1'b0),
      .servo_gate    (1'b0),
      .s_cmd_tvalid  (1'b0),
      .s_cmd_tready  (s_cmd_tready),
      .s_cmd_tdata   (64'h0),
      .m_stat_tvalid (m_stat_tvalid),
      .m_stat_tready (1'b1),
      .m_stat_tdata  (m_stat_tdata),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(1'b1),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .s_wdata_tvalid(1'b0),
      .s_wdata_tready(s_wdata_tready),
      .s_wdata_tdata (64'h0),
      .s_wdata_tlast (1'b0),
      .m_nrz_valid   (m_nrz_valid),
      .m_nrz_ready   (1'b1),
      .m_nrz_data    (m_nrz_data),
      .m_nrz_pcomp   (m_nrz_pcomp),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(1'b1),
      .m_servo_tdata (m_servo_tdata),
      .m_servo_tlast (m_servo_tlast),
      .irq           (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Ports held low while rst_n is low, then irq, which is known only once
  // both resets have ended
  wire [CLK_CONTROLS-1:0] clk_controls = {
    irq, m_servo_tvalid, m_nrz_valid, s_wdata_tready, m_rdata_tvalid, m_stat_tvalid, s_cmd_tready
  };

  function automatic string clk_control_name(input integer index);
    case (index)
      0:       return "s_cmd_tready";
      1:       return "m_stat_tvalid";
      2:       return "m_rdata_tvalid";
      3:       return "s_wdata_tready";
      4:       return "m_nrz_valid";
      5:       return "m_servo_tvalid";
      default: return "irq";
    endcase
  endfunction

  integer errors;
  integer clk_checks;
  integer pclk_checks;
  bit     in_reset;
  bit     clk_watch;
  bit     watch;

  // In reset: known and low, from the second edge on
  integer clk_reset_edges;
  always @(posedge clk) begin
    if (in_reset && !rst_n) begin
      clk_reset_edges = clk_reset_edges + 1;
      if (clk_reset_edges >= 2) begin
        for (int index = 0; index < CLK_CONTROLS - 1; index++) begin
          if (clk_controls[index] !== 1'b0) begin
            errors++;
            $error("%s is %b in clk reset, edge %0d", clk_control_name(index), clk_controls[index],
                   clk_reset_edges);
          end
        end
      end
    end
  end

  integer pclk_reset_edges;
  always @(posedge pclk) begin
    if (in_reset && !presetn) begin
      pclk_reset_edges = pclk_reset_edges + 1;
      if (pclk_reset_edges >= 2 && pready !== 1'b0) begin
        errors++;
        $error("pready is %b in pclk reset, edge %0d", pready, pclk_reset_edges);
      end
    end
  end

  // After reset: known at every edge, from the first after rst_n rises, and
  // irq from the first after both resets
  integer clk_after;
  always @(posedge clk) begin
    if (clk_watch) begin
      clk_after = clk_after + 1;
      clk_checks++;
      for (int index = 0; index < CLK_CONTROLS; index++) begin
        if (index == CLK_CONTROLS - 1 && !watch) continue;
        if (clk_controls[index] !== 1'b0 && clk_controls[index] !== 1'b1) begin
          errors++;
          $error("%s is %b in cycle %0d after reset", clk_control_name(index), clk_controls[index],
                 clk_after);
        end
      end
    end
  end

  integer pclk_after;
  always @(posedge pclk) begin
    if (watch) begin
      pclk_after = pclk_after + 1;
      pclk_checks++;
      if (pready !== 1'b0 && pready !== 1'b1) begin
        errors++;
        $error("pready is %b in pclk cycle %0d after reset", pready, pclk_after);
      end
      if (pready === 1'b1 && pslverr !== 1'b0 && pslverr !== 1'b1) begin
        errors++;
        $error("pslverr is %b with pready in pclk cycle %0d after reset", pslverr, pclk_after);
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Both resets start low with every register unknown. The clk reset ends
  // first, and an APB read is offered in the first pclk cycle after presetn
  // rises, which must complete with known data.
  integer    waited;
  bit [31:0] read_data;

  initial begin
    errors           = 0;
    clk_checks       = 0;
    pclk_checks      = 0;
    clk_reset_edges  = 0;
    pclk_reset_edges = 0;
    clk_after        = 0;
    pclk_after       = 0;
    clk_watch        = 1'b0;
    watch            = 1'b0;
    in_reset         = 1'b1;
    rst_n            = 1'b0;
    presetn          = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    paddr            = 12'h000;

    repeat (RESET_CLKS) @(posedge clk);
    @(negedge clk);
    rst_n     = 1'b1;
    clk_watch = 1'b1;
    while (pclk_reset_edges < RESET_PCLKS) @(posedge pclk);
    @(negedge pclk);
    presetn  = 1'b1;
    in_reset = 1'b0;
    watch    = 1'b1;

    // Read of the first register in the first cycle after the reset
    @(posedge pclk);
    psel  <= 1'b1;
    paddr <= 12'h000;
    @(posedge pclk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge pclk);
      waited++;
    end while (pready !== 1'b1 && waited < APB_LIMIT);
    read_data = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
    if (pready !== 1'b1) begin
      errors++;
      $error("APB read after reset not complete in %0d pclk cycles", APB_LIMIT);
    end else if ((^read_data) === 1'bx) begin
      errors++;
      $error("APB read after reset returned %h", read_data);
    end

    while (clk_after < WATCH_CLKS) @(posedge clk);
    $display("[tb] reset from unknown state: %0d clk and %0d pclk checks after reset, %0d errors",
             clk_checks, pclk_checks, errors);
    if (errors == 0 && clk_checks >= WATCH_CLKS) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
