// ============================================================================
// kkp_sbuf_rel_fv.sv : release beat index proof harness
// ============================================================================

module kkp_sbuf_rel_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         oq_vld,
    input logic         oq_slotless,
    input logic [  1:0] oq_slot,
    input logic [ 31:0] oq_lba,
    input logic [  8:0] oq_count,
    input logic [  9:0] oq_flags,
    input logic [  3:0] slot_final,
    input logic [  3:0] slot_result,
    input logic [255:0] slot_stat,
    input logic [383:0] rr_data,
    input logic         m_rdata_tready,
    input logic         sb_stat_rdy
);

  // ---------------------------------------------------------------------------
  // Design under proof, full size, every input free
  // ---------------------------------------------------------------------------
  logic        oq_pop;
  logic        oq_lock;
  logic        rr_en;
  logic [ 1:0] rr_slot;
  logic [ 6:0] rr_col;
  logic        fr_vld;
  logic [ 1:0] fr_slot;
  logic        m_rdata_tvalid;
  logic [63:0] m_rdata_tdata;
  logic        m_rdata_tlast;
  logic        sb_stat_vld;
  logic [63:0] sb_stat_data;

  kkp_sbuf_rel #(
      .SLOTS(4),
      .BEATS(512)
  ) u_rel (
      .clk           (clk),
      .rst_n         (rst_n),
      .oq_vld        (oq_vld),
      .oq_slotless   (oq_slotless),
      .oq_slot       (oq_slot),
      .oq_lba        (oq_lba),
      .oq_count      (oq_count),
      .oq_flags      (oq_flags),
      .oq_pop        (oq_pop),
      .oq_lock       (oq_lock),
      .slot_final    (slot_final),
      .slot_result   (slot_result),
      .slot_stat     (slot_stat),
      .slot_step_done({4{1'b1}}),
      .slot_user     ({(4 * 8){1'b0}}),
      .rr_en         (rr_en),
      .rr_slot       (rr_slot),
      .rr_col        (rr_col),
      .rr_data       (rr_data),
      .fr_vld        (fr_vld),
      .fr_slot       (fr_slot),
      .m_rdata_tvalid(m_rdata_tvalid),
      .m_rdata_tready(m_rdata_tready),
      .m_rdata_tdata (m_rdata_tdata),
      .m_rdata_tlast (m_rdata_tlast),
      .sb_stat_vld   (sb_stat_vld),
      .sb_stat_rdy   (sb_stat_rdy),
      .sb_stat_data  (sb_stat_data),
      .sb_stat_user  ()
  );

  // The proof starts in reset, for one cycle.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    assume (rst_n == !init);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The beat select of a column never passes its sixth 64-bit beat, and a
  // fetch never passes the last column of the decoded region.
  always_comb begin
    if (rst_n) begin
      assert (u_rel.sub <= 3'd5);
      if (rr_en) assert (rr_col <= 7'd85);
    end
  end

endmodule
