// ============================================================================
// kkp_sbuf_itd_place.v : codeword placement of one baud group
// ============================================================================

module kkp_sbuf_itd_place #(
    parameter integer LANES = 8
) (
    input  wire [             17:0] grp_offset,
    input  wire [              3:0] grp_cnt,
    input  wire [             17:0] data_end,
    output reg  [        LANES-1:0] keep,
    output reg  [$clog2(LANES)-1:0] first,
    output reg  [              3:0] count
);

  localparam integer LANE_W = $clog2(LANES);
  localparam [17:0] SM2_AT = 18'd1024;
  localparam [17:0] SM2_END = 18'd1056;

  reg     [17:0] offset;
  integer        l;

  // Lane l is kept when its data offset lies in part A or part B of the data
  always @(*) begin
    keep   = {LANES{1'b0}};
    first  = {LANE_W{1'b0}};
    count  = 4'd0;
    offset = 18'd0;
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      offset = grp_offset + l[17:0];
      if ((grp_cnt > l[3:0]) && !offset[17]
          && ((offset < SM2_AT) || ((offset >= SM2_END) && (offset < data_end)))) begin
        keep[l] = 1'b1;
        first   = l[LANE_W-1:0];
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      count = count + {3'd0, keep[l]};
    end
  end

endmodule
