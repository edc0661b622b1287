// ============================================================================
// kkp_eq.v : adaptive equalizer with LMS taps and target
// ============================================================================

module kkp_eq #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8
) (
    input wire clk,
    input wire rst_n,

    // baud stream
    input wire [                 3:0] bd_cnt,
    input wire [READERS*LANES*10-1:0] bd_smp,
    input wire [           LANES-1:0] bd_era,
    input wire                        bd_sof,
    input wire                        bd_sof_cmd,
    input wire                        bd_eof,

    // zone entry, read gate and registers
    input wire [255:0] ctl_zone,
    input wire         ctl_rd_gate,
    input wire         ctl_rd_cmd_first,
    input wire [ 31:0] cfg_lms_gain,

    // decision stream
    input wire [        3:0] ld_cnt,
    input wire [LANES*8-1:0] ld_smp,
    input wire [  LANES-1:0] ld_dec,
    input wire [  LANES-1:0] ld_era,
    input wire               ld_sof,
    input wire               ld_eof,

    // equalized stream
    output wire [        3:0] eq_cnt,
    output wire [LANES*8-1:0] eq_smp,
    output wire [  LANES-1:0] eq_era,
    output wire               eq_sof,
    output wire               eq_sof_cmd,
    output wire               eq_eof,
    output reg  [       23:0] eq_tgt,

    // error power
    output wire        eq_mse_vld,
    output wire [15:0] eq_mse
);

  `include "kkp_defs.vh"
  `include "kkp_regs.vh"

  localparam integer TAPS = KKP_EQ_TAPS;
  localparam integer CW = 12;

  // A single reader's FIR sums in the cycle of its products
  localparam integer FIR_STAGES = (READERS == 1) ? 1 : 2;

  // ---------------------------------------------------------------------------
  // Command queue depth
  // ---------------------------------------------------------------------------
  // A command's entry waits from its first gate to its first baud, DLY + 13
  // cycles, and first gates are at least five cycles apart.
  localparam integer DLY = KKP_DLY_SAMPLES / LANES + KKP_DLY_EXTRA;
  localparam integer GATE_TO_BAUD = DLY + 13;
  localparam integer CMD_DEPTH = GATE_TO_BAUD / 5 + 1;
  localparam integer CMD_COUNT_W = $clog2(CMD_DEPTH + 1);

  wire                       load_now = bd_sof & bd_sof_cmd;
  wire [READERS*TAPS*CW-1:0] lms_coef;
  wire [               23:0] lms_tgt;

  // ---------------------------------------------------------------------------
  // Command entries, taken at the first gate and used at the first baud
  // ---------------------------------------------------------------------------
  wire [     READERS*96-1:0] cmd_seed;
  wire [               23:0] cmd_tgt;
  wire                       cmd_freeze;
  /* verilator lint_off UNUSEDSIGNAL */  // queue state for the bound checker
  wire                       cmd_push;
  wire                       cmd_drop;
  wire                       cmd_head_vld;
  wire [    CMD_COUNT_W-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kkp_eq_cmdq #(
      .READERS(READERS),
      .DEPTH  (CMD_DEPTH)
  ) u_cmdq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_rd_gate     (ctl_rd_gate),
      .ctl_rd_cmd_first(ctl_rd_cmd_first),
      .ctl_zone        (ctl_zone),
      .pop             (load_now),
      .head_seed       (cmd_seed),
      .head_tgt        (cmd_tgt),
      .head_freeze     (cmd_freeze),
      .push            (cmd_push),
      .drop            (cmd_drop),
      .head_vld        (cmd_head_vld),
      .count           (cmd_count)
  );

  // ---------------------------------------------------------------------------
  // FIR coefficients, seeds on the command's first cycle
  // ---------------------------------------------------------------------------
  wire [READERS*TAPS*CW-1:0] fir_coef;

  genvar r, k;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_coef_r
      for (k = 0; k < TAPS; k = k + 1) begin : g_coef_k
        wire [7:0] seed = cmd_seed[(r*TAPS+k)*8+:8];
        assign fir_coef[(r*TAPS+k)*CW+:CW] = load_now ? {seed, 4'h0} : lms_coef[(r*TAPS+k)*CW+:CW];
      end
    end
  endgenerate

  kkp_eq_fir #(
      .READERS(READERS),
      .LANES  (LANES),
      .STAGES (FIR_STAGES)
  ) u_fir (
      .clk       (clk),
      .rst_n     (rst_n),
      .bd_cnt    (bd_cnt),
      .bd_smp    (bd_smp),
      .bd_era    (bd_era),
      .bd_sof    (bd_sof),
      .bd_sof_cmd(bd_sof_cmd),
      .bd_eof    (bd_eof),
      .fir_coef  (fir_coef),
      .eq_cnt    (eq_cnt),
      .eq_smp    (eq_smp),
      .eq_era    (eq_era),
      .eq_sof    (eq_sof),
      .eq_sof_cmd(eq_sof_cmd),
      .eq_eof    (eq_eof)
  );

  kkp_eq_lms #(
      .READERS(READERS),
      .LANES  (LANES),
      .LAG    (FIR_STAGES + 3)
  ) u_lms (
      .clk         (clk),
      .rst_n       (rst_n),
      .bd_cnt      (bd_cnt),
      .bd_smp      (bd_smp),
      .bd_sof      (bd_sof),
      .bd_sof_cmd  (bd_sof_cmd),
      .cmd_seed    (cmd_seed),
      .cmd_tgt     (cmd_tgt),
      .cmd_freeze  (cmd_freeze),
      .cfg_lms_gain(cfg_lms_gain),
      .ld_cnt      (ld_cnt),
      .ld_smp      (ld_smp),
      .ld_dec      (ld_dec),
      .ld_era      (ld_era),
      .ld_sof      (ld_sof),
      .ld_eof      (ld_eof),
      .lms_coef    (lms_coef),
      .lms_tgt     (lms_tgt),
      .eq_mse_vld  (eq_mse_vld),
      .eq_mse      (eq_mse)
  );

  // ---------------------------------------------------------------------------
  // Target snapshot at each fragment start
  // ---------------------------------------------------------------------------
  // Taken in the bd_sof cycle and shown with eq_sof
  wire [23:0] snap_now = bd_sof_cmd ? cmd_tgt : lms_tgt;

  generate
    if (FIR_STAGES == 2) begin : g_snap_two
      reg [23:0] snap_tgt;
      reg        snap_go;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snap_tgt <= 24'd0;
          snap_go  <= 1'b0;
          eq_tgt   <= 24'd0;
        end else begin
          snap_go <= bd_sof;
          if (bd_sof) begin
            snap_tgt <= snap_now;
          end
          if (snap_go) begin
            eq_tgt <= snap_tgt;
          end
        end
      end
    end else begin : g_snap_one
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eq_tgt <= 24'd0;
        end else if (bd_sof) begin
          eq_tgt <= snap_now;
        end
      end
    end
  endgenerate

endmodule
