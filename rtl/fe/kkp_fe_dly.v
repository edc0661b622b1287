// ============================================================================
// kkp_fe_dly.v : acquisition delay line with flag look-ahead
// ============================================================================

module kkp_fe_dly #(
    parameter integer LANES = 8,
    parameter integer DLY   = 72
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [LANES*8-1:0] a_smp,
    input  wire [  LANES-1:0] a_ext,
    input  wire               a_gate,
    input  wire               a_sof,
    input  wire               a_cmd,
    input  wire               a_vld,
    input  wire [        4:0] ta_gb,
    output wire [LANES*8-1:0] d_smp,
    output reg  [  LANES-1:0] d_era,
    output wire               d_gate,
    output wire               d_sof,
    output wire               d_cmd,
    output wire               d_eof,
    output wire               d_vld
);

  localparam integer ADDR_W = $clog2(DLY);
  localparam [ADDR_W-1:0] LAST = DLY[ADDR_W-1:0] - 1'b1;
  localparam integer AHEAD = (LANES - 1 + 31) / LANES + 1;

  integer k;
  integer l;

  // --------------------------------------------------------------------------
  // Samples: a ring in the RAM, read one entry ahead of the write
  // --------------------------------------------------------------------------
  reg [ADDR_W-1:0] wptr;
  wire [ADDR_W-1:0] rptr = (wptr == LAST) ? {ADDR_W{1'b0}} : wptr + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr <= {ADDR_W{1'b0}};
    end else begin
      wptr <= rptr;
    end
  end

  kkp_ram_1r1w #(
      .WIDTH(LANES * 8),
      .DEPTH(DLY)
  ) u_ram (
      .clk  (clk),
      .wen  (1'b1),
      .waddr(wptr),
      .wdata(a_smp),
      .ren  (1'b1),
      .raddr(rptr),
      .rdata(d_smp)
  );

  // --------------------------------------------------------------------------
  // Flags and markers in registers
  // --------------------------------------------------------------------------
  reg [LANES-1:0] ext_line  [0:DLY-1];
  reg [  DLY-1:0] gate_line;
  reg [  DLY-1:0] sof_line;
  reg [  DLY-1:0] cmd_line;
  reg [  DLY-1:0] vld_line;

  always @(posedge clk) begin
    ext_line[0] <= a_ext;
    for (k = 1; k < DLY; k = k + 1) begin
      ext_line[k] <= ext_line[k-1];
    end
  end

  // Markers are reset so that no fragment is seen before the line fills
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_line <= {DLY{1'b0}};
      sof_line  <= {DLY{1'b0}};
      cmd_line  <= {DLY{1'b0}};
      vld_line  <= {DLY{1'b0}};
    end else begin
      gate_line <= {gate_line[DLY-2:0], a_gate};
      sof_line  <= {sof_line[DLY-2:0], a_sof};
      cmd_line  <= {cmd_line[DLY-2:0], a_cmd};
      vld_line  <= {vld_line[DLY-2:0], a_vld};
    end
  end

  assign d_gate = gate_line[DLY-1];
  assign d_sof  = sof_line[DLY-1];
  assign d_cmd  = cmd_line[DLY-1];
  assign d_vld  = vld_line[DLY-1];
  assign d_eof  = gate_line[DLY-1] & ~gate_line[DLY-2];

  // --------------------------------------------------------------------------
  // Flags Gb samples ahead of the delayed samples
  // --------------------------------------------------------------------------
  reg [AHEAD*LANES-1:0] ahead;
  reg [            5:0] pick;

  always @(*) begin
    for (k = 0; k < AHEAD; k = k + 1) begin
      ahead[k*LANES+:LANES] = ext_line[DLY-1-k];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      pick     = l[5:0] + {1'b0, ta_gb};
      d_era[l] = ahead[pick];
    end
  end

endmodule
