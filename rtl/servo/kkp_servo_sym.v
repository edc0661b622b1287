// ============================================================================
// kkp_servo_sym.v : servo symbol, dibit and mark correlation values
// ============================================================================

module kkp_servo_sym #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [LANES*10-1:0] g_z,
    input wire [        15:0] pattern,

    output reg  [     LANES*18-1:0] c2_corr,
    output reg  [     LANES*14-1:0] gd_dibit,
    output wire [(56+LANES)*13-1:0] s_recent
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer ZW = 10;
  localparam integer SW = 13;
  localparam integer DW = 14;
  localparam integer PW = 15;
  localparam integer CW = 18;
  localparam integer SYMBOL = 8;
  localparam integer MARK = 16;
  localparam integer GROUPS = 4;
  localparam integer ZHIST = SYMBOL;
  localparam integer SHIST = SYMBOL * (MARK - 1);
  // Symbols behind the RRO mark correlation, which spans eight symbols
  localparam integer RHIST = SYMBOL * 7;

  integer                           lane;
  integer                           index;
  integer                           group;

  // ---------------------------------------------------------------------------
  // Stage S: symbol soft values
  // ---------------------------------------------------------------------------
  reg        [        ZHIST*ZW-1:0] z_hist_q;
  wire       [(ZHIST+LANES)*ZW-1:0] z_win;
  reg signed [              SW-1:0] symbol   [0:LANES-1];
  reg        [        LANES*SW-1:0] s_row;

  assign z_win = {g_z, z_hist_q};

  function signed [SW-1:0] zx;
    input [(ZHIST+LANES)*ZW-1:0] win;
    input integer at;
    begin
      zx = {{(SW - ZW) {win[at*ZW+ZW-1]}}, win[at*ZW+:ZW]};
    end
  endfunction

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      symbol[lane] =
          zx(z_win, lane + 1) + zx(z_win, lane + 2) - zx(z_win, lane + 3) - zx(z_win, lane + 4) -
          zx(z_win, lane + 5) - zx(z_win, lane + 6) + zx(z_win, lane + 7) + zx(z_win, lane + 8);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_hist_q <= {ZHIST * ZW{1'b0}};
      s_row    <= {LANES * SW{1'b0}};
    end else begin
      z_hist_q <= z_win[LANES*ZW+:ZHIST*ZW];
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        s_row[lane*SW+:SW] <= symbol[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol history
  // ---------------------------------------------------------------------------
  reg [SHIST*SW-1:0] s_hist_q;
  wire [(SHIST+LANES)*SW-1:0] s_win;

  assign s_win = {s_row, s_hist_q};
  assign s_recent = s_win[(SHIST-RHIST)*SW+:(RHIST+LANES)*SW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_hist_q <= {SHIST * SW{1'b0}};
    end else begin
      s_hist_q <= s_win[LANES*SW+:SHIST*SW];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C1 and DD: partial correlations and dibit values
  // ---------------------------------------------------------------------------
  reg signed [             PW-1:0] partial [0:LANES*GROUPS-1];
  reg signed [             PW-1:0] term;
  reg signed [             DW-1:0] dibit   [       0:LANES-1];
  reg        [LANES*GROUPS*PW-1:0] c1_part;
  reg        [       LANES*DW-1:0] dd_row;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        partial[lane*GROUPS+group] = {PW{1'b0}};
        for (index = group * 4; index < group * 4 + 4; index = index + 1) begin
          term = {
            {(PW - SW) {s_win[(lane+SYMBOL*index)*SW+SW-1]}}, s_win[(lane+SYMBOL*index)*SW+:SW]
          };
          if (pattern[MARK-1-index]) begin
            partial[lane*GROUPS+group] = partial[lane*GROUPS+group] + term;
          end else begin
            partial[lane*GROUPS+group] = partial[lane*GROUPS+group] - term;
          end
        end
      end
      dibit[lane] = {s_win[(SHIST-SYMBOL+lane)*SW+SW-1], s_win[(SHIST-SYMBOL+lane)*SW+:SW]} -
          {s_win[(SHIST+lane)*SW+SW-1], s_win[(SHIST+lane)*SW+:SW]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_part <= {LANES * GROUPS * PW{1'b0}};
      dd_row  <= {LANES * DW{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (group = 0; group < GROUPS; group = group + 1) begin
          c1_part[(lane*GROUPS+group)*PW+:PW] <= partial[lane*GROUPS+group];
        end
        dd_row[lane*DW+:DW] <= dibit[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C2: correlation, and the dibit delay to stage GD
  // ---------------------------------------------------------------------------
  reg signed [CW-1:0] corr[0:LANES-1];
  reg [LANES*DW-1:0] dd_delay;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      corr[lane] = {CW{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        corr[lane] = corr[lane] + {{(CW - PW) {c1_part[(lane*GROUPS+group)*PW+PW-1]}},
                                   c1_part[(lane*GROUPS+group)*PW+:PW]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_corr  <= {LANES * CW{1'b0}};
      dd_delay <= {LANES * DW{1'b0}};
      gd_dibit <= {LANES * DW{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        c2_corr[lane*CW+:CW] <= corr[lane];
      end
      dd_delay <= dd_row;
      gd_dibit <= dd_delay;
    end
  end

endmodule
