// ============================================================================
// kkp_sbuf_itd_chk.sv : iterative detector feed assertions
// ============================================================================

module kkp_sbuf_itd_chk #(
    parameter integer LANES = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          it_start,
    input logic          it_abort,
    input logic          it_done,
    input logic          it_busy,
    input logic          ir_req,
    input logic          ir_gnt,
    input logic          ir_vld,
    input logic          iw_vld,
    input logic [   6:0] iw_col,
    input logic [2303:0] iw_data,
    input logic          iw_rdy,
    input logic          it_pk_vld,
    input logic          it_pk_sof,
    input logic          it_pk_eof,
    input logic [   3:0] it_pk_cnt,
    input logic [   2:0] fifo_level,
    input logic          e2_vld,
    input logic          fire,
    input logic [   4:0] stage_cnt,
    input logic [   3:0] head_count
);

  localparam integer LAT = (LANES == 8) ? 128 : 148;

  // ------------------------------------------------------------------------
  // Job handshake
  // ------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) it_start |-> !it_busy)
  else $error("kkp_sbuf_itd: it_start while a pass runs");

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) it_done |-> it_busy)
  else $error("kkp_sbuf_itd: it_done outside a pass");

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) it_abort |=> !iw_vld && !ir_req && !it_busy)
  else $error("kkp_sbuf_itd: request or write after it_abort");

  // ------------------------------------------------------------------------
  // LLR region ports
  // ------------------------------------------------------------------------
  a_read_return :
  assert property (@(posedge clk) disable iff (!rst_n) ir_req && ir_gnt |-> ##2 ir_vld)
  else $error("kkp_sbuf_itd: column data not two cycles after its grant");

  a_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      iw_vld && !iw_rdy && !it_abort |=> iw_vld && $stable(
      iw_col
  ) && $stable(
      iw_data
  ))
  else $error("kkp_sbuf_itd: column write dropped or changed before it was taken");

  // ------------------------------------------------------------------------
  // Packed stream conditions of the soft detector
  // ------------------------------------------------------------------------
  logic       open_q;
  logic [1:0] gap_q;
  logic [7:0] since_sof_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      gap_q       <= 2'd0;
      since_sof_q <= 8'hff;
    end else begin
      if (it_pk_vld) begin
        open_q <= !it_pk_eof;
        gap_q  <= 2'd0;
      end else if (gap_q != 2'd3) begin
        gap_q <= gap_q + 2'd1;
      end
      if (it_pk_vld && it_pk_sof) begin
        since_sof_q <= 8'd1;
      end else if (since_sof_q != 8'hff) begin
        since_sof_q <= since_sof_q + 8'd1;
      end
    end
  end

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) open_q && (gap_q == 2'd2) |-> it_pk_vld)
  else $error("kkp_sbuf_itd: gap of more than three cycles inside a fragment");

  a_sof_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      it_pk_vld && it_pk_sof |-> since_sof_q >= 8'(LAT))
  else $error("kkp_sbuf_itd: fragment starts closer than the detector latency");

  a_sof_closed :
  assert property (@(posedge clk) disable iff (!rst_n) it_pk_vld && it_pk_sof |-> !open_q)
  else $error("kkp_sbuf_itd: fragment start inside an open fragment");

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      it_pk_vld |-> (it_pk_cnt != 4'd0) && (it_pk_cnt <= 4'(LANES))
                    && (it_pk_eof || it_pk_cnt == 4'(LANES)))
  else $error("kkp_sbuf_itd: group count out of range");

  // ------------------------------------------------------------------------
  // Group FIFO and prior staging
  // ------------------------------------------------------------------------
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) e2_vld |-> (fifo_level < 3'd4) || fire)
  else $error("kkp_sbuf_itd: group FIFO overflow");

  a_stage_take :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> stage_cnt >= {1'b0, head_count})
  else $error("kkp_sbuf_itd: priors taken beyond the staging count");

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stage_cnt <= 5'(3 * LANES))
  else $error("kkp_sbuf_itd: prior staging overflow");

endmodule

bind kkp_sbuf_itd kkp_sbuf_itd_chk #(
    .LANES(LANES)
) u_kkp_sbuf_itd_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .it_start  (it_start),
    .it_abort  (it_abort),
    .it_done   (it_done),
    .it_busy   (it_busy),
    .ir_req    (ir_req),
    .ir_gnt    (ir_gnt),
    .ir_vld    (ir_vld),
    .iw_vld    (iw_vld),
    .iw_col    (iw_col),
    .iw_data   (iw_data),
    .iw_rdy    (iw_rdy),
    .it_pk_vld (it_pk_vld),
    .it_pk_sof (it_pk_sof),
    .it_pk_eof (it_pk_eof),
    .it_pk_cnt (it_pk_cnt),
    .fifo_level(fifo_level),
    .e2_vld    (e2_vld),
    .fire      (fire),
    .stage_cnt (stage_cnt),
    .head_count(head_count)
);
