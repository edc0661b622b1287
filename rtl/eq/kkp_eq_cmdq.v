// ============================================================================
// kkp_eq_cmdq.v : command entries between gate and first baud
// ============================================================================

module kkp_eq_cmdq #(
    parameter integer READERS = 2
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
    output wire push,
    output reg [1:0] count
);

  `include "kkp_regs.vh"

  localparam integer SEED_W = READERS * 96;
  localparam integer ENTRY_W = SEED_W + 25;
  localparam [1:0] FULL = 2'd2;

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
  // Two entries, oldest in entry 0
  // ---------------------------------------------------------------------------
  reg  [ENTRY_W-1:0] entry0;
  reg  [ENTRY_W-1:0] entry1;
  wire               has0 = (count != 2'd0);
  wire               take = pop & has0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= 1'b0;
      count  <= 2'd0;
    end else begin
      gate_q <= ctl_rd_gate;
      case ({
        push && (count != FULL || take), take
      })
        2'b10:   count <= count + 2'd1;
        2'b01:   count <= count - 2'd1;
        default: count <= count;
      endcase
    end
  end

  // A push into a full queue is dropped unless a pop frees entry 1 in the
  // same cycle, and a pop from an empty queue leaves it empty.
  always @(posedge clk) begin
    case (count)
      2'd0: begin
        if (push) entry0 <= entry_in;
      end
      2'd1: begin
        if (take && push) entry0 <= entry_in;
        else if (push) entry1 <= entry_in;
      end
      default: begin
        if (take) begin
          entry0 <= entry1;
          if (push) entry1 <= entry_in;
        end
      end
    endcase
  end

  wire [ENTRY_W-1:0] head = has0 ? entry0 : {ENTRY_W{1'b0}};

  assign head_seed   = head[SEED_W-1:0];
  assign head_tgt    = head[SEED_W+:24];
  assign head_freeze = head[ENTRY_W-1];

endmodule
