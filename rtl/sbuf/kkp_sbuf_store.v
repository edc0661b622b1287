// ============================================================================
// kkp_sbuf_store.v : averaging store, sweep engine and clear
// ============================================================================

module kkp_sbuf_store #(
    parameter integer COLS = 96
) (
    input wire clk,
    input wire rst_n,

    // decoder load read
    input  wire          ld_rd,
    input  wire [   6:0] ld_col,
    output wire [3455:0] st_rdata,

    // store step
    input  wire        sw_start,
    input  wire [47:0] sw_lba,
    output reg         sw_busy,
    output reg         sw_done,
    output reg         sw_updated,
    output reg         sw_full,

    // staging read
    output wire          sg_rd,
    output wire [   6:0] sg_rd_col,
    input  wire [2303:0] sg_rd_data,

    // conditional empty
    input wire        em_req,
    input wire [47:0] em_lba,

    // firmware clear
    input wire av_clr,
    input wire av_hold,

    // store state
    output wire [ 3:0] av_reads,
    output wire [47:0] av_lba,
    output wire        av_clr_pend
);

  localparam integer ROWS = 384;
  localparam integer LLR_W = 6;
  localparam integer SUM_W = 9;
  localparam integer COL_W = ROWS * LLR_W;
  localparam integer STORE_W = ROWS * SUM_W;
  localparam integer ADDR_W = $clog2(COLS);
  localparam [6:0] LAST_COL = COLS[6:0] - 7'd1;
  localparam [3:0] READS_MAX = 4'd8;

  // ------------------------------------------------------------------------
  // Count and LBA
  // ------------------------------------------------------------------------
  reg  [ 3:0] reads_q;
  reg  [47:0] lba_q;
  reg         clr_pend;

  wire        step_full = (reads_q == READS_MAX) && (sw_lba == lba_q);
  wire        step_fresh = (reads_q == 4'd0) || (sw_lba != lba_q);
  wire        em_hit = em_req && (reads_q != 4'd0) && (em_lba == lba_q);
  wire        clr_apply = clr_pend && !sw_busy && !av_hold && !sw_start;

  // ------------------------------------------------------------------------
  // Sweep control
  // ------------------------------------------------------------------------
  reg         fresh_q;
  reg  [47:0] step_lba_q;
  reg         rd_act;
  reg         rd_phase;
  reg  [ 6:0] rd_col;
  reg         s1_vld;
  reg  [ 6:0] s1_col;
  reg         s2_vld;
  reg  [ 6:0] s2_col;
  reg         s3_vld;
  reg  [ 6:0] s3_col;

  // Reads take the even cycles of the sweep and writes the odd ones, three
  // cycles after their read, so the one port is never asked twice.
  wire        sw_rd = rd_act && !rd_phase;
  wire        sw_wr = s3_vld;
  wire        last_s2 = s2_vld && (s2_col == LAST_COL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q    <= 4'd0;
      lba_q      <= 48'd0;
      clr_pend   <= 1'b0;
      sw_busy    <= 1'b0;
      sw_done    <= 1'b0;
      sw_updated <= 1'b0;
      sw_full    <= 1'b0;
      fresh_q    <= 1'b0;
      step_lba_q <= 48'd0;
      rd_act     <= 1'b0;
      rd_phase   <= 1'b0;
      rd_col     <= 7'd0;
      s1_vld     <= 1'b0;
      s1_col     <= 7'd0;
      s2_vld     <= 1'b0;
      s2_col     <= 7'd0;
      s3_vld     <= 1'b0;
      s3_col     <= 7'd0;
    end else begin
      // step start
      sw_done <= 1'b0;
      if (sw_start) begin
        sw_busy    <= 1'b1;
        fresh_q    <= step_fresh;
        step_lba_q <= sw_lba;
        if (step_full) begin
          sw_done    <= 1'b1;
          sw_updated <= 1'b0;
          sw_full    <= 1'b1;
        end else begin
          rd_act   <= 1'b1;
          rd_phase <= 1'b0;
          rd_col   <= 7'd0;
        end
      end else if (sw_done) begin
        sw_busy <= 1'b0;
      end

      // column reads
      if (rd_act) begin
        rd_phase <= !rd_phase;
      end
      if (sw_rd) begin
        rd_col <= rd_col + 7'd1;
        if (rd_col == LAST_COL) begin
          rd_act <= 1'b0;
        end
      end

      // pipeline
      s1_vld <= sw_rd;
      s1_col <= rd_col;
      s2_vld <= s1_vld;
      s2_col <= s1_col;
      s3_vld <= s2_vld;
      s3_col <= s2_col;

      // sweep end
      if (last_s2) begin
        sw_done    <= 1'b1;
        sw_updated <= 1'b1;
        sw_full    <= 1'b0;
      end
      if (sw_done && sw_updated) begin
        reads_q <= fresh_q ? 4'd1 : reads_q + 4'd1;
        lba_q   <= step_lba_q;
      end

      // empty and clear
      if (em_hit || clr_apply) begin
        reads_q <= 4'd0;
      end
      if (clr_apply) begin
        clr_pend <= 1'b0;
      end else if (av_clr) begin
        clr_pend <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Sweep data path
  // ------------------------------------------------------------------------
  wire [STORE_W-1:0] ram_rdata;
  reg [STORE_W-1:0] s2_store;
  reg [COL_W-1:0] s2_stage;
  reg [STORE_W-1:0] s3_sum;
  reg [STORE_W-1:0] sum;
  integer r;

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      sum[r*SUM_W+:SUM_W] = (fresh_q ? {SUM_W{1'b0}} : s2_store[r*SUM_W+:SUM_W])
          + {{(SUM_W - LLR_W) {s2_stage[r*LLR_W+LLR_W-1]}}, s2_stage[r*LLR_W+:LLR_W]};
    end
  end

  always @(posedge clk) begin
    if (s1_vld) begin
      s2_store <= ram_rdata;
      s2_stage <= sg_rd_data;
    end
    if (s2_vld) begin
      s3_sum <= sum;
    end
  end

  // ------------------------------------------------------------------------
  // Store RAM
  // ------------------------------------------------------------------------
  wire [ADDR_W-1:0] ram_addr = sw_wr ? s3_col[ADDR_W-1:0] :
                               (sw_rd ? rd_col[ADDR_W-1:0] : ld_col[ADDR_W-1:0]);

  kkp_ram_sp #(
      .WIDTH(STORE_W),
      .DEPTH(COLS)
  ) u_ram (
      .clk  (clk),
      .en   (sw_rd || sw_wr || ld_rd),
      .we   (sw_wr),
      .addr (ram_addr),
      .wdata(s3_sum),
      .rdata(ram_rdata)
  );

  // ------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------
  assign st_rdata    = ram_rdata;
  assign sg_rd       = sw_rd;
  assign sg_rd_col   = rd_col;
  assign av_reads    = reads_q;
  assign av_lba      = lba_q;
  assign av_clr_pend = clr_pend;

endmodule
