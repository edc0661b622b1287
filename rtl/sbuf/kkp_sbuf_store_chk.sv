// ============================================================================
// kkp_sbuf_store_chk.sv : averaging store port assertions
// ============================================================================

module kkp_sbuf_store_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ld_rd,
    input logic        sw_start,
    input logic        sw_busy,
    input logic        sw_done,
    input logic        sw_updated,
    input logic        sw_full,
    input logic        sw_rd,
    input logic        sw_wr,
    input logic        em_req,
    input logic        av_clr,
    input logic        av_hold,
    input logic        clr_apply,
    input logic [ 3:0] reads_q,
    input logic [47:0] lba_q
);

  // ---------------------------------------------------------------------------
  // Inputs known
  // ---------------------------------------------------------------------------
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ld_rd, sw_start, em_req, av_clr, av_hold}
  ))
  else $error("kkp_sbuf_store: unknown control input");

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------
  a_load_sweep_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ld_rd |-> !(sw_rd || sw_wr))
  else $error("kkp_sbuf_store: load read and sweep access in one cycle");

  // Loads of combining passes wait for every older step, and a step waits for
  // every older averaged sector to be final, so no load falls in a step.
  a_load_outside_step :
  assert property (@(posedge clk) disable iff (!rst_n) ld_rd |-> !sw_busy)
  else $error("kkp_sbuf_store: load read during a store step");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sw_start |-> !sw_busy)
  else $error("kkp_sbuf_store: step started while one runs");

  a_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n) em_req |-> !sw_busy && !sw_start)
  else $error("kkp_sbuf_store: empty request during a store step");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clr_apply |-> !sw_busy && !sw_start)
  else $error("kkp_sbuf_store: clear applied during a store step");

  a_port_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(sw_rd && sw_wr))
  else $error("kkp_sbuf_store: sweep read and write in one cycle");

  // ---------------------------------------------------------------------------
  // Step outcome
  // ---------------------------------------------------------------------------
  a_done_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done |-> sw_busy)
  else $error("kkp_sbuf_store: step end outside a step");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done |=> !sw_done && !sw_busy)
  else $error("kkp_sbuf_store: step end longer than one cycle");

  a_done_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done |-> sw_updated != sw_full)
  else $error("kkp_sbuf_store: step end without exactly one outcome");

  // ---------------------------------------------------------------------------
  // Count and LBA
  // ---------------------------------------------------------------------------
  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= 4'd8)
  else $error("kkp_sbuf_store: read count above 8");

  a_reads_change :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (reads_q == $past(
      reads_q
  )) || $past(
      sw_done && sw_updated
  ) || $past(
      em_req
  ) || $past(
      clr_apply
  ))
  else $error("kkp_sbuf_store: read count changed outside a sweep end, empty or clear");

  a_lba_change :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (lba_q == $past(
      lba_q
  )) || $past(
      sw_done && sw_updated
  ))
  else $error("kkp_sbuf_store: LBA changed outside a sweep end");

endmodule

bind kkp_sbuf_store kkp_sbuf_store_chk u_kkp_sbuf_store_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ld_rd     (ld_rd),
    .sw_start  (sw_start),
    .sw_busy   (sw_busy),
    .sw_done   (sw_done),
    .sw_updated(sw_updated),
    .sw_full   (sw_full),
    .sw_rd     (sw_rd),
    .sw_wr     (sw_wr),
    .em_req    (em_req),
    .av_clr    (av_clr),
    .av_hold   (av_hold),
    .clr_apply (clr_apply),
    .reads_q   (reads_q),
    .lba_q     (lba_q)
);
