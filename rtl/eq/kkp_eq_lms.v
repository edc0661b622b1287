// ============================================================================
// kkp_eq_lms.v : LMS on taps and target, error power
// ============================================================================

module kkp_eq_lms #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer LAG     = 5
) (
    input wire clk,
    input wire rst_n,

    // baud stream, for the tap inputs
    input wire [                 3:0] bd_cnt,
    input wire [READERS*LANES*10-1:0] bd_smp,
    input wire                        bd_sof,
    input wire                        bd_sof_cmd,

    // command entry and step sizes
    input wire [READERS*96-1:0] cmd_seed,
    input wire [          23:0] cmd_tgt,
    input wire                  cmd_freeze,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved LMS_GAIN bits are ignored
    input wire [          31:0] cfg_lms_gain,
    /* verilator lint_on UNUSEDSIGNAL */

    // decision stream
    input wire [        3:0] ld_cnt,
    input wire [LANES*8-1:0] ld_smp,
    input wire [  LANES-1:0] ld_dec,
    input wire [  LANES-1:0] ld_era,
    input wire               ld_sof,
    input wire               ld_eof,

    // adapted state
    output wire [READERS*12*12-1:0] lms_coef,
    output wire [             23:0] lms_tgt,

    // error power
    output reg        eq_mse_vld,
    output reg [15:0] eq_mse
);

  `include "kkp_defs.vh"
  `include "kkp_regs.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer BW = KKP_BAUD_W;
  localparam integer YW = KKP_EQ_W;
  localparam integer GW = KKP_TGT_W;
  localparam integer TAPS = KKP_EQ_TAPS;
  localparam integer FRAC = 10;
  localparam integer WW = 16 + FRAC;
  localparam integer ERW = 12;
  localparam integer PGW = ERW + BW;
  localparam integer GSW = PGW + 3;
  localparam integer HSW = ERW + 3;
  localparam integer RW = GSW + FRAC + 1;
  localparam signed [RW:0] ACC_MAX = (1 <<< (WW - 1)) - 1;
  localparam signed [RW:0] ACC_MIN = -(1 <<< (WW - 1));
  localparam integer SQW = 20;
  localparam integer ACCW = 32;
  localparam integer HIST = 16;
  localparam integer WIN = HIST + LANES;
  localparam integer CURSOR = 3;
  localparam integer MSE_SH = 7;
  localparam integer INH = LAG - 1;
  localparam signed [PGW-1:0] ZERO_PG = {PGW{1'b0}};
  localparam signed [ERW-1:0] ZERO_ER = {ERW{1'b0}};
  localparam signed [GSW-1:0] ZERO_GS = {GSW{1'b0}};
  localparam signed [HSW-1:0] ZERO_HS = {HSW{1'b0}};
  localparam [5:0] SETTLE_POS = 6'd16;
  localparam [12:0] MSE_FULL = 13'd2048;

  // ---------------------------------------------------------------------------
  // Command load
  // ---------------------------------------------------------------------------
  wire       load_now = bd_sof & bd_sof_cmd;
  wire [4:0] step_tap = cfg_lms_gain[4:0];
  wire [4:0] step_tgt = cfg_lms_gain[12:8];

  // The decision stream runs LAG cycles behind the load, so its lanes up to
  // then belong to the previous command and must not move the new seeds.
  reg  [2:0] inh_cnt;
  wire       inhibit = load_now | (inh_cnt != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inh_cnt <= 3'd0;
    end else if (load_now) begin
      inh_cnt <= INH[2:0];
    end else if (inh_cnt != 3'd0) begin
      inh_cnt <= inh_cnt - 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Baud delay to the decision stream
  // ---------------------------------------------------------------------------
  reg     [                 3:0] dly_cnt[0:LAG-1];
  reg     [READERS*LANES*BW-1:0] dly_smp[0:LAG-1];
  integer                        dd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (dd = 0; dd < LAG; dd = dd + 1) begin
        dly_cnt[dd] <= 4'd0;
        dly_smp[dd] <= {READERS * LANES * BW{1'b0}};
      end
    end else begin
      dly_cnt[0] <= bd_cnt;
      dly_smp[0] <= bd_smp;
      for (dd = 1; dd < LAG; dd = dd + 1) begin
        dly_cnt[dd] <= dly_cnt[dd-1];
        dly_smp[dd] <= dly_smp[dd-1];
      end
    end
  end

  wire [                 3:0] tap_cnt = dly_cnt[LAG-1];
  wire [READERS*LANES*BW-1:0] tap_smp = dly_smp[LAG-1];

  // ---------------------------------------------------------------------------
  // Tap input window
  // ---------------------------------------------------------------------------
  // Lane i of the decision stream carries baud m+i-8, whose tap k input is
  // window entry HIST+i-(8-CURSOR)-k.
  reg  [              BW-1:0] hist_x                   [0:READERS*HIST-1];
  wire [              BW-1:0] win_x                    [ 0:READERS*WIN-1];

  genvar r, j;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_win_r
      for (j = 0; j < WIN; j = j + 1) begin : g_win_j
        if (j < HIST) begin : g_old
          assign win_x[r*WIN+j] = hist_x[r*HIST+j];
        end else begin : g_new
          assign win_x[r*WIN+j] = tap_smp[(r*LANES+j-HIST)*BW+:BW];
        end
      end
    end
  endgenerate

  integer hc, hr, hj;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hj = 0; hj < READERS * HIST; hj = hj + 1) hist_x[hj] <= {BW{1'b0}};
    end else begin
      for (hc = 1; hc <= LANES; hc = hc + 1) begin
        if (tap_cnt == hc[3:0]) begin
          for (hr = 0; hr < READERS; hr = hr + 1) begin
            for (hj = 0; hj < HIST; hj = hj + 1) hist_x[hr*HIST+hj] <= win_x[hr*WIN+hj+hc];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adapted state
  // ---------------------------------------------------------------------------
  reg signed  [WW-1:0] tap_q                               [0:READERS*TAPS-1];
  reg signed  [GW-1:0] g0_q;
  reg signed  [WW-1:0] v1_q;
  reg signed  [WW-1:0] v2_q;
  reg                  freeze_q;

  wire signed [GW-1:0] g1_code = $signed(v1_q[WW-1:WW-GW]);
  wire signed [GW-1:0] g2_code = $signed(v2_q[WW-1:WW-GW]);

  assign lms_tgt = {g2_code, g1_code, g0_q};

  wire signed [ERW-1:0] g0_ext = $signed({{(ERW - GW) {g0_q[GW-1]}}, g0_q});
  wire signed [ERW-1:0] g1_ext = $signed({{(ERW - GW) {g1_code[GW-1]}}, g1_code});
  wire signed [ERW-1:0] g2_ext = $signed({{(ERW - GW) {g2_code[GW-1]}}, g2_code});

  genvar t;
  generate
    for (t = 0; t < READERS * TAPS; t = t + 1) begin : g_tap_out
      assign lms_coef[t*12+:12] = tap_q[t][WW-1:FRAC+4];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 1: error, eligibility, products
  // ---------------------------------------------------------------------------
  reg        [    1:0] dec_hist;
  reg        [    4:0] pos_q;
  reg        [   11:0] mse_cnt_q;

  reg                  dseq      [0:LANES+1];
  reg signed [ERW-1:0] err       [0:LANES-1];
  reg signed [ERW-1:0] ideal     [0:LANES-1];
  reg                  measured  [0:LANES-1];
  reg                  adapted   [0:LANES-1];
  reg                  in_win    [0:LANES-1];
  reg        [    5:0] pos_base;
  reg        [    5:0] pos_lane;
  reg        [   12:0] mse_run;
  reg        [   12:0] mse_base;
  integer              l;

  always @(*) begin
    dseq[0] = dec_hist[1];
    dseq[1] = dec_hist[0];
    for (l = 0; l < LANES; l = l + 1) dseq[l+2] = ld_dec[l];

    pos_base = ld_sof ? 6'd0 : {1'b0, pos_q};
    mse_base = ld_sof ? 13'd0 : {1'b0, mse_cnt_q};
    mse_run  = mse_base;
    for (l = 0; l < LANES; l = l + 1) begin
      ideal[l] = (dseq[l+2] ? g0_ext : -g0_ext)
               + (dseq[l+1] ? g1_ext : -g1_ext)
               + (dseq[l]   ? g2_ext : -g2_ext);
      err[l] = $signed({{(ERW - YW) {ld_smp[l*YW+YW-1]}}, ld_smp[l*YW+:YW]}) - ideal[l];

      pos_lane = pos_base + l[5:0];
      measured[l] = (l < $signed({28'd0, ld_cnt})) && (pos_lane >= SETTLE_POS) && !ld_era[l];
      adapted[l] = measured[l] && !inhibit;
      in_win[l] = measured[l] && (mse_run < MSE_FULL);
      if (measured[l] && mse_run < MSE_FULL) mse_run = mse_run + 13'd1;
    end
  end

  reg signed [PGW-1:0] prod   [0:READERS*LANES*TAPS-1];
  reg signed [SQW-1:0] square [0:LANES-1];
  integer cr, cl, ck;

  always @(*) begin
    for (cr = 0; cr < READERS; cr = cr + 1) begin
      for (cl = 0; cl < LANES; cl = cl + 1) begin
        for (ck = 0; ck < TAPS; ck = ck + 1) begin
          prod[(cr*LANES+cl)*TAPS+ck] = err[cl] * $signed({{(ERW-BW){win_x[cr*WIN+HIST+cl-(8-CURSOR)-ck][BW-1]}},
                                                           win_x[cr*WIN+HIST+cl-(8-CURSOR)-ck]});
        end
      end
    end
    for (cl = 0; cl < LANES; cl = cl + 1) square[cl] = err[cl] * err[cl];
  end

  reg signed [PGW-1:0] pg_s1  [0:READERS*LANES*TAPS-1];
  reg signed [ERW-1:0] th_s1  [           0:2*LANES-1];
  reg        [SQW-1:0] sq_s1  [             0:LANES-1];
  reg                  sof_s1;
  reg                  eof_s1;
  integer pr, pl, pk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (pl = 0; pl < READERS * LANES * TAPS; pl = pl + 1) pg_s1[pl] <= {PGW{1'b0}};
      for (pl = 0; pl < 2 * LANES; pl = pl + 1) th_s1[pl] <= {ERW{1'b0}};
      for (pl = 0; pl < LANES; pl = pl + 1) sq_s1[pl] <= {SQW{1'b0}};
      sof_s1 <= 1'b0;
      eof_s1 <= 1'b0;
    end else begin
      for (pr = 0; pr < READERS; pr = pr + 1) begin
        for (pl = 0; pl < LANES; pl = pl + 1) begin
          for (pk = 0; pk < TAPS; pk = pk + 1) begin
            pg_s1[(pr*LANES+pl)*TAPS+pk] <= adapted[pl] ? prod[(pr*LANES+pl)*TAPS+pk] : ZERO_PG;
          end
        end
      end
      for (pl = 0; pl < LANES; pl = pl + 1) begin
        th_s1[pl]       <= !adapted[pl] ? ZERO_ER : (dseq[pl+1] ? err[pl] : -err[pl]);
        th_s1[LANES+pl] <= !adapted[pl] ? ZERO_ER : (dseq[pl] ? err[pl] : -err[pl]);
        sq_s1[pl]       <= in_win[pl] ? $unsigned(square[pl]) : {SQW{1'b0}};
      end
      sof_s1 <= ld_sof;
      eof_s1 <= ld_eof;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 state: decisions, positions, window count
  // ---------------------------------------------------------------------------
  reg [5:0] pos_end;
  integer hl;
  always @(*) begin
    pos_end = pos_base + {2'b00, ld_cnt};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_hist  <= 2'b00;
      pos_q     <= 5'd0;
      mse_cnt_q <= 12'd0;
    end else begin
      for (hl = 0; hl <= LANES; hl = hl + 1) begin
        if (ld_cnt == hl[3:0]) dec_hist <= {dseq[hl], dseq[hl+1]};
      end
      pos_q     <= (pos_end >= SETTLE_POS) ? SETTLE_POS[4:0] : pos_end[4:0];
      mse_cnt_q <= mse_run[11:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: gradient sums and error power
  // ---------------------------------------------------------------------------
  reg signed [ GSW-1:0] grad_s2  [0:READERS*TAPS-1];
  reg signed [ HSW-1:0] tgrad_s2 [             0:1];
  reg        [ACCW-1:0] mse_acc;
  reg                   mse_pend;

  reg signed [ GSW-1:0] grad_sum [0:READERS*TAPS-1];
  reg signed [ HSW-1:0] tgrad_sum[             0:1];
  reg        [ACCW-1:0] sq_sum;
  integer sr, sk, sl;

  always @(*) begin
    for (sr = 0; sr < READERS; sr = sr + 1) begin
      for (sk = 0; sk < TAPS; sk = sk + 1) begin
        grad_sum[sr*TAPS+sk] = {GSW{1'b0}};
        for (sl = 0; sl < LANES; sl = sl + 1) begin
          grad_sum[sr*TAPS+sk] = grad_sum[sr*TAPS+sk] + $signed(
              {{(GSW - PGW) {pg_s1[(sr*LANES+sl)*TAPS+sk][PGW-1]}}, pg_s1[(sr*LANES+sl)*TAPS+sk]});
        end
      end
    end
    tgrad_sum[0] = {HSW{1'b0}};
    tgrad_sum[1] = {HSW{1'b0}};
    sq_sum       = {ACCW{1'b0}};
    for (sl = 0; sl < LANES; sl = sl + 1) begin
      tgrad_sum[0] = tgrad_sum[0] + $signed({{(HSW - ERW) {th_s1[sl][ERW-1]}}, th_s1[sl]});
      tgrad_sum[1] = tgrad_sum[1] +
          $signed({{(HSW - ERW) {th_s1[LANES+sl][ERW-1]}}, th_s1[LANES+sl]});
      sq_sum = sq_sum + {{(ACCW - SQW) {1'b0}}, sq_s1[sl]};
    end
  end

  integer gi;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (gi = 0; gi < READERS * TAPS; gi = gi + 1) grad_s2[gi] <= {GSW{1'b0}};
      tgrad_s2[0] <= {HSW{1'b0}};
      tgrad_s2[1] <= {HSW{1'b0}};
      mse_acc     <= {ACCW{1'b0}};
      mse_pend    <= 1'b0;
    end else begin
      // A command load drops the gradient in flight from the old command.
      for (gi = 0; gi < READERS * TAPS; gi = gi + 1) begin
        grad_s2[gi] <= load_now ? ZERO_GS : grad_sum[gi];
      end
      tgrad_s2[0] <= load_now ? ZERO_HS : tgrad_sum[0];
      tgrad_s2[1] <= load_now ? ZERO_HS : tgrad_sum[1];
      mse_acc     <= (sof_s1 ? {ACCW{1'b0}} : mse_acc) + sq_sum;
      mse_pend    <= eof_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: tap and target update
  // ---------------------------------------------------------------------------
  // The gradient is scaled to the accumulator LSB, FRAC bits below the tap
  // and target LSBs, before the step shift rounds it.
  function signed [WW-1:0] sat_add;
    input signed [WW-1:0] base;
    input signed [GSW-1:0] grad;
    input [4:0] shift;
    input negate;
    reg signed [RW-1:0] scaled;
    reg signed [RW-1:0] rounded;
    reg signed [  RW:0] sum;
    begin
      scaled = $signed({grad[GSW-1], grad, {FRAC{1'b0}}});
      rounded = (scaled + ((shift == 5'd0) ? 0 : (1 <<< (shift - 5'd1)))) >>> shift;
      sum = negate ?
          ($signed({{(RW + 1 - WW) {base[WW-1]}}, base}) - $signed({rounded[RW-1], rounded})) :
          ($signed({{(RW + 1 - WW) {base[WW-1]}}, base}) + $signed({rounded[RW-1], rounded}));
      if (sum > ACC_MAX) begin
        sat_add = ACC_MAX[WW-1:0];
      end else if (sum < ACC_MIN) begin
        sat_add = ACC_MIN[WW-1:0];
      end else begin
        sat_add = $signed(sum[WW-1:0]);
      end
    end
  endfunction

  integer ur;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ur = 0; ur < READERS * TAPS; ur = ur + 1) tap_q[ur] <= {WW{1'b0}};
      g0_q     <= {GW{1'b0}};
      v1_q     <= {WW{1'b0}};
      v2_q     <= {WW{1'b0}};
      freeze_q <= 1'b0;
    end else if (load_now) begin
      for (ur = 0; ur < READERS * TAPS; ur = ur + 1) begin
        tap_q[ur] <= $signed({cmd_seed[8*ur+:8], {(WW - 8) {1'b0}}});
      end
      g0_q     <= $signed(cmd_tgt[7:0]);
      v1_q     <= $signed({cmd_tgt[15:8], {(WW - 8) {1'b0}}});
      v2_q     <= $signed({cmd_tgt[23:16], {(WW - 8) {1'b0}}});
      freeze_q <= cmd_freeze;
    end else if (!freeze_q) begin
      for (ur = 0; ur < READERS * TAPS; ur = ur + 1) begin
        tap_q[ur] <= sat_add(tap_q[ur], grad_s2[ur], step_tap, 1'b1);
      end
      v1_q <= sat_add(
          v1_q, $signed({{(GSW - HSW) {tgrad_s2[0][HSW-1]}}, tgrad_s2[0]}), step_tgt, 1'b0
      );
      v2_q <= sat_add(
          v2_q, $signed({{(GSW - HSW) {tgrad_s2[1][HSW-1]}}, tgrad_s2[1]}), step_tgt, 1'b0
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Error power report
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_mse_vld <= 1'b0;
      eq_mse     <= 16'd0;
    end else begin
      eq_mse_vld <= mse_pend;
      if (mse_pend) begin
        eq_mse <= (|mse_acc[ACCW-1:MSE_SH+16]) ? 16'hFFFF : mse_acc[MSE_SH+:16];
      end
    end
  end

endmodule
