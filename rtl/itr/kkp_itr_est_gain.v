// ============================================================================
// kkp_itr_est_gain.v : gain and DC loads of each reader
// ============================================================================

module kkp_itr_est_gain #(
    parameter integer READERS = 2
) (
    input  wire                     clk,
    input  wire [              8:0] pref,
    input  wire [READERS*16*23-1:0] win_mag,
    /* verilator lint_off UNUSEDSIGNAL */  // only windows 4 to 6 give the gain and DC
    input  wire [   11*READERS-1:0] win_bad,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     vld_e4,
    input  wire [              3:0] tag_e4,
    input  wire [   READERS*13-1:0] x_e4,
    output reg  [      READERS-1:0] good_a1,
    output reg  [   READERS*14-1:0] dc_a1,
    output reg  [   READERS*16-1:0] gain_a3,
    output reg  [      READERS-1:0] gain_ok_a3
);

  localparam integer SLOTS = 16;

  integer r;
  integer k;
  integer b;

  // --------------------------------------------------------------------------
  // Guaranteed windows of each reader
  // --------------------------------------------------------------------------
  reg [22:0] mag[0:READERS*SLOTS-1];
  reg [READERS-1:0] bad[4:6];
  reg [12:0] sx4[0:READERS-1];
  reg [12:0] sx5[0:READERS-1];
  reg [12:0] sx6[0:READERS-1];

  always @(*) begin
    for (k = 0; k < READERS * SLOTS; k = k + 1) begin
      mag[k] = win_mag[k*23+:23];
    end
    bad[4] = win_bad[4*READERS+:READERS];
    bad[5] = win_bad[5*READERS+:READERS];
    bad[6] = win_bad[6*READERS+:READERS];
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      if (vld_e4 && tag_e4 == 4'd4) sx4[r] <= x_e4[r*13+:13];
      if (vld_e4 && tag_e4 == 4'd5) sx5[r] <= x_e4[r*13+:13];
      if (vld_e4 && tag_e4 == 4'd6) sx6[r] <= x_e4[r*13+:13];
    end
  end

  // --------------------------------------------------------------------------
  // A1: gain and DC inputs
  // --------------------------------------------------------------------------
  // Windows 4, 5 and 6 lie in the preamble for every gate lead. Each reader's
  // own clean ones give its gain and DC, in the readers' own order.
  reg [READERS-1:0] g4;
  reg [READERS-1:0] g5;
  reg [READERS-1:0] g6;
  reg [       22:0] mr   [0:READERS-1];
  reg [       13:0] xs2  [0:READERS-1];
  reg [        4:0] lead [0:READERS-1];
  /* verilator lint_off UNUSEDSIGNAL */  // the mean of two magnitudes drops its last bit
  reg [       23:0] msum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      g4[r] = ~bad[4][r];
      g5[r] = ~bad[5][r];
      g6[r] = ~bad[6][r];
      msum  = {1'b0, mag[r*SLOTS+4]} + {1'b0, mag[r*SLOTS+6]};
      if (g4[r] && g6[r]) begin
        mr[r]  = msum[23:1];
        xs2[r] = $unsigned($signed({sx4[r][12], sx4[r]}) + $signed({sx6[r][12], sx6[r]}));
      end else if (g6[r]) begin
        mr[r]  = mag[r*SLOTS+6];
        xs2[r] = {sx6[r], 1'b0};
      end else if (g4[r]) begin
        mr[r]  = mag[r*SLOTS+4];
        xs2[r] = {sx4[r], 1'b0};
      end else begin
        mr[r]  = mag[r*SLOTS+5];
        xs2[r] = {sx5[r], 1'b0};
      end
      lead[r] = 5'd0;
      for (b = 0; b < 23; b = b + 1) begin
        if (mr[r][b]) lead[r] = b[4:0];
      end
    end
  end

  reg [22:0] mr_a1  [0:READERS-1];
  reg [ 4:0] lead_a1[0:READERS-1];

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mr_a1[r]        <= mr[r];
      dc_a1[r*14+:14] <= xs2[r];
      lead_a1[r]      <= lead[r];
    end
    good_a1 <= g4 | g5 | g6;
  end

  // --------------------------------------------------------------------------
  // A2, A3: gain
  // --------------------------------------------------------------------------
  wire [READERS*16-1:0] recip;

  genvar gr;
  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_recip
      /* verilator lint_off UNUSEDSIGNAL */  // six bits below the leading one index the table
      wire [22:0] mr_sh = mr_a1[gr] >> (lead_a1[gr] - 5'd6);
      /* verilator lint_on UNUSEDSIGNAL */
      kkp_itr_recip u_recip (
          .index(mr_sh[5:0]),
          .recip(recip[gr*16+:16])
      );
    end
  endgenerate

  reg [24:0] gp_a2 [0:READERS-1];
  reg [38:0] gfull;
  reg [38:0] gshift[0:READERS-1];

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gfull     = {14'd0, gp_a2[r]} * 39'd13385;
      gshift[r] = gfull >> (lead_a1[r] + 5'd7);
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gp_a2[r] <= {16'd0, pref} * {9'd0, recip[r*16+:16]};
      gain_a3[r*16+:16] <= (gshift[r] > 39'd65535) ? 16'hFFFF : gshift[r][15:0];
      gain_ok_a3[r] <= good_a1[r] && (pref != 9'd0) && (mr_a1[r] >= 23'd64);
    end
  end

endmodule
