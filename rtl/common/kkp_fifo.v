// ============================================================================
// kkp_fifo.v : synchronous valid/ready FIFO
// ============================================================================

module kkp_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_vld,
    output wire                       in_rdy,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_vld,
    input  wire                       out_rdy,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam integer LEVEL_W = $clog2(DEPTH + 1);
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];

  wire               push;
  wire               pop;
  reg  [LEVEL_W-1:0] count_q;
  reg                in_rdy_q;
  wire [LEVEL_W-1:0] count_next;

  assign push = in_vld && in_rdy_q;
  assign pop = out_vld && out_rdy;
  assign count_next = count_q + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};

  // Ready is a register so that it stays low while the FIFO is in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= {LEVEL_W{1'b0}};
      in_rdy_q <= 1'b0;
    end else begin
      count_q  <= count_next;
      in_rdy_q <= (count_next != FULL);
    end
  end

  assign in_rdy = in_rdy_q;
  assign level  = count_q;

  generate
    if (WIDTH * DEPTH <= 4096) begin : g_flops

      // -----------------------------------------------------------------------
      // Register storage
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem    [0:DEPTH-1];
      reg [PTR_W-1:0] wptr_q;
      reg [PTR_W-1:0] rptr_q;

      always @(posedge clk) begin
        if (push) begin
          mem[wptr_q] <= in_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wptr_q <= {PTR_W{1'b0}};
          rptr_q <= {PTR_W{1'b0}};
        end else begin
          if (push) begin
            wptr_q <= (wptr_q == LAST) ? {PTR_W{1'b0}} : wptr_q + 1'b1;
          end
          if (pop) begin
            rptr_q <= (rptr_q == LAST) ? {PTR_W{1'b0}} : rptr_q + 1'b1;
          end
        end
      end

      assign out_vld  = (count_q != {LEVEL_W{1'b0}});
      assign out_data = mem[rptr_q];

    end else begin : g_ram

      // -----------------------------------------------------------------------
      // RAM storage with a two-entry output buffer
      // -----------------------------------------------------------------------
      reg  [LEVEL_W-1:0] ram_count_q;
      reg  [  PTR_W-1:0] wptr_q;
      reg  [  PTR_W-1:0] rptr_q;
      reg                pending_q;
      reg  [        1:0] buf_count_q;
      reg  [  WIDTH-1:0] buf_data_q    [0:1];
      wire [  WIDTH-1:0] ram_rdata;
      wire [        1:0] buf_after_pop;
      wire               bypass;
      wire               ram_write;
      wire               ram_read;
      wire               fill;
      wire [  WIDTH-1:0] fill_data;

      assign buf_after_pop = buf_count_q - {1'b0, pop};

      // Writes skip the RAM only while it and the read in flight are empty,
      // which keeps the order.
      assign bypass = push && (ram_count_q == {LEVEL_W{1'b0}}) && !pending_q && (buf_after_pop != 2'd2);
      assign ram_write = push && !bypass;
      assign ram_read = (ram_count_q != {LEVEL_W{1'b0}}) &&
          ((buf_after_pop + {1'b0, pending_q}) < 2'd2);
      assign fill = pending_q || bypass;
      assign fill_data = pending_q ? ram_rdata : in_data;

      kkp_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .wen  (ram_write),
          .waddr(wptr_q),
          .wdata(in_data),
          .ren  (ram_read),
          .raddr(rptr_q),
          .rdata(ram_rdata)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_count_q <= {LEVEL_W{1'b0}};
          wptr_q      <= {PTR_W{1'b0}};
          rptr_q      <= {PTR_W{1'b0}};
          pending_q   <= 1'b0;
          buf_count_q <= 2'd0;
        end else begin
          ram_count_q <= ram_count_q + {{(LEVEL_W - 1) {1'b0}}, ram_write} -
              {{(LEVEL_W - 1) {1'b0}}, ram_read};
          if (ram_write) begin
            wptr_q <= (wptr_q == LAST) ? {PTR_W{1'b0}} : wptr_q + 1'b1;
          end
          if (ram_read) begin
            rptr_q <= (rptr_q == LAST) ? {PTR_W{1'b0}} : rptr_q + 1'b1;
          end
          pending_q   <= ram_read;
          buf_count_q <= buf_after_pop + {1'b0, fill};
        end
      end

      always @(posedge clk) begin
        if (pop) begin
          buf_data_q[0] <= buf_data_q[1];
        end
        if (fill) begin
          if (buf_after_pop == 2'd0) begin
            buf_data_q[0] <= fill_data;
          end else begin
            buf_data_q[1] <= fill_data;
          end
        end
      end

      assign out_vld  = (buf_count_q != 2'd0);
      assign out_data = buf_data_q[0];

    end
  endgenerate

endmodule
