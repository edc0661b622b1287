// ============================================================================
// kkp_itr_est_gain.v : gain and DC loads of each reader
// ============================================================================

module kkp_itr_est_gain #(
    parameter integer READERS = 2
) (
    input  wire                     clk,
    input  wire [              8:0] pref,
    input  wire [READERS*16*23-1:0] win_mag,
    input  wire [   11*READERS-1:0] win_bad,
    input  wire [READERS*11*13-1:0] win_sx,
    input  wire [              3:0] ref_win_a3,
    input  wire                     ref_ok_a3,
    output reg  [      READERS-1:0] dc_ok_a4,
    output reg  [   READERS*14-1:0] dc_a4,
    output reg  [   READERS*16-1:0] gain_a6,
    output reg  [      READERS-1:0] gain_ok_a6
);

  localparam integer WINS = 11;
  localparam integer SLOTS = 16;

  integer r;
  integer k;
  integer b;

  // --------------------------------------------------------------------------
  // Window magnitudes, flags and sums of each reader
  // --------------------------------------------------------------------------
  reg [22:0] mag[0:READERS*SLOTS-1];
  reg [READERS-1:0] bad[0:WINS-1];
  reg [12:0] sx[0:READERS*WINS-1];

  always @(*) begin
    for (k = 0; k < READERS * SLOTS; k = k + 1) begin
      mag[k] = win_mag[k*23+:23];
    end
    for (k = 0; k < WINS; k = k + 1) begin
      bad[k] = win_bad[k*READERS+:READERS];
    end
    for (k = 0; k < READERS * WINS; k = k + 1) begin
      sx[k] = win_sx[k*13+:13];
    end
  end

  // --------------------------------------------------------------------------
  // A1: guaranteed windows
  // --------------------------------------------------------------------------
  // Windows 4, 5 and 6 lie in the preamble for every gate lead. Each reader's
  // own clean ones give its gain and DC, in the readers' own order.
  reg [READERS-1:0] g4;
  reg [READERS-1:0] g5;
  reg [READERS-1:0] g6;
  reg [       22:0] mr   [0:READERS-1];
  reg [       13:0] xs2  [0:READERS-1];
  /* verilator lint_off UNUSEDSIGNAL */  // the mean of two magnitudes drops its last bit
  reg [       23:0] msum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [       12:0] sx4;
  reg [       12:0] sx6;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      g4[r] = ~bad[4][r];
      g5[r] = ~bad[5][r];
      g6[r] = ~bad[6][r];
      msum  = {1'b0, mag[r*SLOTS+4]} + {1'b0, mag[r*SLOTS+6]};
      sx4   = sx[r*WINS+4];
      sx6   = sx[r*WINS+6];
      if (g4[r] && g6[r]) begin
        mr[r]  = msum[23:1];
        xs2[r] = $unsigned($signed({sx4[12], sx4}) + $signed({sx6[12], sx6}));
      end else if (g6[r]) begin
        mr[r]  = mag[r*SLOTS+6];
        xs2[r] = {sx6, 1'b0};
      end else if (g4[r]) begin
        mr[r]  = mag[r*SLOTS+4];
        xs2[r] = {sx4, 1'b0};
      end else begin
        mr[r]  = mag[r*SLOTS+5];
        xs2[r] = {sx[r*WINS+5], 1'b0};
      end
    end
  end

  reg [READERS-1:0] good_a1;
  reg [       22:0] mr_a1   [0:READERS-1];
  reg [       13:0] xs2_a1  [0:READERS-1];

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mr_a1[r]  <= mr[r];
      xs2_a1[r] <= xs2[r];
    end
    good_a1 <= g4 | g5 | g6;
  end

  // --------------------------------------------------------------------------
  // A4: reference window in place of lost guaranteed windows
  // --------------------------------------------------------------------------
  // A reader with windows 4 to 6 all flagged takes its own copy of the lead
  // reader's reference window, when the lead reader's set holds two windows or
  // more and none of them is guaranteed.
  reg [READERS-1:0] stand_in;
  reg [       22:0] mr_ref   [0:READERS-1];
  reg [       13:0] xs2_ref  [0:READERS-1];
  reg [READERS-1:0] bad_ref;
  reg [       22:0] mr_sel   [0:READERS-1];
  reg [        4:0] lead     [0:READERS-1];

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mr_ref[r]  = 23'd0;
      xs2_ref[r] = 14'd0;
      bad_ref[r] = 1'b1;
      for (k = 0; k < WINS; k = k + 1) begin
        if (ref_win_a3 == k[3:0]) begin
          mr_ref[r]  = mag[r*SLOTS+k];
          xs2_ref[r] = {sx[r*WINS+k], 1'b0};
          bad_ref[r] = bad[k][r];
        end
      end
      stand_in[r] = ~good_a1[r] && ref_ok_a3 && ~bad_ref[r];
      mr_sel[r]   = stand_in[r] ? mr_ref[r] : mr_a1[r];
      lead[r]     = 5'd0;
      for (b = 0; b < 23; b = b + 1) begin
        if (mr_sel[r][b]) lead[r] = b[4:0];
      end
    end
  end

  reg [22:0] mr_a4  [0:READERS-1];
  reg [ 4:0] lead_a4[0:READERS-1];

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mr_a4[r]        <= mr_sel[r];
      lead_a4[r]      <= lead[r];
      dc_a4[r*14+:14] <= stand_in[r] ? xs2_ref[r] : xs2_a1[r];
    end
    dc_ok_a4 <= good_a1 | stand_in;
  end

  // --------------------------------------------------------------------------
  // A5, A6: gain
  // --------------------------------------------------------------------------
  wire [READERS*16-1:0] recip;

  genvar gr;
  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_recip
      /* verilator lint_off UNUSEDSIGNAL */  // six bits below the leading one index the table
      wire [22:0] mr_sh = mr_a4[gr] >> (lead_a4[gr] - 5'd6);
      /* verilator lint_on UNUSEDSIGNAL */
      kkp_itr_recip u_recip (
          .index(mr_sh[5:0]),
          .recip(recip[gr*16+:16])
      );
    end
  endgenerate

  reg [24:0] gp_a5 [0:READERS-1];
  reg [38:0] gfull;
  reg [38:0] gshift[0:READERS-1];

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gfull     = {14'd0, gp_a5[r]} * 39'd13385;
      gshift[r] = gfull >> (lead_a4[r] + 5'd7);
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gp_a5[r] <= {16'd0, pref} * {9'd0, recip[r*16+:16]};
      gain_a6[r*16+:16] <= (gshift[r] > 39'd65535) ? 16'hFFFF : gshift[r][15:0];
      gain_ok_a6[r] <= dc_ok_a4[r] && (pref != 9'd0) && (mr_a4[r] >= 23'd64);
    end
  end

endmodule
