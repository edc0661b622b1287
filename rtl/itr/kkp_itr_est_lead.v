// ============================================================================
// kkp_itr_est_lead.v : lead reader and lead-first window vectors
// ============================================================================

module kkp_itr_est_lead #(
    parameter integer READERS = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [READERS*16*23-1:0] win_mag,
    input  wire [READERS*16*16-1:0] win_ang,
    input  wire [   11*READERS-1:0] win_bad,
    output wire                     lead_reader,
    output reg  [READERS*16*23-1:0] view_mag,
    output reg  [READERS*16*16-1:0] view_ang,
    output reg  [   11*READERS-1:0] view_bad
);

  localparam integer WINS = 11;
  localparam integer SLOTS = 16;
  localparam [22:0] MAG_MIN = 23'd64;

  integer               r;
  integer               k;
  integer               grp;

  // --------------------------------------------------------------------------
  // Window vectors by reader
  // --------------------------------------------------------------------------
  reg     [       22:0] mag [0:READERS*SLOTS-1];
  reg     [       15:0] ang [0:READERS*SLOTS-1];
  reg     [READERS-1:0] bad [         0:WINS-1];

  always @(*) begin
    for (k = 0; k < READERS * SLOTS; k = k + 1) begin
      mag[k] = win_mag[k*23+:23];
      ang[k] = win_ang[k*16+:16];
    end
    for (k = 0; k < WINS; k = k + 1) begin
      bad[k] = win_bad[k*READERS+:READERS];
    end
  end

  // --------------------------------------------------------------------------
  // Lead reader
  // --------------------------------------------------------------------------
  // Reader 1 leads with more clean guaranteed windows, or, on a tie of one or
  // none, with the larger set that it would form by magnitude. The stages
  // after this one see the lead reader as reader 0, and the per-reader
  // position loads are taken as they are.
  reg [        1:0] gcnt_n  [  0:READERS-1];
  reg [        1:0] nbase_n [  0:READERS-1];
  reg [       22:0] mbase_n [  0:READERS-1];
  reg [       22:0] mgrp_n  [0:3*READERS-1];
  reg [       22:0] mk;
  reg [        1:0] gcnt_l1 [  0:READERS-1];
  reg [READERS-1:0] one_l1;
  reg [       22:0] mbase_l1[  0:READERS-1];
  reg [       22:0] mgrp_l1 [0:3*READERS-1];
  reg [       22:0] mmax_n  [  0:READERS-1];
  reg [       22:0] mref_n  [  0:READERS-1];
  reg [       22:0] thr_n   [  0:READERS-1];
  reg [       22:0] thr_l2  [  0:READERS-1];
  reg [        1:0] gcnt_l2 [  0:READERS-1];
  reg [        3:0] size_n  [  0:READERS-1];
  reg               lead_q;

  // L1: clean guaranteed windows, the single base, maxima of three groups
  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gcnt_n[r]  = 2'd0;
      nbase_n[r] = 2'd0;
      mbase_n[r] = 23'd0;
      for (k = 4; k <= 6; k = k + 1) begin
        if (!bad[k][r]) begin
          gcnt_n[r] = gcnt_n[r] + 2'd1;
          if (mag[r*SLOTS+k] >= MAG_MIN) begin
            nbase_n[r] = nbase_n[r] + 2'd1;
            mbase_n[r] = mag[r*SLOTS+k];
          end
        end
      end
      for (grp = 0; grp < 3; grp = grp + 1) begin
        mgrp_n[r*3+grp] = 23'd0;
        for (k = 4 * grp; k < 4 * grp + 4 && k < WINS; k = k + 1) begin
          mk = bad[k][r] ? 23'd0 : mag[r*SLOTS+k];
          if (mk > mgrp_n[r*3+grp]) mgrp_n[r*3+grp] = mk;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      gcnt_l1[r]  <= gcnt_n[r];
      one_l1[r]   <= (nbase_n[r] == 2'd1);
      mbase_l1[r] <= mbase_n[r];
    end
    for (k = 0; k < 3 * READERS; k = k + 1) begin
      mgrp_l1[k] <= mgrp_n[k];
    end
  end

  // L2: reference magnitude and the magnitude rule's threshold
  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      mmax_n[r] = mgrp_l1[r*3];
      if (mgrp_l1[r*3+1] > mmax_n[r]) mmax_n[r] = mgrp_l1[r*3+1];
      if (mgrp_l1[r*3+2] > mmax_n[r]) mmax_n[r] = mgrp_l1[r*3+2];
      mref_n[r] = one_l1[r] ? mbase_l1[r] : mmax_n[r];
      thr_n[r]  = mref_n[r] - {4'd0, mref_n[r][22:4]};
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < READERS; r = r + 1) begin
      thr_l2[r]  <= thr_n[r];
      gcnt_l2[r] <= gcnt_l1[r];
    end
  end

  // L3: set sizes and the lead
  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      size_n[r] = 4'd0;
      for (k = 0; k < WINS; k = k + 1) begin
        if (!bad[k][r] && mag[r*SLOTS+k] >= MAG_MIN && mag[r*SLOTS+k] >= thr_l2[r]) begin
          size_n[r] = size_n[r] + 4'd1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= 1'b0;
    end else if (READERS > 1) begin
      lead_q <= (gcnt_l2[READERS-1] > gcnt_l2[0]) ||
          ((gcnt_l2[READERS-1] == gcnt_l2[0]) && (gcnt_l2[0] <= 2'd1) &&
           (size_n[READERS-1] > size_n[0]));
    end else begin
      lead_q <= 1'b0;
    end
  end

  assign lead_reader = lead_q;

  // --------------------------------------------------------------------------
  // Vectors with the lead reader first
  // --------------------------------------------------------------------------
  // READERS - 1 - r is the other reader, a constant index in each iteration.
  // With one reader both arms read the same vector.
  always @(*) begin
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        view_mag[(r*SLOTS+k)*23+:23] = lead_reader ? mag[(READERS-1-r)*SLOTS+k] : mag[r*SLOTS+k];
        view_ang[(r*SLOTS+k)*16+:16] = lead_reader ? ang[(READERS-1-r)*SLOTS+k] : ang[r*SLOTS+k];
      end
      for (k = 0; k < WINS; k = k + 1) begin
        view_bad[k*READERS+r] = lead_reader ? bad[k][READERS-1-r] : bad[k][r];
      end
    end
  end

endmodule
