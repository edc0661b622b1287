// ============================================================================
// kkp_sdet_acs.v : 16-state add-compare-select recursion step
// ============================================================================

module kkp_sdet_acs #(
    parameter integer BACKWARD = 0,
    parameter integer MW       = 17,
    parameter integer GW       = 14
) (
    input  wire             clk,
    input  wire             step,
    input  wire             first_nxt,
    input  wire [16*MW-1:0] init_metric,
    input  wire [32*GW-1:0] gamma,
    output wire [16*MW-1:0] in_metric,
    output wire [   MW-1:0] in_state0,
    output wire [32*MW-1:0] cand,
    output reg  [16*MW-1:0] metric
);

  wire [16*MW-1:0] next_metric;

  // ---------------------------------------------------------------------------
  // Start of a recursion
  // ---------------------------------------------------------------------------
  // first_nxt is the first flag one cycle ahead of gamma. Each state registers
  // its own copy, so no select fans out over all states.
  genvar s;
  generate
    for (s = 0; s < 16; s = s + 1) begin : g_in
      (* keep *) reg first_q;
      always @(posedge clk) begin
        first_q <= first_nxt;
      end
      assign in_metric[s*MW+:MW] = first_q ? init_metric[s*MW+:MW] : metric[s*MW+:MW];
    end
  endgenerate

  assign in_state0 = in_metric[0+:MW];

  // ---------------------------------------------------------------------------
  // Branch candidates
  // ---------------------------------------------------------------------------
  // Forward: branch j leaves state j >> 1. Backward: branch j enters j mod 16.
  genvar j;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_cand
      localparam integer FROM = (BACKWARD != 0) ? (j % 16) : (j / 2);
      assign cand[j*MW+:MW] = in_metric[FROM*MW+:MW] + {{(MW - GW) {1'b0}}, gamma[j*GW+:GW]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Compare and select, modulo 2^MW
  // ---------------------------------------------------------------------------
  generate
    for (s = 0; s < 16; s = s + 1) begin : g_sel
      localparam integer J0 = (BACKWARD != 0) ? (2 * s) : s;
      localparam integer J1 = (BACKWARD != 0) ? (2 * s + 1) : (s + 16);
      wire [MW-1:0] c0 = cand[J0*MW+:MW];
      wire [MW-1:0] c1 = cand[J1*MW+:MW];
      wire [MW-1:0] diff = c0 - c1;
      assign next_metric[s*MW+:MW] = diff[MW-1] ? c0 : c1;
    end
  endgenerate

  always @(posedge clk) begin
    if (step) begin
      metric <= next_metric;
    end
  end

endmodule
