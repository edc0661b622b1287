// ============================================================================
// kkp_sbuf_itd_prior.v : prior column reads and prior staging
// ============================================================================

module kkp_sbuf_itd_prior #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    // fragment start
    input wire                         run,
    input wire                         flush,
    input wire [                  6:0] flush_col,
    input wire [                  6:0] flush_last,
    input wire [$clog2(384/LANES)-1:0] flush_skip,

    // staging
    input  wire                take,
    input  wire [         3:0] take_cnt,
    output wire [LANES*18-1:0] stage_data,
    output reg  [         4:0] stage_cnt,
    output wire                stage_ready,

    // LLR region reads
    output wire          ir_req,
    output wire [   6:0] ir_col,
    input  wire          ir_gnt,
    input  wire          ir_vld,
    input  wire [2303:0] ir_data
);

  localparam integer LLR_W = 6;
  localparam integer COL_W = 384 * LLR_W;
  localparam integer CHUNKS = 384 / LANES;
  localparam integer CHUNK_W = $clog2(CHUNKS);
  localparam integer CHUNK_BITS = LANES * LLR_W;
  localparam integer STAGE = 3 * LANES;
  localparam integer STAGE_BITS = STAGE * LLR_W;
  localparam [CHUNK_W-1:0] LAST_CHUNK = CHUNKS[CHUNK_W-1:0] - 1'b1;
  localparam integer FILL_N = 2 * LANES;
  localparam [4:0] FILL_LIMIT = FILL_N[4:0];

  // ------------------------------------------------------------------------
  // Column requests
  // ------------------------------------------------------------------------
  reg  [6:0] next_col;
  reg  [6:0] last_col;
  reg        next_over;
  reg        grant_p1;
  reg        grant_p2;
  reg        head_vld;
  reg        ahead_vld;

  wire [1:0] held = {1'b0, head_vld} + {1'b0, ahead_vld} + {1'b0, grant_p1} + {1'b0, grant_p2};

  // A request in the cycle of a flush is dropped by the grant pipeline, so the
  // flush (an abort among its causes) is kept off this output.
  assign ir_req = run && !next_over && (held < 2'd2);
  assign ir_col = next_col;

  wire granted = ir_req && ir_gnt;
  wire arrive = ir_vld && grant_p2 && !flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_col  <= 7'd0;
      last_col  <= 7'd0;
      next_over <= 1'b1;
      grant_p1  <= 1'b0;
      grant_p2  <= 1'b0;
    end else if (flush) begin
      next_col  <= flush_col;
      last_col  <= flush_last;
      next_over <= (flush_col > flush_last);
      grant_p1  <= 1'b0;
      grant_p2  <= 1'b0;
    end else begin
      grant_p1 <= granted;
      grant_p2 <= grant_p1;
      if (granted) begin
        next_col  <= next_col + 7'd1;
        next_over <= (next_col == last_col);
      end
    end
  end

  // ------------------------------------------------------------------------
  // Head and read-ahead columns
  // ------------------------------------------------------------------------
  // The head column shifts down one chunk per take, so the staging always
  // reads its lowest chunk and no wide row multiplexer is needed.
  reg [COL_W-1:0] head_col;
  reg [COL_W-1:0] ahead_col;
  reg [CHUNK_W-1:0] head_chunk;
  reg [CHUNK_W-1:0] skip_left;

  wire skip_now = head_vld && (skip_left != {CHUNK_W{1'b0}});
  wire fill_now = head_vld && (skip_left == {CHUNK_W{1'b0}}) && (stage_cnt <= FILL_LIMIT);
  wire chunk_take = skip_now || fill_now;
  wire head_free = !head_vld || (chunk_take && (head_chunk == LAST_CHUNK));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_vld   <= 1'b0;
      ahead_vld  <= 1'b0;
      head_chunk <= {CHUNK_W{1'b0}};
      skip_left  <= {CHUNK_W{1'b0}};
    end else if (flush) begin
      head_vld   <= 1'b0;
      ahead_vld  <= 1'b0;
      head_chunk <= {CHUNK_W{1'b0}};
      skip_left  <= flush_skip;
    end else begin
      if (skip_now) begin
        skip_left <= skip_left - 1'b1;
      end
      if (head_free) begin
        head_vld   <= ahead_vld || arrive;
        ahead_vld  <= ahead_vld && arrive;
        head_chunk <= {CHUNK_W{1'b0}};
      end else begin
        ahead_vld <= ahead_vld || arrive;
        if (chunk_take) begin
          head_chunk <= head_chunk + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (head_free) begin
      head_col <= ahead_vld ? ahead_col : ir_data;
      if (arrive) begin
        ahead_col <= ir_data;
      end
    end else begin
      if (chunk_take) begin
        head_col <= {{CHUNK_BITS{1'b0}}, head_col[COL_W-1:CHUNK_BITS]};
      end
      if (arrive) begin
        ahead_col <= ir_data;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Prior staging
  // ------------------------------------------------------------------------
  reg [STAGE_BITS-1:0] stage_q;

  wire [4:0] used = take ? {1'b0, take_cnt} : 5'd0;
  wire [4:0] kept_cnt = stage_cnt - used;
  wire [STAGE_BITS-1:0] kept = stage_q >> (used * LLR_W);
  wire [STAGE_BITS-1:0] chunk_wide = {{(STAGE_BITS - CHUNK_BITS) {1'b0}}, head_col[CHUNK_BITS-1:0]};
  wire [STAGE_BITS-1:0] added = chunk_wide << (kept_cnt * LLR_W);

  // Entries at and above the count are kept zero, so a chunk is merged by OR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_cnt <= 5'd0;
      stage_q   <= {STAGE_BITS{1'b0}};
    end else if (flush) begin
      stage_cnt <= 5'd0;
      stage_q   <= {STAGE_BITS{1'b0}};
    end else begin
      stage_cnt <= kept_cnt + (fill_now ? LANES[4:0] : 5'd0);
      stage_q   <= fill_now ? (kept | added) : kept;
    end
  end

  assign stage_data  = stage_q[LANES*18-1:0];
  assign stage_ready = (stage_cnt >= FILL_LIMIT);

endmodule
