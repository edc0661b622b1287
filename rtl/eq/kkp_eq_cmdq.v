// ============================================================================
// kkp_eq_cmdq.v : command entries between gate and first baud
// ============================================================================

module kkp_eq_cmdq #(
    parameter integer READERS = 2,
    parameter integer DEPTH   = 22
) (
    input wire clk,
    input wire rst_n,

    // gate and zone entry of the dispatched command
    input wire         ctl_rd_gate,
    input wire         ctl_rd_cmd_first,
    /* verilator lint_off UNUSEDSIGNAL */  // the entry arrives whole and the queue keeps the equalizer's fields
    input wire [255:0] ctl_zone,
    /* verilator lint_on UNUSEDSIGNAL */

    // first baud of a command
    input wire pop,

    // oldest entry
    output wire [READERS*96-1:0] head_seed,
    output wire [          23:0] head_tgt,
    output wire                  head_freeze,

    // queue state, for the checker
    output wire                       push,
    output wire                       drop,
    output wire                       head_vld,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  `include "kkp_regs.vh"

  localparam integer SEED_W = READERS * 96;
  localparam integer ENTRY_W = SEED_W + 25;
  localparam integer REST = DEPTH - 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer REST_W = $clog2(REST + 1);

  // ---------------------------------------------------------------------------
  // Entry of a command's first gate
  // ---------------------------------------------------------------------------
  reg                gate_q;
  wire [ENTRY_W-1:0] entry_in;

  assign push = ctl_rd_gate & ~gate_q & ctl_rd_cmd_first;

  generate
    if (READERS > 1) begin : g_two
      assign entry_in = {
        ctl_zone[KKP_Z_FREEZE],
        ctl_zone[KKP_Z_TGT_LSB+:24],
        ctl_zone[KKP_Z_SEED1_LSB+:96],
        ctl_zone[KKP_Z_SEED0_LSB+:96]
      };
    end else begin : g_one
      assign entry_in = {
        ctl_zone[KKP_Z_FREEZE], ctl_zone[KKP_Z_TGT_LSB+:24], ctl_zone[KKP_Z_SEED0_LSB+:96]
      };
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Oldest entry in a register, the rest in a FIFO
  // ---------------------------------------------------------------------------
  reg  [ENTRY_W-1:0] head_q;
  reg                head_vld_q;
  wire               take = pop & head_vld_q;
  wire               head_open = ~head_vld_q | take;

  wire               rest_in_rdy;
  wire               rest_out_vld;
  wire [ENTRY_W-1:0] rest_out;
  wire [ REST_W-1:0] rest_level;
  wire               rest_empty = (rest_level == {REST_W{1'b0}});

  // The head refills from the FIFO, or takes the push directly when nothing
  // older waits. Entries still on their way through the FIFO's RAM count in
  // its level, so the order holds.
  wire               refill = head_open & rest_out_vld;
  wire               direct = head_open & rest_empty & push;
  wire               rest_push = push & ~direct;

  kkp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(REST)
  ) u_rest (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (rest_push),
      .in_rdy  (rest_in_rdy),
      .in_data (entry_in),
      .out_vld (rest_out_vld),
      .out_rdy (refill),
      .out_data(rest_out),
      .level   (rest_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q     <= 1'b0;
      head_vld_q <= 1'b0;
    end else begin
      gate_q     <= ctl_rd_gate;
      head_vld_q <= refill | direct | (head_vld_q & ~take);
    end
  end

  always @(posedge clk) begin
    if (refill) begin
      head_q <= rest_out;
    end else if (direct) begin
      head_q <= entry_in;
    end
  end

  // A pop from an empty queue loads an all-zero entry
  wire [ENTRY_W-1:0] head = head_vld_q ? head_q : {ENTRY_W{1'b0}};

  assign head_seed   = head[SEED_W-1:0];
  assign head_tgt    = head[SEED_W+:24];
  assign head_freeze = head[ENTRY_W-1];

  assign head_vld    = head_vld_q;

  generate
    if (COUNT_W > REST_W) begin : g_count_wide
      assign count = {{(COUNT_W - 1) {1'b0}}, head_vld_q} +
          {{(COUNT_W - REST_W) {1'b0}}, rest_level};
    end else begin : g_count_same
      assign count = {{(COUNT_W - 1) {1'b0}}, head_vld_q} + rest_level;
    end
  endgenerate

  assign drop = rest_push & ~rest_in_rdy;

endmodule
