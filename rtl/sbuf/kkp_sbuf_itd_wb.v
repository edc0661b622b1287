// ============================================================================
// kkp_sbuf_itd_wb.v : channel LLR placement and column write-back
// ============================================================================

module kkp_sbuf_itd_wb #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    // pass
    input  wire        pass_start,
    input  wire        kill,
    input  wire        tag_push,
    input  wire        tag_frag,
    input  wire        pres_done,
    input  wire [15:0] align0,
    input  wire [15:0] align1,
    input  wire [17:0] end0,
    input  wire [17:0] end1,
    input  wire [ 6:0] col1,
    input  wire [ 8:0] row1,
    output reg         done,

    // LLR stream
    input wire               it_sd_vld,
    input wire [        3:0] it_sd_cnt,
    input wire [LANES*6-1:0] it_sd_llr,
    input wire               it_sd_sof,
    input wire               it_sd_eof,

    // column writes
    output wire          iw_vld,
    output wire [   6:0] iw_col,
    output wire [2303:0] iw_data,
    input  wire          iw_rdy
);

  localparam integer LLR_W = 6;
  localparam integer COL_W = 384 * LLR_W;
  localparam integer COLS = 96;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer CHUNKS = 384 / LANES;
  localparam integer CHUNK_W = $clog2(CHUNKS);
  localparam [CHUNK_W-1:0] LAST_CHUNK = CHUNKS[CHUNK_W-1:0] - 1'b1;
  localparam integer TAG_DEPTH = 4;

  // ------------------------------------------------------------------------
  // Fragment tags
  // ------------------------------------------------------------------------
  // One tag per fragment started at the detector, freed by its last LLR group.
  // An abort marks every tag dead, so the groups still in the detector are
  // matched to their fragments and dropped.
  reg  [TAG_DEPTH-1:0] tag_live;
  reg  [TAG_DEPTH-1:0] tag_second;
  reg  [          2:0] tag_wp;
  reg  [          2:0] tag_rp;

  wire                 tag_any = (tag_wp != tag_rp);
  wire                 tag_pop = it_sd_vld && it_sd_eof && tag_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wp     <= 3'd0;
      tag_rp     <= 3'd0;
      tag_live   <= {TAG_DEPTH{1'b0}};
      tag_second <= {TAG_DEPTH{1'b0}};
    end else begin
      if (kill) begin
        tag_live <= {TAG_DEPTH{1'b0}};
      end
      if (tag_push) begin
        tag_live[tag_wp[1:0]]   <= !kill;
        tag_second[tag_wp[1:0]] <= tag_frag;
        tag_wp                  <= tag_wp + 3'd1;
      end
      if (tag_pop) begin
        tag_rp <= tag_rp + 3'd1;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Stage 1: data offsets
  // ------------------------------------------------------------------------
  reg                active;
  reg                cur_live;
  reg                cur_second;
  reg  [       17:0] run_offset;

  wire               head_live = tag_any && tag_live[tag_rp[1:0]];
  wire               head_second = tag_second[tag_rp[1:0]];
  wire               grp_live = it_sd_sof ? head_live : cur_live;
  wire               grp_second = it_sd_sof ? head_second : cur_second;
  wire [       15:0] grp_align = head_second ? align1 : align0;
  wire [       17:0] grp_offset = it_sd_sof ? 18'd0 - {2'b00, grp_align} : run_offset;

  reg                s1_vld;
  reg                s1_sof;
  reg                s1_second;
  reg  [        3:0] s1_cnt;
  reg  [       17:0] s1_offset;
  reg  [LANES*6-1:0] s1_llr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_live   <= 1'b0;
      cur_second <= 1'b0;
      run_offset <= 18'd0;
      s1_vld     <= 1'b0;
      s1_sof     <= 1'b0;
      s1_second  <= 1'b0;
      s1_cnt     <= 4'd0;
      s1_offset  <= 18'd0;
    end else begin
      if (it_sd_vld) begin
        cur_live   <= grp_live && !kill && !it_sd_eof;
        cur_second <= grp_second;
        run_offset <= grp_offset + {14'd0, it_sd_cnt};
      end else if (kill) begin
        cur_live <= 1'b0;
      end
      s1_vld <= it_sd_vld && grp_live && active && !kill;
      if (it_sd_vld) begin
        s1_sof    <= it_sd_sof;
        s1_second <= grp_second;
        s1_cnt    <= it_sd_cnt;
        s1_offset <= grp_offset;
      end
    end
  end

  always @(posedge clk) begin
    if (it_sd_vld) begin
      s1_llr <= it_sd_llr;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 2: lane placement
  // ------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // kept lanes are contiguous, so the count gives the mask
  wire [ LANES-1:0] s1_keep;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANE_W-1:0] s1_first;
  wire [       3:0] s1_count;

  kkp_sbuf_itd_place #(
      .LANES(LANES)
  ) u_place_out (
      .grp_offset(s1_offset),
      .grp_cnt   (s1_cnt),
      .data_end  (s1_second ? end1 : end0),
      .keep      (s1_keep),
      .first     (s1_first),
      .count     (s1_count)
  );

  wire    [LANES*6-1:0] s1_down = s1_llr >> ({{(8 - LANE_W) {1'b0}}, s1_first} * LLR_W);

  reg                   s2_vld;
  reg                   s2_sof;
  reg                   s2_second;
  reg     [        3:0] s2_count;
  reg     [LANES*6-1:0] s2_llr;
  reg     [  LANES-1:0] s2_mask;
  integer               l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_vld    <= 1'b0;
      s2_sof    <= 1'b0;
      s2_second <= 1'b0;
      s2_count  <= 4'd0;
      s2_mask   <= {LANES{1'b0}};
    end else begin
      s2_vld <= s1_vld && !kill;
      if (s1_vld) begin
        s2_sof    <= s1_sof;
        s2_second <= s1_second;
        s2_count  <= s1_count;
        for (l = 0; l < LANES; l = l + 1) begin
          s2_mask[l] <= (s1_count > l[3:0]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s1_vld) begin
      s2_llr <= s1_down;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 3: rows and chunks
  // ------------------------------------------------------------------------
  reg [6:0] run_col;
  reg [8:0] run_row;

  wire [6:0] base_col = s2_sof ? (s2_second ? col1 : 7'd0) : run_col;
  wire [8:0] base_row = s2_sof ? (s2_second ? row1 : 9'd0) : run_row;
  wire [9:0] row_end = {1'b0, base_row} + {6'd0, s2_count};
  wire fills = (row_end >= 10'd384);
  wire [CHUNK_W-1:0] chunk = base_row[LANE_W+CHUNK_W-1:LANE_W];
  wire [LANE_W-1:0] off = base_row[LANE_W-1:0];

  wire [LANES*12-1:0] wide_llr = {{(LANES * 6) {1'b0}}, s2_llr} << ({{(8 - LANE_W) {1'b0}}, off} * LLR_W);
  wire [2*LANES-1:0] wide_mask = {{LANES{1'b0}}, s2_mask} << off;
  wire spill = (chunk == LAST_CHUNK) && |wide_mask[2*LANES-1:LANES];

  reg s3_grp;
  reg s3_vld;
  reg s3_sof;
  reg [6:0] s3_base;
  reg [6:0] s3_col;
  reg [CHUNK_W-1:0] s3_chunk;
  reg [LANES*12-1:0] s3_data;
  reg [2*LANES-1:0] s3_mask;
  reg s3_fills;
  reg s3_spill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_col  <= 7'd0;
      run_row  <= 9'd0;
      s3_grp   <= 1'b0;
      s3_vld   <= 1'b0;
      s3_sof   <= 1'b0;
      s3_base  <= 7'd0;
      s3_col   <= 7'd0;
      s3_chunk <= {CHUNK_W{1'b0}};
      s3_mask  <= {(2 * LANES) {1'b0}};
      s3_fills <= 1'b0;
      s3_spill <= 1'b0;
    end else begin
      if (s2_vld) begin
        run_col <= fills ? base_col + 7'd1 : base_col;
        run_row <= fills ? row_end[8:0] - 9'd384 : row_end[8:0];
      end
      s3_grp <= s2_vld && !kill;
      s3_vld <= s2_vld && !kill && (s2_count != 4'd0);
      if (s2_vld) begin
        s3_sof   <= s2_sof;
        s3_base  <= base_col;
        s3_col   <= base_col;
        s3_chunk <= chunk;
        s3_mask  <= wide_mask;
        s3_fills <= fills;
        s3_spill <= spill;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_vld) begin
      s3_data <= wide_llr;
    end
  end

  // ------------------------------------------------------------------------
  // Column assembly
  // ------------------------------------------------------------------------
  reg [COL_W-1:0] asm_q;
  reg asm_dirty;
  reg [6:0] asm_col;

  reg [COL_W-1:0] pend_q;
  reg pend_vld;
  reg [6:0] pend_col;
  reg [COLS-1:0] written;

  wire pend_free = !pend_vld || iw_rdy;
  wire             leave = asm_dirty && ((s3_vld && (s3_col != asm_col))
                                         || (s3_grp && s3_sof && (s3_base != asm_col)));
  wire closes = s3_vld && s3_fills;
  wire kept_dirty = asm_dirty && !leave;

  reg [COL_W-1:0] merged;
  reg [COL_W-1:0] spilled;
  integer c;
  integer j;

  always @(*) begin
    merged  = kept_dirty ? asm_q : {COL_W{1'b0}};
    spilled = {COL_W{1'b0}};
    for (c = 0; c < CHUNKS; c = c + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        if ((c[CHUNK_W-1:0] == s3_chunk) && s3_mask[j]) begin
          merged[(c*LANES+j)*LLR_W+:LLR_W] = s3_data[j*LLR_W+:LLR_W];
        end
        if (!s3_spill && (c[CHUNK_W-1:0] == s3_chunk + 1'b1) && s3_mask[LANES+j]) begin
          merged[(c*LANES+j)*LLR_W+:LLR_W] = s3_data[(LANES+j)*LLR_W+:LLR_W];
        end
      end
    end
    for (j = 0; j < LANES; j = j + 1) begin
      if (s3_mask[LANES+j]) begin
        spilled[j*LLR_W+:LLR_W] = s3_data[(LANES+j)*LLR_W+:LLR_W];
      end
    end
  end

  // ------------------------------------------------------------------------
  // Pass end and zero columns
  // ------------------------------------------------------------------------
  reg     [6:0] zero_col;
  reg           zero_any;
  integer       k;

  always @(*) begin
    zero_col = 7'd0;
    zero_any = 1'b0;
    for (k = COLS - 1; k >= 0; k = k - 1) begin
      if (!written[k]) begin
        zero_col = k[6:0];
        zero_any = 1'b1;
      end
    end
  end

  wire       ending = active && pres_done && !tag_any && !s1_vld && !s2_vld && !s3_grp;
  wire       flush_asm = ending && asm_dirty && pend_free;
  wire       zero_now = ending && !asm_dirty && zero_any && pend_free;
  wire       finish = ending && !asm_dirty && !zero_any && pend_free;

  // ------------------------------------------------------------------------
  // Column write
  // ------------------------------------------------------------------------
  wire       load_leave = active && leave;
  wire       load_close = active && closes && !leave;
  wire       pend_load = load_leave || load_close || flush_asm || zero_now;
  wire [6:0] load_col = (load_leave || flush_asm) ? asm_col : (load_close ? s3_col : zero_col);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      done      <= 1'b0;
      asm_dirty <= 1'b0;
      asm_col   <= 7'd0;
      pend_vld  <= 1'b0;
      pend_col  <= 7'd0;
      written   <= {COLS{1'b0}};
    end else begin
      done <= 1'b0;
      if (kill) begin
        active    <= 1'b0;
        asm_dirty <= 1'b0;
        pend_vld  <= 1'b0;
      end else if (pass_start) begin
        active    <= 1'b1;
        asm_dirty <= 1'b0;
        pend_vld  <= 1'b0;
        written   <= {COLS{1'b0}};
      end else if (active) begin
        if (finish) begin
          active <= 1'b0;
          done   <= 1'b1;
        end

        // assembly
        if (flush_asm) begin
          asm_dirty <= 1'b0;
        end else if (closes && !leave) begin
          asm_dirty <= s3_spill;
          asm_col   <= s3_col + 7'd1;
        end else if (s3_vld) begin
          asm_dirty <= 1'b1;
          asm_col   <= s3_col;
        end else if (leave) begin
          asm_dirty <= 1'b0;
        end

        // pending write
        if (pend_load) begin
          pend_vld          <= 1'b1;
          pend_col          <= load_col;
          written[load_col] <= 1'b1;
        end else if (iw_rdy) begin
          pend_vld <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (active && !kill) begin
      if (closes && !leave) begin
        asm_q <= spilled;
      end else if (s3_vld) begin
        asm_q <= merged;
      end
      if (load_leave || flush_asm) begin
        pend_q <= asm_q;
      end else if (load_close) begin
        pend_q <= merged;
      end else if (zero_now) begin
        pend_q <= {COL_W{1'b0}};
      end
    end
  end

  assign iw_vld  = pend_vld;
  assign iw_col  = pend_col;
  assign iw_data = pend_q;

endmodule
