// ============================================================================
// kkp_ldet_lane.v : windowed four-state Viterbi decision for one lane
// ============================================================================

module kkp_ldet_lane #(
    parameter integer BMW = 10,
    parameter integer MW  = 13
) (
    input wire clk,

    // branch metrics of bauds n-6 to n+5, eight branches each
    input wire [12*8*BMW-1:0] lane_bm,

    // decision of baud n, one stage after the last register
    output wire lane_dec
);

  // ---------------------------------------------------------------------------
  // Trellis
  // ---------------------------------------------------------------------------
  // State index 2*a[k] + a[k-1], branch index 4*a[k] + 2*a[k-1] + a[k-2],
  // with bit 1 for +1.
  localparam integer SW = 4 * MW;
  localparam integer BB = 8 * BMW;

  function [MW-1:0] min2;
    input [MW-1:0] x;
    input [MW-1:0] y;
    begin
      min2 = (y < x) ? y : x;
    end
  endfunction

  function [MW-1:0] ext;
    input [BMW-1:0] m;
    begin
      ext = {{(MW - BMW) {1'b0}}, m};
    end
  endfunction

  // First forward step from an all-zero start
  function [SW-1:0] fwd_first;
    input [BB-1:0] m;
    integer a, b;
    begin
      fwd_first = {SW{1'b0}};
      for (a = 0; a < 2; a = a + 1) begin
        for (b = 0; b < 2; b = b + 1) begin
          fwd_first[(2*a+b)*MW+:MW] =
              min2(ext(m[(4*a+2*b)*BMW+:BMW]), ext(m[(4*a+2*b+1)*BMW+:BMW]));
        end
      end
    end
  endfunction

  // F[k](a,b) = min over c of F[k-1](b,c) + m[k](a,b,c)
  function [SW-1:0] fwd_step;
    input [SW-1:0] f;
    input [BB-1:0] m;
    integer a, b;
    begin
      fwd_step = {SW{1'b0}};
      for (a = 0; a < 2; a = a + 1) begin
        for (b = 0; b < 2; b = b + 1) begin
          fwd_step[(2*a+b)*MW+:MW] = min2(
              f[(2*b)*MW+:MW] + ext(
                  m[(4*a+2*b)*BMW+:BMW]
              ),
              f[(2*b+1)*MW+:MW] + ext(
                  m[(4*a+2*b+1)*BMW+:BMW])
          );
        end
      end
    end
  endfunction

  // Last backward step from an all-zero end
  function [SW-1:0] bwd_first;
    input [BB-1:0] m;
    integer a, b;
    begin
      bwd_first = {SW{1'b0}};
      for (a = 0; a < 2; a = a + 1) begin
        for (b = 0; b < 2; b = b + 1) begin
          bwd_first[(2*a+b)*MW+:MW] = min2(ext(m[(2*a+b)*BMW+:BMW]), ext(m[(4+2*a+b)*BMW+:BMW]));
        end
      end
    end
  endfunction

  // B[k](a,b) = min over c of m[k+1](c,a,b) + B[k+1](c,a)
  function [SW-1:0] bwd_step;
    input [SW-1:0] bk;
    input [BB-1:0] m;
    integer a, b;
    begin
      bwd_step = {SW{1'b0}};
      for (a = 0; a < 2; a = a + 1) begin
        for (b = 0; b < 2; b = b + 1) begin
          bwd_step[(2*a+b)*MW+:MW] = min2(bk[a*MW+:MW] + ext(m[(2*a+b)*BMW+:BMW]),
                                          bk[(2+a)*MW+:MW] + ext(m[(4+2*a+b)*BMW+:BMW]));
        end
      end
    end
  endfunction

  wire [BB-1:0] bm[0:11];
  genvar w;
  generate
    for (w = 0; w < 12; w = w + 1) begin : g_bm
      assign bm[w] = lane_bm[w*BB+:BB];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 1: forward to n-5, backward to n+3
  // ---------------------------------------------------------------------------
  wire [SW-1:0] fwd_1 = fwd_step(fwd_first(bm[0]), bm[1]);
  wire [SW-1:0] bwd_1 = bwd_step(bwd_first(bm[11]), bm[10]);

  reg [SW-1:0] fwd_s1;
  reg [SW-1:0] bwd_s1;
  reg [BB-1:0] bm_s1[2:9];
  integer c1;

  always @(posedge clk) begin
    fwd_s1 <= fwd_1;
    bwd_s1 <= bwd_1;
    for (c1 = 2; c1 <= 9; c1 = c1 + 1) bm_s1[c1] <= bm[c1];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: forward to n-2, backward to n+1
  // ---------------------------------------------------------------------------
  wire [SW-1:0] fwd_2 = fwd_step(fwd_step(fwd_step(fwd_s1, bm_s1[2]), bm_s1[3]), bm_s1[4]);
  wire [SW-1:0] bwd_2 = bwd_step(bwd_step(bwd_s1, bm_s1[9]), bm_s1[8]);

  reg [SW-1:0] fwd_s2;
  reg [SW-1:0] bwd_s2;
  reg [BB-1:0] bm_s2[5:7];
  integer c2;

  always @(posedge clk) begin
    fwd_s2 <= fwd_2;
    bwd_s2 <= bwd_2;
    for (c2 = 5; c2 <= 7; c2 = c2 + 1) bm_s2[c2] <= bm_s1[c2];
  end

  // ---------------------------------------------------------------------------
  // Stage 3: forward to n, backward to n, decide
  // ---------------------------------------------------------------------------
  wire [SW-1:0] fwd_3 = fwd_step(fwd_step(fwd_s2, bm_s2[5]), bm_s2[6]);
  wire [SW-1:0] bwd_3 = bwd_step(bwd_s2, bm_s2[7]);

  wire [MW-1:0] tot_00 = fwd_3[0*MW+:MW] + bwd_3[0*MW+:MW];
  wire [MW-1:0] tot_01 = fwd_3[1*MW+:MW] + bwd_3[1*MW+:MW];
  wire [MW-1:0] tot_10 = fwd_3[2*MW+:MW] + bwd_3[2*MW+:MW];
  wire [MW-1:0] tot_11 = fwd_3[3*MW+:MW] + bwd_3[3*MW+:MW];

  // A tie decides -1
  assign lane_dec = min2(tot_10, tot_11) < min2(tot_00, tot_01);

endmodule
