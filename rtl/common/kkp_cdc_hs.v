// ============================================================================
// kkp_cdc_hs.v : request and acknowledge handshake between clocks
// ============================================================================

module kkp_cdc_hs #(
    parameter integer REQ_W = 32,
    parameter integer RSP_W = 32,
    parameter integer QUIET = 8
) (
    // Source side
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_vld,
    output wire             src_rdy,
    input  wire [REQ_W-1:0] src_data,
    output reg              src_done,
    output reg              src_err,
    output reg  [RSP_W-1:0] src_rsp,
    output wire             src_lost,
    // Destination side
    input  wire             dst_clk,
    input  wire             dst_arst_n,
    input  wire             dst_rst_n,
    output wire             dst_start,
    output wire [REQ_W-1:0] dst_data,
    input  wire             dst_done,
    input  wire [RSP_W-1:0] dst_rsp
);

  localparam integer QUIET_W = $clog2(QUIET + 1);

  localparam [1:0] SRC_OFF = 2'd0;
  localparam [1:0] SRC_IDLE = 2'd1;
  localparam [1:0] SRC_WAIT = 2'd2;

  // ===========================================================================
  // Source domain
  // ===========================================================================
  reg  [        1:0] src_state_q;
  reg  [QUIET_W-1:0] src_quiet_q;
  reg                req_q;
  reg  [  REQ_W-1:0] req_data_q;
  wire               ack_src;
  wire               hold_src;
  wire               up_src;

  reg                ack_q;
  reg                busy_q;
  reg                armed_q;
  reg  [  RSP_W-1:0] rsp_q;

  wire               dst_rst_src_n;
  wire               req_next;

  kkp_cdc_sync #(
      .WIDTH(3)
  ) u_sync_src (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    ({ack_q, (busy_q | ack_q), armed_q}),
      .q    ({ack_src, hold_src, up_src})
  );

  // Destination reset seen on the source clock, from the raw reset because
  // the synchronized one is a flop that a random start can leave high
  kkp_rst_sync u_dst_rst_src (
      .clk   (src_clk),
      .arst_n(dst_arst_n),
      .rst_n (dst_rst_src_n)
  );

  // The flag rises asynchronously, so src_err and the bridge's error register
  // can sample it as it changes. Either value is right for a reset at that edge.
  assign src_lost = !dst_rst_src_n;

  // A source reset may leave a request in the destination's synchronizer.
  // The quiet count lets it arrive, and hold_src then shows it, before the
  // request data register may change.
  assign src_rdy = (src_state_q == SRC_IDLE) && !hold_src;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_state_q <= SRC_OFF;
      src_quiet_q <= {QUIET_W{1'b0}};
      src_done    <= 1'b0;
      src_err     <= 1'b0;
    end else begin
      src_done <= 1'b0;
      src_err  <= 1'b0;
      case (src_state_q)
        SRC_OFF: begin
          src_quiet_q <= src_quiet_q + 1'b1;
          if (src_quiet_q == QUIET[QUIET_W-1:0]) begin
            src_state_q <= SRC_IDLE;
          end
        end
        SRC_IDLE: begin
          if (src_vld && src_rdy) begin
            if (up_src) begin
              src_state_q <= SRC_WAIT;
            end else begin
              src_done <= 1'b1;
              src_err  <= 1'b1;
            end
          end
        end
        default: begin
          if (!up_src) begin
            src_done    <= 1'b1;
            src_err     <= 1'b1;
            src_state_q <= SRC_IDLE;
          end else if (ack_src) begin
            src_done    <= 1'b1;
            src_err     <= src_lost;
            src_state_q <= SRC_IDLE;
          end
        end
      endcase
    end
  end

  // Request line
  // A destination reset holds the line high until its release has crossed to
  // the source, so the destination cannot arm while up_src still shows its
  // state from before the reset. A request taken in that time is never
  // started, and fails when the cleared armed state arrives. A source reset
  // drops the line at its first edge, through the state held in SRC_OFF.
  assign req_next = (src_state_q == SRC_IDLE) ? (src_vld && src_rdy && up_src) :
      (src_state_q != SRC_OFF) && up_src && !ack_src;

  always @(posedge src_clk or negedge dst_rst_src_n) begin
    if (!dst_rst_src_n) begin
      req_q <= 1'b1;
    end else begin
      req_q <= req_next;
    end
  end

  // Request data and response are held stable by the handshake
  always @(posedge src_clk) begin
    if (src_vld && src_rdy) begin
      req_data_q <= src_data;
    end
    if ((src_state_q == SRC_WAIT) && ack_src) begin
      src_rsp <= rsp_q;
    end
  end

  // ===========================================================================
  // Destination domain
  // ===========================================================================
  wire req_dst;

  // Reset to one, so that a request still high when the destination leaves
  // reset is never taken. The source sees up_src low and withdraws it.
  kkp_cdc_sync #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_sync_dst (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req_q),
      .q    (req_dst)
  );

  assign dst_start = armed_q && req_dst && !busy_q && !ack_q;
  assign dst_data  = req_data_q;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      armed_q <= 1'b0;
      busy_q  <= 1'b0;
      ack_q   <= 1'b0;
    end else begin
      if (!req_dst) begin
        armed_q <= 1'b1;
      end
      if (dst_start) begin
        busy_q <= 1'b1;
      end else if (busy_q && dst_done) begin
        busy_q <= 1'b0;
        ack_q  <= 1'b1;
      end else if (ack_q && !req_dst) begin
        ack_q <= 1'b0;
      end
    end
  end

  always @(posedge dst_clk) begin
    if (busy_q && dst_done) begin
      rsp_q <= dst_rsp;
    end
  end

endmodule
