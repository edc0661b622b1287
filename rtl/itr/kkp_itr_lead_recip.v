// ============================================================================
// kkp_itr_lead_recip.v : leading one and reciprocal of a magnitude
// ============================================================================

module kkp_itr_lead_recip #(
    parameter integer WIDTH  = 12,
    parameter integer LEAD_W = 4
) (
    input  wire [ WIDTH-1:0] value,
    output reg  [LEAD_W-1:0] lead,
    output wire [      15:0] recip
);

  localparam integer FRAC = 6;

  integer b;

  // --------------------------------------------------------------------------
  // Leading one and normalized fraction
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // six bits below the leading one index the table
  reg [WIDTH+FRAC-1:0] norm;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    lead = {LEAD_W{1'b0}};
    for (b = 0; b < WIDTH; b = b + 1) begin
      if (value[b]) lead = b[LEAD_W-1:0];
    end
    norm = {value, {FRAC{1'b0}}} >> lead;
  end

  // --------------------------------------------------------------------------
  // Reciprocal table
  // --------------------------------------------------------------------------
  kkp_itr_recip u_recip (
      .index(norm[FRAC-1:0]),
      .recip(recip)
  );

endmodule
