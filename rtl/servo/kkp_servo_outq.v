// ============================================================================
// kkp_servo_outq.v : servo result queue and word reservations
// ============================================================================

module kkp_servo_outq (
    input wire clk,
    input wire rst_n,

    // commands taken
    input wire take,

    // PES words, in command order
    input wire        pes_vld,
    input wire [63:0] pes_word,
    input wire        pes_last,

    // RRO words, in command order
    input wire        rro_vld,
    input wire [63:0] rro_word,

    // result stream
    output wire        m_servo_tvalid,
    input  wire        m_servo_tready,
    output wire [63:0] m_servo_tdata,
    output wire        m_servo_tlast,

    output wire room_next
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer QUEUE_WORDS = 4;
  localparam integer HOLD_WORDS = 2;
  localparam integer WORD_W = 64;
  localparam [1:0] ONE_WEDGE = 2'd1;

  // ---------------------------------------------------------------------------
  // RRO words waiting for their PES word
  // ---------------------------------------------------------------------------
  // An RRO word can be finished before its PES word, when the gate ends the
  // field early. It then waits here and enters the queue in the cycle after
  // its PES word. A second wedge's RRO word can finish while the first one
  // still waits, so two are held.
  wire              hold_vld;
  wire [WORD_W-1:0] hold_word;
  /* verilator lint_off UNUSEDSIGNAL */  // the command-ready rule bounds the held words
  wire              hold_rdy;
  wire [       1:0] hold_level;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       1:0] due_q;
  wire              rro_write;

  kkp_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(HOLD_WORDS)
  ) u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (rro_vld),
      .in_rdy  (hold_rdy),
      .in_data (rro_word),
      .out_vld (hold_vld),
      .out_rdy (rro_write),
      .out_data(hold_word),
      .level   (hold_level)
  );

  // PES words whose RRO word has not yet entered the queue
  assign rro_write = hold_vld && (due_q != 2'd0) && !pes_vld;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= 2'd0;
    end else begin
      due_q <= due_q + {1'b0, pes_vld && !pes_last} - {1'b0, rro_write};
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  wire            queue_vld;
  wire [WORD_W:0] queue_in;
  wire [WORD_W:0] queue_out;
  /* verilator lint_off UNUSEDSIGNAL */  // reservations keep the queue from filling
  wire            queue_rdy;
  wire [     2:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire            pop;
  wire            pop_last;

  assign queue_vld = pes_vld || rro_write;
  assign queue_in  = pes_vld ? {pes_last, pes_word} : {1'b1, hold_word};

  kkp_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(QUEUE_WORDS)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (queue_vld),
      .in_rdy  (queue_rdy),
      .in_data (queue_in),
      .out_vld (m_servo_tvalid),
      .out_rdy (m_servo_tready),
      .out_data(queue_out),
      .level   (queue_level)
  );

  assign m_servo_tdata = queue_out[WORD_W-1:0];
  assign m_servo_tlast = queue_out[WORD_W];
  assign pop           = m_servo_tvalid && m_servo_tready;
  assign pop_last      = pop && m_servo_tlast;

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------
  // A wedge holds its words from its command until its last word leaves
  reg  [1:0] wedges_q;
  wire [1:0] wedges_next;

  assign wedges_next = wedges_q + {1'b0, take} - {1'b0, pop_last};
  assign room_next   = (wedges_next <= ONE_WEDGE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wedges_q <= 2'd0;
    end else begin
      wedges_q <= wedges_next;
    end
  end

endmodule
