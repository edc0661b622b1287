// ============================================================================
// tb_kkp_cdc_hs.sv : handshake, synchronizer and reset synchronizer test
// ============================================================================

module tb_kkp_cdc_hs;

  localparam int REQ_W = 32;
  localparam int RSP_W = 32;

  logic             src_clk = 1'b0;
  logic             dst_clk = 1'b0;
  logic             src_arst_n = 1'b1;
  logic             dst_arst_n = 1'b1;
  wire              src_rst_n;
  wire              dst_rst_n;

  logic             src_vld;
  wire              src_rdy;
  logic [REQ_W-1:0] src_data;
  wire              src_done;
  wire              src_err;
  wire  [RSP_W-1:0] src_rsp;
  wire              dst_start;
  wire  [REQ_W-1:0] dst_data;
  logic             dst_done;
  logic [RSP_W-1:0] dst_rsp;

  // Source period 17, destination 6 (source no faster than destination)
  always #17 src_clk = ~src_clk;
  always #6 dst_clk = ~dst_clk;

  kkp_rst_sync u_src_rst (
      .clk   (src_clk),
      .arst_n(src_arst_n),
      .rst_n (src_rst_n)
  );

  kkp_rst_sync u_dst_rst (
      .clk   (dst_clk),
      .arst_n(dst_arst_n),
      .rst_n (dst_rst_n)
  );

  kkp_cdc_hs #(
      .REQ_W(REQ_W),
      .RSP_W(RSP_W)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_vld  (src_vld),
      .src_rdy  (src_rdy),
      .src_data (src_data),
      .src_done (src_done),
      .src_err  (src_err),
      .src_rsp  (src_rsp),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_start(dst_start),
      .dst_data (dst_data),
      .dst_done (dst_done),
      .dst_rsp  (dst_rsp)
  );

  function automatic logic [RSP_W-1:0] answer(logic [REQ_W-1:0] request);
    return {request[15:0], request[31:16]} ^ 32'h5A5A_C3C3;
  endfunction

  // ---------------------------------------------------------------------------
  // Destination consumer
  // ---------------------------------------------------------------------------
  int exec_count[int];
  int dst_wait;
  logic [REQ_W-1:0] dst_latched;
  bit dst_busy;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_busy <= 1'b0;
      dst_done <= 1'b0;
    end else begin
      dst_done <= 1'b0;
      if (dst_start) begin
        if (dst_busy) $error("dst_start while busy");
        dst_busy    <= 1'b1;
        dst_latched <= dst_data;
        dst_wait    <= $urandom_range(0, 6);
        exec_count[int'(dst_data)] = exec_count.exists(int'(dst_data)) ?
            exec_count[int'(dst_data)] + 1 : 1;
      end else if (dst_busy && !dst_done) begin
        if (dst_wait == 0) begin
          dst_done <= 1'b1;
          dst_rsp  <= answer(dst_latched);
          dst_busy <= 1'b0;
        end else begin
          dst_wait <= dst_wait - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source driver and checks
  // ---------------------------------------------------------------------------
  int next_id = 1;
  int ok_count = 0;
  int err_count = 0;
  int errors = 0;
  bit outstanding;
  logic [REQ_W-1:0] out_data;
  bit expect_err;

  initial begin
    src_vld = 1'b0;
    src_data = '0;
    outstanding = 0;
    expect_err = 0;
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_vld <= 1'b0;
      outstanding = 0;
      if (src_rdy || src_done) begin
        $error("source port open in reset");
        errors++;
      end
    end else begin
      if (src_done) begin
        if (!outstanding) begin
          $error("completion with nothing outstanding");
          errors++;
        end else if (src_err) begin
          err_count++;
          if (exec_count.exists(int'(out_data)) && exec_count[int'(out_data)] > 1) begin
            $error("request %0d executed twice", out_data);
            errors++;
          end
          if (!expect_err) begin
            $error("request %0d failed with no reset", out_data);
            errors++;
          end
        end else begin
          ok_count++;
          if (!exec_count.exists(int'(out_data)) || exec_count[int'(out_data)] != 1) begin
            $error("request %0d completed but executed %0d times", out_data, exec_count.exists(
                   int'(out_data)) ? exec_count[int'(out_data)] : 0);
            errors++;
          end
          if (src_rsp !== answer(out_data)) begin
            $error("request %0d response %h expected %h", out_data, src_rsp, answer(out_data));
            errors++;
          end
        end
        outstanding = 0;
      end
      if (src_vld && src_rdy) begin
        outstanding = 1;
        out_data = src_data;
        src_vld <= 1'b0;
      end else if (!src_vld && !outstanding && ($urandom_range(0, 3) == 0)) begin
        src_vld  <= 1'b1;
        src_data <= next_id;
        next_id++;
      end
    end
  end

  // Reset synchronizer checks
  always @(src_arst_n or src_rst_n) begin
    #1;
    if (!src_arst_n && src_rst_n) begin
      $error("source reset output high during reset");
      errors++;
    end
  end

  always @(negedge dst_clk) begin
    if (!dst_rst_n && dst_start) begin
      $error("dst_start while the destination is in reset");
      errors++;
    end
  end

  always @(dst_arst_n or dst_rst_n) begin
    #1;
    if (!dst_arst_n && dst_rst_n) begin
      $error("destination reset output high during reset");
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int ok_before;
  int err_before;

  initial begin
    #1 src_arst_n = 1'b0;
    dst_arst_n = 1'b0;
    #100;
    src_arst_n = 1'b1;
    dst_arst_n = 1'b1;

    // Normal traffic
    wait (ok_count >= 300);

    // Source reset while a request is in flight
    for (int i = 0; i < 20; i++) begin
      wait (outstanding);
      repeat ($urandom_range(0, 4)) @(posedge dst_clk);
      #1 src_arst_n = 1'b0;
      #40 src_arst_n = 1'b1;
      // Request offered from the first cycle after the reset ends
      ok_before = ok_count;
      wait (ok_count > ok_before);
    end

    // Destination reset in mid-traffic
    expect_err = 1;
    for (int i = 0; i < 20; i++) begin
      repeat ($urandom_range(5, 60)) @(posedge src_clk);
      #1 dst_arst_n = 1'b0;
      err_before = err_count;
      wait (err_count > err_before);
      repeat ($urandom_range(0, 10)) @(posedge src_clk);
      #1 dst_arst_n = 1'b1;
      ok_before = ok_count;
      wait (ok_count > ok_before);
    end

    // Short destination resets near the request
    for (int i = 0; i < 20; i++) begin
      wait (outstanding);
      repeat ($urandom_range(0, 8)) @(posedge dst_clk);
      #1 dst_arst_n = 1'b0;
      #13 dst_arst_n = 1'b1;
      repeat (200) @(posedge src_clk);
    end
    expect_err = 0;
    ok_before  = ok_count;
    wait (ok_count >= ok_before + 200);

    foreach (exec_count[id]) begin
      if (exec_count[id] > 1) begin
        $error("request %0d executed %0d times", id, exec_count[id]);
        errors++;
      end
    end
    $display("%0d completed, %0d failed while the destination was in reset, %0d errors", ok_count,
             err_count, errors);
    if (errors == 0 && err_count >= 20) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(50 * 1000000);
    $fatal(1, "watchdog");
  end

endmodule
