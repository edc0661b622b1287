// ============================================================================
// kkp_eq_fir.v : baud history, per-reader FIR and reader sum
// ============================================================================

module kkp_eq_fir #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer STAGES  = 2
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
  // Products, registered when the FIR takes two stages
  // ---------------------------------------------------------------------------
  // Lane i computes baud m+i-3, so tap k takes window entry HIST+i-k.
  reg signed [PW-1:0] prod_now[0:READERS*LANES*TAPS-1];
  wire signed [PW-1:0] prod_sum[0:READERS*LANES*TAPS-1];
  reg [LANES-1:0] era_now;
  integer pr, pi, pk;

  always @(*) begin
    for (pr = 0; pr < READERS; pr = pr + 1) begin
      for (pi = 0; pi < LANES; pi = pi + 1) begin
        for (pk = 0; pk < TAPS; pk = pk + 1) begin
          prod_now[(pr*LANES+pi)*TAPS+pk] = $signed(fir_coef[(pr*TAPS+pk)*CW+:CW]) *
              $signed({{(CW - BW) {win_x[pr*WIN+HIST+pi-pk][BW-1]}}, win_x[pr*WIN+HIST+pi-pk]});
        end
      end
    end
    for (pi = 0; pi < LANES; pi = pi + 1) era_now[pi] = win_e[HIST+pi-PRE];
  end

  wire [      3:0] cnt_sum;
  wire [LANES-1:0] era_sum;
  wire             sof_sum;
  wire             sof_cmd_sum;
  wire             eof_sum;

  generate
    if (STAGES == 2) begin : g_two
      reg signed [   PW-1:0] prod_s1    [0:READERS*LANES*TAPS-1];
      reg        [      3:0] cnt_s1;
      reg        [LANES-1:0] era_s1;
      reg                    sof_s1;
      reg                    sof_cmd_s1;
      reg                    eof_s1;
      integer                qi;

      always @(posedge clk) begin
        for (qi = 0; qi < READERS * LANES * TAPS; qi = qi + 1) prod_s1[qi] <= prod_now[qi];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_s1     <= 4'd0;
          era_s1     <= {LANES{1'b0}};
          sof_s1     <= 1'b0;
          sof_cmd_s1 <= 1'b0;
          eof_s1     <= 1'b0;
        end else begin
          cnt_s1     <= bd_cnt;
          era_s1     <= era_now;
          sof_s1     <= bd_sof;
          sof_cmd_s1 <= bd_sof_cmd;
          eof_s1     <= bd_eof;
        end
      end

      for (j = 0; j < READERS * LANES * TAPS; j = j + 1) begin : g_prod
        assign prod_sum[j] = prod_s1[j];
      end
      assign cnt_sum     = cnt_s1;
      assign era_sum     = era_s1;
      assign sof_sum     = sof_s1;
      assign sof_cmd_sum = sof_cmd_s1;
      assign eof_sum     = eof_s1;
    end else begin : g_one
      for (j = 0; j < READERS * LANES * TAPS; j = j + 1) begin : g_prod
        assign prod_sum[j] = prod_now[j];
      end
      assign cnt_sum     = bd_cnt;
      assign era_sum     = era_now;
      assign sof_sum     = bd_sof;
      assign sof_cmd_sum = bd_sof_cmd;
      assign eof_sum     = bd_eof;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sum over taps and readers, round, saturate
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
          acc[sl] = acc[sl] + $signed({{(AW - PW) {prod_sum[(sr*LANES+sl)*TAPS+sk][PW-1]}},
                                       prod_sum[(sr*LANES+sl)*TAPS+sk]});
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
      eq_cnt     <= cnt_sum;
      eq_era     <= era_sum;
      eq_sof     <= sof_sum;
      eq_sof_cmd <= sof_cmd_sum;
      eq_eof     <= eof_sum;
    end
  end

endmodule
