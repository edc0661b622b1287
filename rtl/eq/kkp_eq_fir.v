// ============================================================================
// kkp_eq_fir.v : baud history, per-reader FIR and reader sum
// ============================================================================

module kkp_eq_fir #(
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

    // coefficients of this cycle, 12 bits, LSB 2^-10
    input wire [READERS*12*12-1:0] fir_coef,

    // equalized stream
    output reg [        3:0] eq_cnt,
    output reg [LANES*8-1:0] eq_smp,
    output reg [  LANES-1:0] eq_era,
    output reg               eq_sof,
    output reg               eq_sof_cmd,
    output reg               eq_eof
);

  `include "kkp_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer BW = KKP_BAUD_W;
  localparam integer EW = KKP_EQ_W;
  localparam integer TAPS = KKP_EQ_TAPS;
  localparam integer CW = 12;
  localparam integer PW = BW + CW;
  localparam integer AW = PW + 5;
  localparam integer HIST = TAPS - 1;
  localparam integer PRE = 3;
  localparam integer WIN = HIST + LANES;
  localparam integer RND = 10;

  // ---------------------------------------------------------------------------
  // Baud window: history then this cycle's lanes
  // ---------------------------------------------------------------------------
  reg  [BW-1:0] hist_x[0:READERS*HIST-1];
  reg           hist_e[        0:HIST-1];
  wire [BW-1:0] win_x [ 0:READERS*WIN-1];
  wire          win_e [         0:WIN-1];

  genvar r, j;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_win_r
      for (j = 0; j < WIN; j = j + 1) begin : g_win_j
        if (j < HIST) begin : g_old
          assign win_x[r*WIN+j] = hist_x[r*HIST+j];
        end else begin : g_new
          assign win_x[r*WIN+j] = bd_smp[(r*LANES+j-HIST)*BW+:BW];
        end
      end
    end
    for (j = 0; j < WIN; j = j + 1) begin : g_win_e
      if (j < HIST) begin : g_old
        assign win_e[j] = hist_e[j];
      end else begin : g_new
        assign win_e[j] = bd_era[j-HIST];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // History shift by the count
  // ---------------------------------------------------------------------------
  integer hc, hr, hj;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hj = 0; hj < READERS * HIST; hj = hj + 1) hist_x[hj] <= {BW{1'b0}};
      for (hj = 0; hj < HIST; hj = hj + 1) hist_e[hj] <= 1'b0;
    end else begin
      for (hc = 1; hc <= LANES; hc = hc + 1) begin
        if (bd_cnt == hc[3:0]) begin
          for (hr = 0; hr < READERS; hr = hr + 1) begin
            for (hj = 0; hj < HIST; hj = hj + 1) hist_x[hr*HIST+hj] <= win_x[hr*WIN+hj+hc];
          end
          for (hj = 0; hj < HIST; hj = hj + 1) hist_e[hj] <= win_e[hj+hc];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: products
  // ---------------------------------------------------------------------------
  // Lane i computes baud m+i-3, so tap k takes window entry HIST+i-k.
  reg signed [PW-1:0] prod_s1[0:READERS*LANES*TAPS-1];
  integer pr, pi, pk;

  always @(posedge clk) begin
    for (pr = 0; pr < READERS; pr = pr + 1) begin
      for (pi = 0; pi < LANES; pi = pi + 1) begin
        for (pk = 0; pk < TAPS; pk = pk + 1) begin
          prod_s1[(pr*LANES+pi)*TAPS+pk] <= $signed(fir_coef[(pr*TAPS+pk)*CW+:CW]) *
              $signed({{(CW - BW) {win_x[pr*WIN+HIST+pi-pk][BW-1]}}, win_x[pr*WIN+HIST+pi-pk]});
        end
      end
    end
  end

  reg     [      3:0] cnt_s1;
  reg     [LANES-1:0] era_s1;
  reg                 sof_s1;
  reg                 sof_cmd_s1;
  reg                 eof_s1;
  integer             ei;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_s1     <= 4'd0;
      era_s1     <= {LANES{1'b0}};
      sof_s1     <= 1'b0;
      sof_cmd_s1 <= 1'b0;
      eof_s1     <= 1'b0;
    end else begin
      cnt_s1 <= bd_cnt;
      for (ei = 0; ei < LANES; ei = ei + 1) era_s1[ei] <= win_e[HIST+ei-PRE];
      sof_s1     <= bd_sof;
      sof_cmd_s1 <= bd_sof_cmd;
      eof_s1     <= bd_eof;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: sum over taps and readers, round, saturate
  // ---------------------------------------------------------------------------
  reg signed [AW-1:0] acc     [0:LANES-1];
  reg signed [AW-1:0] acc_rnd [0:LANES-1];
  reg        [EW-1:0] smp_next[0:LANES-1];
  integer sl, sr, sk;

  always @(*) begin
    for (sl = 0; sl < LANES; sl = sl + 1) begin
      acc[sl] = {AW{1'b0}};
      for (sr = 0; sr < READERS; sr = sr + 1) begin
        for (sk = 0; sk < TAPS; sk = sk + 1) begin
          acc[sl] = acc[sl] + $signed({{(AW - PW) {prod_s1[(sr*LANES+sl)*TAPS+sk][PW-1]}},
                                       prod_s1[(sr*LANES+sl)*TAPS+sk]});
        end
      end
      acc_rnd[sl] = (acc[sl] + (1 <<< (RND - 1))) >>> RND;
      if (acc_rnd[sl] > 127) begin
        smp_next[sl] = 8'h7F;
      end else if (acc_rnd[sl] < -128) begin
        smp_next[sl] = 8'h80;
      end else begin
        smp_next[sl] = acc_rnd[sl][EW-1:0];
      end
    end
  end

  integer ol;
  always @(posedge clk) begin
    for (ol = 0; ol < LANES; ol = ol + 1) eq_smp[ol*EW+:EW] <= smp_next[ol];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_cnt     <= 4'd0;
      eq_era     <= {LANES{1'b0}};
      eq_sof     <= 1'b0;
      eq_sof_cmd <= 1'b0;
      eq_eof     <= 1'b0;
    end else begin
      eq_cnt     <= cnt_s1;
      eq_era     <= era_s1;
      eq_sof     <= sof_s1;
      eq_sof_cmd <= sof_cmd_s1;
      eq_eof     <= eof_s1;
    end
  end

endmodule
