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
  wire              src_lost;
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
      .src_clk   (src_clk),
      .src_rst_n (src_rst_n),
      .src_vld   (src_vld),
      .src_rdy   (src_rdy),
      .src_data  (src_data),
      .src_done  (src_done),
      .src_err   (src_err),
      .src_rsp   (src_rsp),
      .src_lost  (src_lost),
      .dst_clk   (dst_clk),
      .dst_arst_n(dst_arst_n),
      .dst_rst_n (dst_rst_n),
      .dst_start (dst_start),
      .dst_data  (dst_data),
      .dst_done  (dst_done),
      .dst_rsp   (dst_rsp)
  );

  function automatic logic [RSP_W-1:0] answer(logic [REQ_W-1:0] request);
    return {request[15:0], request[31:16]} ^ 32'h5A5A_C3C3;
  endfunction

  // ---------------------------------------------------------------------------
  // Destination consumer
  // ---------------------------------------------------------------------------
  int exec_count[int];
  realtime start_time[int];
  int fixed_wait = -1;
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
        dst_wait    <= (fixed_wait >= 0) ? fixed_wait : $urandom_range(0, 6);
        exec_count[int'(dst_data)] = exec_count.exists(int'(dst_data)) ?
            exec_count[int'(dst_data)] + 1 : 1;
        start_time[int'(dst_data)] = $realtime;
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
  // Destination reset times
  // ---------------------------------------------------------------------------
  realtime dst_resets[$];
  int dst_edges = 0;

  always @(negedge dst_arst_n) dst_resets.push_back($realtime);
  always @(posedge dst_clk) dst_edges++;

  function automatic bit reset_between(realtime from_time, realtime to_time);
    foreach (dst_resets[i]) begin
      if (dst_resets[i] > from_time && dst_resets[i] < to_time) return 1;
    end
    return 0;
  endfunction

  function automatic realtime last_reset_before(realtime to_time);
    realtime last;
    last = -1.0;
    foreach (dst_resets[i]) begin
      if (dst_resets[i] < to_time) last = dst_resets[i];
    end
    return last;
  endfunction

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

  // Requests at random, or one at a time from the sequence
  bit auto_req = 1;
  bit issue_req = 0;

  // Take and completion of the last request
  realtime edge_time = 0.0;
  realtime take_time;
  int take_dst_edges;
  int edge_dst_edges = 0;
  realtime done_take_time;
  realtime done_edge_time;
  int done_take_dst_edges;
  int done_dst_edges;
  bit done_err;

  // Failed requests and the last reset before each failure
  int failed_id[$];
  realtime failed_reset[$];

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
      // src_done was registered at the previous edge, edge_time
      if (src_done) begin
        done_take_time      = take_time;
        done_take_dst_edges = take_dst_edges;
        done_edge_time      = edge_time;
        done_dst_edges      = edge_dst_edges;
        done_err            = src_err;
        if (!outstanding) begin
          $error("completion with nothing outstanding");
          errors++;
        end else if (src_err) begin
          err_count++;
          failed_id.push_back(int'(out_data));
          failed_reset.push_back(last_reset_before($realtime));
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
          if (reset_between(take_time, edge_time)) begin
            $error("request %0d completed without error after a destination reset", out_data);
            errors++;
          end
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
        take_time = $realtime;
        take_dst_edges = dst_edges;
        src_vld <= 1'b0;
      end else if (!src_vld && !outstanding && (auto_req ? ($urandom_range(0, 3) == 0) : issue_req)) begin
        src_vld   <= 1'b1;
        src_data  <= next_id;
        issue_req = 0;
        next_id++;
      end
      edge_time = $realtime;
      edge_dst_edges = dst_edges;
    end
  end

  // A failed request must not have run after the reset that failed it
  task automatic check_no_effect();
    while (failed_id.size() > 0) begin
      int id;
      realtime reset_time;
      id = failed_id.pop_front();
      reset_time = failed_reset.pop_front();
      if (start_time.exists(id) && start_time[id] > reset_time) begin
        $error("request %0d failed but ran at %0t, after the last reset at %0t", id, start_time[id],
               reset_time);
        errors++;
      end
    end
  endtask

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
  // Destination reset at every destination cycle of a handshake
  // ---------------------------------------------------------------------------
  // The clocks meet in phase every 204 time units, so a request issued at one
  // phase takes the same cycles each time. Resets fall 2 time units after a
  // destination edge, which never meets a source edge.
  localparam realtime PHASE_PERIOD = 204.0;
  localparam realtime ISSUE_PHASE = 17.0;

  // Request issued at the fixed phase, returned when it completes
  task automatic aligned_request(output realtime take_at, output int take_edges);
    do @(posedge src_clk); while ($realtime - PHASE_PERIOD * $floor($realtime / PHASE_PERIOD) != ISSUE_PHASE);
    #1 issue_req = 1;
    wait (outstanding);
    take_at = take_time;
    take_edges = take_dst_edges;
  endtask

  task automatic sweep_cut(int consumer_wait, inout int reached_class[3]);
    realtime take_at;
    int take_edges;
    int span;
    realtime span_time;
    realtime cut_at;
    int missed;
    int after_count[2] = '{0, 0};

    auto_req = 0;
    fixed_wait = consumer_wait;
    wait (!outstanding && !src_vld);
    repeat (20) @(posedge src_clk);

    // Undisturbed handshake
    aligned_request(take_at, take_edges);
    wait (!outstanding);
    if (done_err) begin
      $error("sweep: undisturbed request failed");
      errors++;
    end
    span = done_dst_edges - done_take_dst_edges;
    span_time = done_edge_time - done_take_time;
    missed = 0;

    // Reset 2 time units after destination edge k of the handshake, or
    // after the take for k = 0
    for (int k = 0; k <= span; k++) begin
      int hold;
      int at_class;
      hold = 1 + k % 5;
      repeat (20) @(posedge src_clk);
      aligned_request(take_at, take_edges);
      if (k > 0) wait (dst_edges == take_edges + k);
      #2;
      cut_at = $realtime;
      at_class = u_dut.ack_q ? 2 : u_dut.busy_q ? 1 : 0;
      dst_arst_n = 1'b0;
      repeat (hold) @(posedge dst_clk);
      #2 dst_arst_n = 1'b1;

      // Outcome of the cut request
      wait (!outstanding);
      if (cut_at - take_at < span_time) begin
        if (cut_at > done_take_time && cut_at < done_edge_time && done_err) begin
          reached_class[at_class]++;
        end else begin
          $error("sweep wait %0d: reset %0t after the take not reached in flight with an error",
                 consumer_wait, cut_at - take_at);
          missed++;
        end
      end

      // A request in the first source cycle after the reset
      @(posedge src_clk);
      #1 issue_req = 1;
      wait (!issue_req);
      @(posedge src_clk);
      wait (!outstanding);
      after_count[done_err]++;
    end
    $display("sweep wait %0d: handshake of %0d destination edges, %0d cases not reached",
             consumer_wait, span, missed);
    $display("sweep wait %0d: requests right after the reset %0d completed, %0d failed",
             consumer_wait, after_count[0], after_count[1]);
    errors += missed;
    repeat (50) @(posedge src_clk);
    check_no_effect();
    fixed_wait = -1;
    auto_req = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int ok_before;
  int err_before;
  int reached_class[3] = '{0, 0, 0};

  // ---------------------------------------------------------------------------
  // Request soon after a short destination reset
  // ---------------------------------------------------------------------------
  // A reset at each destination phase, then one request issued a number of
  // source cycles after the release. A request taken before the destination
  // is ready again must fail without running. A request taken later than 3
  // destination plus 6 source cycles after the release must complete.
  localparam realtime READY_TIME = 3 * 12.0 + 6 * 34.0;

  int after_sent_failed = 0;
  int after_completed = 0;
  realtime after_latest_fail = 0.0;

  task automatic sweep_after(realtime hold_time);
    realtime release_at;
    auto_req = 0;
    fixed_wait = 0;
    wait (!outstanding && !src_vld);
    for (int phase = 0; phase < 17; phase++) begin
      for (int gap = 0; gap < 10; gap++) begin
        repeat (30) @(posedge src_clk);
        do @(posedge src_clk); while ($realtime - PHASE_PERIOD * $floor($realtime / PHASE_PERIOD) != ISSUE_PHASE);
        repeat (phase) @(posedge dst_clk);
        #2 dst_arst_n = 1'b0;
        #(hold_time) dst_arst_n = 1'b1;
        release_at = $realtime;
        repeat (gap) @(posedge src_clk);
        #1 issue_req = 1;
        wait (!issue_req);
        @(posedge src_clk);
        wait (!outstanding && !src_vld);
        if (done_err) begin
          if (done_edge_time > done_take_time) after_sent_failed++;
          if (done_take_time - release_at > after_latest_fail)
            after_latest_fail = done_take_time - release_at;
          if (done_take_time - release_at > READY_TIME) begin
            $error("request taken %0t after the release failed", done_take_time - release_at);
            errors++;
          end
        end else begin
          after_completed++;
        end
      end
    end
    repeat (50) @(posedge src_clk);
    check_no_effect();
    fixed_wait = -1;
    auto_req = 1;
  endtask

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

    // Destination reset at every destination cycle of a handshake, with the
    // request in the destination's synchronizer, executing, or acknowledged
    // Short destination resets and a request soon after
    sweep_after(4.0);
    sweep_after(16.0);
    sweep_after(40.0);
    $display("after a reset: %0d completed, %0d sent and failed, latest failure taken %0t after the release",
             after_completed, after_sent_failed, after_latest_fail);
    if (after_completed == 0 || after_sent_failed == 0) begin
      $error("after a reset: a request that completes and one sent that fails must both be reached");
      errors++;
    end
    sweep_cut(0, reached_class);
    sweep_cut(3, reached_class);
    $display("sweep: resets with the request crossing %0d, executing %0d, acknowledged %0d",
             reached_class[0], reached_class[1], reached_class[2]);
    foreach (reached_class[c]) begin
      if (reached_class[c] == 0) begin
        $error("sweep: no reset reached in phase %0d of the handshake", c);
        errors++;
      end
    end
    expect_err = 0;
    ok_before  = ok_count;
    wait (ok_count >= ok_before + 200);

    check_no_effect();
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
