// ============================================================================
// kkp_gbox.v : gearbox from partial groups to full groups
// ============================================================================

module kkp_gbox #(
    parameter integer LANES = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [        3:0] ld_cnt,
    input  wire [LANES*8-1:0] ld_smp,
    input  wire [  LANES-1:0] ld_dec,
    input  wire [  LANES-1:0] ld_era,
    input  wire               ld_sof,
    input  wire               ld_sof_cmd,
    input  wire               ld_eof,
    output reg                pk_vld,
    output reg  [        3:0] pk_cnt,
    output reg  [LANES*8-1:0] pk_smp,
    output reg  [  LANES-1:0] pk_dec,
    output reg  [  LANES-1:0] pk_era,
    output reg                pk_sof,
    output reg                pk_sof_cmd,
    output reg                pk_eof
);

  localparam integer BAUD_W = 10;
  localparam integer SPAN = 2 * LANES;
  localparam [4:0] FULL = LANES[4:0];

  integer                    l;
  integer                    k;

  // --------------------------------------------------------------------------
  // Held bauds (sample, decision, flag) joined with this cycle's
  // --------------------------------------------------------------------------
  reg     [LANES*BAUD_W-1:0] held;
  reg     [             4:0] held_cnt;
  reg                        held_sof;
  reg                        held_cmd;
  reg                        flush;

  reg     [LANES*BAUD_W-1:0] incoming;
  reg     [ SPAN*BAUD_W-1:0] joined;
  reg     [             4:0] base_cnt;
  reg     [             4:0] total;
  reg     [             4:0] pick;
  reg                        first;
  reg                        first_cmd;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      incoming[l*BAUD_W+:BAUD_W] = {ld_era[l], ld_dec[l], ld_smp[l*8+:8]};
    end
    // A fragment start drops whatever is held
    base_cnt  = ld_sof ? 5'd0 : held_cnt;
    first     = ld_sof | held_sof;
    first_cmd = ld_sof ? ld_sof_cmd : held_cmd;
    total     = base_cnt + {1'b0, ld_cnt};
    joined    = {SPAN * BAUD_W{1'b0}};
    for (l = 0; l < SPAN; l = l + 1) begin
      pick = l[4:0] - base_cnt;
      if (l[4:0] < base_cnt) begin
        joined[l*BAUD_W+:BAUD_W] = held[(l%LANES)*BAUD_W+:BAUD_W];
      end else if (l[4:0] < total) begin
        for (k = 0; k < LANES; k = k + 1) begin
          if (pick == k[4:0]) joined[l*BAUD_W+:BAUD_W] = incoming[k*BAUD_W+:BAUD_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output group and carry-over
  // --------------------------------------------------------------------------
  reg [LANES*BAUD_W-1:0] group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held       <= {LANES * BAUD_W{1'b0}};
      held_cnt   <= 5'd0;
      held_sof   <= 1'b0;
      held_cmd   <= 1'b0;
      flush      <= 1'b0;
      pk_vld     <= 1'b0;
      pk_cnt     <= 4'd0;
      pk_sof     <= 1'b0;
      pk_sof_cmd <= 1'b0;
      pk_eof     <= 1'b0;
      group      <= {LANES * BAUD_W{1'b0}};
    end else if (flush && !ld_sof) begin
      // Last group of a fragment that could not leave with the full one
      pk_vld     <= 1'b1;
      pk_cnt     <= held_cnt[3:0];
      group      <= held;
      pk_sof     <= held_sof;
      pk_sof_cmd <= held_sof & held_cmd;
      pk_eof     <= 1'b1;
      held       <= {LANES * BAUD_W{1'b0}};
      held_cnt   <= 5'd0;
      held_sof   <= 1'b0;
      flush      <= 1'b0;
    end else if (total >= FULL) begin
      pk_vld     <= 1'b1;
      pk_cnt     <= FULL[3:0];
      group      <= joined[LANES*BAUD_W-1:0];
      pk_sof     <= first;
      pk_sof_cmd <= first & first_cmd;
      pk_eof     <= ld_eof && (total == FULL);
      held       <= joined[SPAN*BAUD_W-1-:LANES*BAUD_W];
      held_cnt   <= total - FULL;
      held_sof   <= 1'b0;
      held_cmd   <= first_cmd;
      flush      <= ld_eof && (total != FULL);
    end else if (ld_eof) begin
      pk_vld     <= 1'b1;
      pk_cnt     <= total[3:0];
      group      <= joined[LANES*BAUD_W-1:0];
      pk_sof     <= first;
      pk_sof_cmd <= first & first_cmd;
      pk_eof     <= 1'b1;
      held       <= {LANES * BAUD_W{1'b0}};
      held_cnt   <= 5'd0;
      held_sof   <= 1'b0;
      flush      <= 1'b0;
    end else begin
      pk_vld     <= 1'b0;
      pk_cnt     <= 4'd0;
      pk_sof     <= 1'b0;
      pk_sof_cmd <= 1'b0;
      pk_eof     <= 1'b0;
      held       <= joined[LANES*BAUD_W-1:0];
      held_cnt   <= total;
      held_sof   <= first;
      held_cmd   <= first_cmd;
      flush      <= 1'b0;
    end
  end

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      pk_smp[l*8+:8] = group[l*BAUD_W+:8];
      pk_dec[l]      = group[l*BAUD_W+8];
      pk_era[l]      = group[l*BAUD_W+9];
    end
  end

endmodule
