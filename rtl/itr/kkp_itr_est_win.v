// ============================================================================
// kkp_itr_est_win.v : preamble window sums per reader
// ============================================================================

module kkp_itr_est_win #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer FRAG_W  = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [               23:0] step,
    /* verilator lint_off UNUSEDSIGNAL */  // the preamble frequency is a quarter of the ratio
    input  wire [               23:0] ratio,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                8:0] skew,
    input  wire [                4:0] ta_gb,
    input  wire [READERS*LANES*8-1:0] raw_smp,
    input  wire [  READERS*LANES-1:0] raw_ext,
    input  wire                       raw_sof,
    input  wire                       raw_gate,
    input  wire [         FRAG_W-1:0] raw_tag,
    output wire [          16*11-1:0] win_start,
    output wire [               23:0] win_inc,
    output wire [                4:0] win_shift,
    output wire                       fin_go,
    output reg                        fin_e3,
    output wire [     11*READERS-1:0] win_bad,
    output reg                        vld_e4,
    output reg  [         FRAG_W-1:0] frag_e4,
    output reg  [                3:0] tag_e4,
    output reg  [     READERS*21-1:0] ci_e4,
    output reg  [     READERS*21-1:0] cq_e4,
    output reg  [     READERS*13-1:0] x_e4
);

  localparam integer IDX_W = 11;
  localparam integer WINS = 11;
  localparam integer LAST = 10;
  // Starts of sixteen slots, so every 4-bit window number reads a defined start
  localparam integer SLOTS = 16;
  // Windows k and k + 4 share a bank, so a bank is free for a cycle between them
  localparam integer BANKS = 4;
  localparam [IDX_W-1:0] IDX_MAX = {IDX_W{1'b1}};
  localparam [IDX_W-1:0] BLOCK = LANES[IDX_W-1:0];

  integer                   l;
  integer                   r;
  integer                   k;

  // --------------------------------------------------------------------------
  // Window starts on a grid of 16 bits, reader 1's moved by the skew
  // --------------------------------------------------------------------------
  reg        [   IDX_W-1:0] wstart    [       0:SLOTS-1];
  reg        [        23:0] inc;
  reg signed [         4:0] wshift;
  /* verilator lint_off UNUSEDSIGNAL */  // the move is the product's whole samples, rounded
  reg signed [        33:0] skew_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [   IDX_W+1:0] wpos      [0:READERS*WINS-1];

  // Per reader and window: first and last sample summed, first and last flag
  // sample, and a start before the fragment's first sample
  reg        [   IDX_W-1:0] wbeg      [0:READERS*WINS-1];
  reg        [   IDX_W-1:0] wlast     [0:READERS*WINS-1];
  reg        [   IDX_W-1:0] fbeg      [0:READERS*WINS-1];
  reg        [   IDX_W-1:0] flast     [0:READERS*WINS-1];
  reg        [    WINS-1:0] wneg      [     0:READERS-1];
  reg        [   IDX_W-1:0] fend_at;
  reg        [LANES*24-1:0] inc_lane;
  reg        [        23:0] inc_block;
  /* verilator lint_off UNUSEDSIGNAL */  // a start is the whole part of 16k steps, rounded up
  reg        [        32:0] slot;
  /* verilator lint_on UNUSEDSIGNAL */

  reg        [   IDX_W-1:0] wstart_n  [       0:SLOTS-1];
  reg        [         8:0] wbit;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      wbit        = (k < WINS) ? {1'b0, k[3:0], 4'd0} : 9'd0;
      slot        = {9'd0, step} * {24'd0, wbit} + 33'h3F_FFFF;
      wstart_n[k] = slot[32:22];
    end
  end

  always @(*) begin
    skew_prod = $signed(skew) * $signed({1'b0, step}) + 34'sd134217728;
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < WINS; k = k + 1) begin
        wpos[r*WINS+k] = $signed({2'b00, wstart[k]}) +
            ((r == 0) ? 13'sd0 : {{8{wshift[4]}}, wshift});
      end
    end
  end

  // The grid is held from the raw tap's sof while the gate is high, because
  // the control unit may dispatch a command of another step a few cycles
  // before the fall reaches the raw tap. Between fragments it follows the port.
  reg grid_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_hold <= 1'b0;
    end else begin
      grid_hold <= raw_sof | (grid_hold & raw_gate);
    end
  end

  always @(posedge clk) begin
    if (!grid_hold) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        wstart[k] <= wstart_n[k];
      end
      wshift <= (READERS > 1) ? skew_prod[32:28] : 5'sd0;
      for (r = 0; r < READERS; r = r + 1) begin
        for (k = 0; k < WINS; k = k + 1) begin
          wneg[r][k] <= wpos[r*WINS+k][IDX_W+1];
          wbeg[r*WINS+k] <= wpos[r*WINS+k][IDX_W+1] ? {IDX_W{1'b0}} : wpos[r*WINS+k][IDX_W-1:0];
          wlast[r*WINS+k] <= wpos[r*WINS+k][IDX_W-1:0] + 11'd31;
          fbeg[r*WINS+k]  <= wpos[r*WINS+k][IDX_W+1] ? {6'd0, ta_gb} :
              wpos[r*WINS+k][IDX_W-1:0] + {6'd0, ta_gb};
          flast[r*WINS+k] <= wpos[r*WINS+k][IDX_W-1:0] + 11'd31 + {6'd0, ta_gb};
        end
      end
      fend_at <= (READERS > 1 && !wshift[4]) ? wstart[LAST] + {{6{wshift[4]}}, wshift} + 11'd31 +
          {6'd0, ta_gb} : wstart[LAST] + 11'd31 + {6'd0, ta_gb};
      inc <= {2'b00, ratio[23:2]};
      for (l = 0; l < LANES; l = l + 1) begin
        inc_lane[l*24+:24] <= inc * l[23:0];
      end
      inc_block <= inc * {13'd0, BLOCK};
    end
  end

  // --------------------------------------------------------------------------
  // Sample index and basis phase of lane 0
  // --------------------------------------------------------------------------
  reg  [IDX_W-1:0] index;
  reg  [     23:0] phase;
  wire [IDX_W-1:0] index_now = raw_sof ? {IDX_W{1'b0}} : index;
  wire [     23:0] phase_now = raw_sof ? 24'd0 : phase;
  wire [  IDX_W:0] index_add = {1'b0, index_now} + {1'b0, BLOCK};
  wire             live = index_now != IDX_MAX;
  wire [IDX_W-1:0] index_top = index_now + (BLOCK - 11'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= IDX_MAX;
      phase <= 24'd0;
    end else begin
      index <= index_add[IDX_W] ? IDX_MAX : index_add[IDX_W-1:0];
      phase <= phase_now + inc_block;
    end
  end

  // --------------------------------------------------------------------------
  // E1: table index, bank and flag masks, window ends
  // --------------------------------------------------------------------------
  reg     [      LANES*8-1:0] tix;
  reg     [READERS*LANES-1:0] in_bank[0:BANKS-1];
  reg     [READERS*LANES-1:0] flm    [ 0:WINS-1];
  reg     [ READERS*WINS-1:0] wend;
  reg                         fend;
  reg     [        IDX_W-1:0] n_l;
  /* verilator lint_off UNUSEDSIGNAL */  // the top eight bits of the rounded phase index the table
  reg     [             23:0] ph_r;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                     b;

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      in_bank[b] = {READERS * LANES{1'b0}};
    end
    for (l = 0; l < LANES; l = l + 1) begin
      n_l = index_now + l[IDX_W-1:0];
      ph_r = phase_now + inc_lane[l*24+:24] + 24'h00_8000;
      tix[l*8+:8] = ph_r[23:16];
      for (r = 0; r < READERS; r = r + 1) begin
        for (k = 0; k < WINS; k = k + 1) begin
          if (live && n_l >= wbeg[r*WINS+k] && n_l <= wlast[r*WINS+k]) begin
            in_bank[k%BANKS][r*LANES+l] = 1'b1;
          end
          flm[k][r*LANES+l] = live && (n_l >= fbeg[r*WINS+k]) && (n_l <= flast[r*WINS+k]);
        end
      end
    end
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < WINS; k = k + 1) begin
        wend[r*WINS+k] = live && (wlast[r*WINS+k] >= index_now) && (wlast[r*WINS+k] <= index_top);
      end
    end
    fend = live && (fend_at >= index_now) && (fend_at <= index_top);
  end

  // The finish cycle carries the last flag sample of window 10. Only a
  // fragment whose gate is still high then gets an estimate.
  assign fin_go = fend & raw_gate;

  reg [READERS*LANES*8-1:0] x_e1;
  reg [        LANES*8-1:0] tix_e1;
  reg [  READERS*LANES-1:0] bank_e1 [0:BANKS-1];
  reg [  READERS*LANES-1:0] bad_e1  [ 0:WINS-1];
  reg                       sof_e1;
  reg [   READERS*WINS-1:0] wend_e1;
  reg                       fin_e1;
  reg [         FRAG_W-1:0] tag_e1;

  always @(posedge clk) begin
    tix_e1 <= tix;
    x_e1   <= raw_smp;
    tag_e1 <= raw_tag;
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_e1[b] <= in_bank[b];
    end
    for (k = 0; k < WINS; k = k + 1) begin
      for (r = 0; r < READERS; r = r + 1) begin
        bad_e1[k][r*LANES+:LANES] <= raw_ext[r*LANES+:LANES] & flm[k][r*LANES+:LANES];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_e1  <= 1'b0;
      wend_e1 <= {READERS * WINS{1'b0}};
      fin_e1  <= 1'b0;
    end else begin
      sof_e1  <= raw_sof;
      wend_e1 <= wend;
      fin_e1  <= fin_go;
    end
  end

  // --------------------------------------------------------------------------
  // E2: basis products
  // --------------------------------------------------------------------------
  wire [LANES*8-1:0] cos_e1;
  wire [LANES*8-1:0] sin_e1;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_trig
      kkp_itr_trig u_trig (
          .index (tix_e1[gl*8+:8]),
          .cosine(cos_e1[gl*8+:8]),
          .sine  (sin_e1[gl*8+:8])
      );
    end
  endgenerate

  reg signed [15:0] pc [0:READERS*LANES-1];
  reg signed [15:0] ps [0:READERS*LANES-1];
  reg signed [15:0] xs;
  reg signed [15:0] cs;
  reg signed [15:0] sn;

  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        xs = $signed({{8{x_e1[(r*LANES+l)*8+7]}}, x_e1[(r*LANES+l)*8+:8]});
        cs = $signed({{8{cos_e1[l*8+7]}}, cos_e1[l*8+:8]});
        sn = $signed({{8{sin_e1[l*8+7]}}, sin_e1[l*8+:8]});
        pc[r*LANES+l] = xs * cs;
        ps[r*LANES+l] = xs * sn;
      end
    end
  end

  reg signed [             15:0] pc_e2   [0:READERS*LANES-1];
  reg signed [             15:0] ps_e2   [0:READERS*LANES-1];
  reg signed [              7:0] x_e2    [0:READERS*LANES-1];
  reg signed [              7:0] c_e2    [        0:LANES-1];
  reg signed [              7:0] s_e2    [        0:LANES-1];
  reg        [READERS*LANES-1:0] bank_e2 [        0:BANKS-1];
  reg        [      READERS-1:0] bad_e2  [         0:WINS-1];
  reg                            sof_e2;
  reg        [ READERS*WINS-1:0] wend_e2;
  reg                            fin_e2;
  reg        [       FRAG_W-1:0] tag_e2;

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        pc_e2[r*LANES+l] <= pc[r*LANES+l];
        ps_e2[r*LANES+l] <= ps[r*LANES+l];
        x_e2[r*LANES+l]  <= $signed(x_e1[(r*LANES+l)*8+:8]);
      end
      for (k = 0; k < WINS; k = k + 1) begin
        bad_e2[k][r] <= |bad_e1[k][r*LANES+:LANES];
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      c_e2[l] <= $signed(cos_e1[l*8+:8]);
      s_e2[l] <= $signed(sin_e1[l*8+:8]);
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_e2[b] <= bank_e1[b];
    end
    tag_e2 <= tag_e1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_e2  <= 1'b0;
      wend_e2 <= {READERS * WINS{1'b0}};
      fin_e2  <= 1'b0;
    end else begin
      sof_e2  <= sof_e1;
      wend_e2 <= wend_e1;
      fin_e2  <= fin_e1;
    end
  end

  // --------------------------------------------------------------------------
  // E3: window sums in four banks, window k in bank k mod 4
  // --------------------------------------------------------------------------
  // A window is read out in the cycle after both readers' copies have ended,
  // and its bank is cleared then, which is long before the bank's next window
  // starts. The copy that ended first holds its sums until then.
  reg signed [            19:0] acc_i    [0:BANKS*READERS-1];
  reg signed [            19:0] acc_q    [0:BANKS*READERS-1];
  reg signed [            12:0] acc_x    [0:BANKS*READERS-1];
  reg signed [            12:0] acc_c    [0:BANKS*READERS-1];
  reg signed [            12:0] acc_s    [0:BANKS*READERS-1];
  reg        [     READERS-1:0] bad      [         0:WINS-1];
  reg        [        WINS-1:0] done;
  reg        [       BANKS-1:0] clr;
  reg        [READERS*WINS-1:0] got;
  reg        [      FRAG_W-1:0] frag_e3;

  reg signed [            19:0] ni       [0:BANKS*READERS-1];
  reg signed [            19:0] nq       [0:BANKS*READERS-1];
  reg signed [            12:0] nx       [0:BANKS*READERS-1];
  reg signed [            12:0] nc       [0:BANKS*READERS-1];
  reg signed [            12:0] ns       [0:BANKS*READERS-1];
  reg        [        WINS-1:0] all_now;
  reg        [        WINS-1:0] all_next;
  reg        [     READERS-1:0] bad_sof  [         0:WINS-1];

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      for (r = 0; r < READERS; r = r + 1) begin
        nc[b*READERS+r] = (sof_e2 || clr[b]) ? 13'sd0 : acc_c[b*READERS+r];
        ns[b*READERS+r] = (sof_e2 || clr[b]) ? 13'sd0 : acc_s[b*READERS+r];
        ni[b*READERS+r] = (sof_e2 || clr[b]) ? 20'sd0 : acc_i[b*READERS+r];
        nq[b*READERS+r] = (sof_e2 || clr[b]) ? 20'sd0 : acc_q[b*READERS+r];
        nx[b*READERS+r] = (sof_e2 || clr[b]) ? 13'sd0 : acc_x[b*READERS+r];
        for (l = 0; l < LANES; l = l + 1) begin
          if (bank_e2[b][r*LANES+l]) begin
            nc[b*READERS+r] = nc[b*READERS+r] + $signed({{5{c_e2[l][7]}}, c_e2[l]});
            ns[b*READERS+r] = ns[b*READERS+r] + $signed({{5{s_e2[l][7]}}, s_e2[l]});
            ni[b*READERS+r] = ni[b*READERS+r] +
                $signed({{4{pc_e2[r*LANES+l][15]}}, pc_e2[r*LANES+l]});
            nq[b*READERS+r] = nq[b*READERS+r] -
                $signed({{4{ps_e2[r*LANES+l][15]}}, ps_e2[r*LANES+l]});
            nx[b*READERS+r] = nx[b*READERS+r] + $signed({{5{x_e2[r*LANES+l][7]}}, x_e2[r*LANES+l]});
          end
        end
      end
    end
    for (k = 0; k < WINS; k = k + 1) begin
      all_now[k]  = 1'b1;
      all_next[k] = ~sof_e2;
      for (r = 0; r < READERS; r = r + 1) begin
        bad_sof[k][r] = bad_e2[k][r] | wneg[r][k];
        all_now[k] = all_now[k] & got[r*WINS+k];
        all_next[k] = all_next[k] & (got[r*WINS+k] | wend_e2[r*WINS+k]);
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BANKS * READERS; b = b + 1) begin
      acc_c[b] <= nc[b];
      acc_s[b] <= ns[b];
      acc_i[b] <= ni[b];
      acc_q[b] <= nq[b];
      acc_x[b] <= nx[b];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < WINS; k = k + 1) begin
        bad[k] <= {READERS{1'b0}};
      end
      done    <= {WINS{1'b0}};
      got     <= {READERS * WINS{1'b0}};
      fin_e3  <= 1'b0;
      frag_e3 <= {FRAG_W{1'b0}};
      clr     <= {BANKS{1'b0}};
    end else begin
      for (k = 0; k < WINS; k = k + 1) begin
        bad[k] <= sof_e2 ? bad_sof[k] : (bad[k] | bad_e2[k]);
      end
      got    <= sof_e2 ? {READERS * WINS{1'b0}} : (got | wend_e2);
      done   <= all_next & ~all_now;
      fin_e3 <= fin_e2;
      if (sof_e2) frag_e3 <= tag_e2;
      for (b = 0; b < BANKS; b = b + 1) begin
        clr[b] <= 1'b0;
        for (k = b; k < WINS; k = k + BANKS) begin
          if (all_next[k] && !all_now[k]) clr[b] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // E4: the window mean is taken out of the bin, because a DC offset leaks
  // into a 32-sample DFT at up to a tenth of the preamble's magnitude
  // --------------------------------------------------------------------------
  // Windows end at least two blocks apart, so one window is read per cycle.
  wire                        any_done = |done;
  reg        [           3:0] done_win;
  reg        [           1:0] done_bank;
  reg        [READERS*21-1:0] ci;
  reg        [READERS*21-1:0] cq;
  reg        [READERS*13-1:0] xw;
  /* verilator lint_off UNUSEDSIGNAL */  // the mean is the window sum over 32, so five bits drop
  reg signed [          25:0] mi;
  reg signed [          25:0] mq;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [          20:0] vi;
  reg signed [          20:0] vq;
  reg signed [          12:0] xm;
  reg signed [          12:0] cm;
  reg signed [          12:0] sm;
  reg signed [          19:0] im;
  reg signed [          19:0] qm;

  always @(*) begin
    done_win = 4'd0;
    for (k = 0; k < WINS; k = k + 1) begin
      if (done[k]) done_win = k[3:0];
    end
    done_bank = done_win[1:0];
    for (r = 0; r < READERS; r = r + 1) begin
      cm = acc_c[done_bank*READERS+r];
      sm = acc_s[done_bank*READERS+r];
      xm = acc_x[done_bank*READERS+r];
      im = acc_i[done_bank*READERS+r];
      qm = acc_q[done_bank*READERS+r];
      mi = $signed({{13{xm[12]}}, xm}) * $signed({{13{cm[12]}}, cm});
      mq = $signed({{13{xm[12]}}, xm}) * $signed({{13{sm[12]}}, sm});
      vi = $signed({im[19], im}) - $signed(mi[25:5]);
      vq = $signed({qm[19], qm}) + $signed(mq[25:5]);
      ci[r*21+:21] = $unsigned(vi);
      cq[r*21+:21] = $unsigned(vq);
      xw[r*13+:13] = $unsigned(xm);
    end
  end

  always @(posedge clk) begin
    ci_e4 <= ci;
    cq_e4 <= cq;
    x_e4  <= xw;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_e4  <= 1'b0;
      frag_e4 <= {FRAG_W{1'b0}};
      tag_e4  <= 4'd0;
    end else begin
      vld_e4  <= any_done;
      frag_e4 <= frag_e3;
      tag_e4  <= done_win;
    end
  end

  // --------------------------------------------------------------------------
  // Window starts and flags out
  // --------------------------------------------------------------------------
  genvar gk;
  generate
    for (gk = 0; gk < SLOTS; gk = gk + 1) begin : g_start
      assign win_start[gk*IDX_W+:IDX_W] = wstart[gk];
    end
    for (gk = 0; gk < WINS; gk = gk + 1) begin : g_bad
      assign win_bad[gk*READERS+:READERS] = bad[gk];
    end
  endgenerate

  assign win_inc   = inc;
  assign win_shift = wshift;

endmodule
