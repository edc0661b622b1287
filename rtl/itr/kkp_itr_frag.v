// ============================================================================
// kkp_itr_frag.v : load queue of the fragments in flight
// ============================================================================

module kkp_itr_frag #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer FRAG_W  = 5
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          23:0] step,
    input  wire                  raw_sof,
    output wire [    FRAG_W-1:0] raw_tag,
    input  wire                  fin_go,
    input  wire [    FRAG_W-1:0] fin_tag,
    input  wire                  res_vld,
    input  wire [    FRAG_W-1:0] res_tag,
    input  wire [READERS*14-1:0] res_dc,
    input  wire [   READERS-1:0] res_dc_ok,
    input  wire [READERS*16-1:0] res_gain,
    input  wire [   READERS-1:0] res_gain_ok,
    input  wire [          26:0] res_pos,
    input  wire [          27:0] res_integ,
    input  wire                  res_integ_ok,
    input  wire [          24:0] res_step,
    input  wire [          10:0] res_centre,
    input  wire                  res_lead,
    input  wire                  fe_sof_next,
    output reg  [READERS*14-1:0] fe_dc,
    output reg  [   READERS-1:0] fe_dc_ok,
    output reg  [READERS*16-1:0] fe_gain,
    output reg  [   READERS-1:0] fe_gain_ok,
    output reg  [          23:0] nco_sr,
    output reg  [          26:0] nco_pos,
    output reg  [          27:0] nco_integ,
    output reg                   nco_integ_ok,
    output reg  [          24:0] nco_step,
    output reg  [  LANES*28-1:0] nco_mul,
    output reg  [          10:0] nco_centre,
    output reg                   nco_lead,
    output reg                   nco_nominal,
    output reg                   nco_rdy
);

  `include "kkp_defs.vh"

  localparam integer DLY = KKP_DLY_SAMPLES / LANES + KKP_DLY_EXTRA;
  localparam integer DEPTH = 1 << FRAG_W;
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam integer PTR_W = FRAG_W + 1;
  localparam [26:0] POS_BASE = 27'h0C0_0000;
  localparam [24:0] STEP_MIN = 25'h040_4000;

  integer           k;
  integer           l;

  // --------------------------------------------------------------------------
  // Use points: the fragment's first sample at F1 (DC) and F5 (gain)
  // --------------------------------------------------------------------------
  reg     [DLY+3:0] sof_line;
  wire              dc_use = sof_line[DLY-1];
  wire              gain_use = sof_line[DLY+3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_line <= {(DLY + 4) {1'b0}};
    end else begin
      sof_line <= {sof_line[DLY+2:0], raw_sof};
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] dc_ptr;
  reg [PTR_W-1:0] gain_ptr;
  reg [PTR_W-1:0] nco_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr   <= {PTR_W{1'b0}};
      dc_ptr   <= {PTR_W{1'b0}};
      gain_ptr <= {PTR_W{1'b0}};
      nco_ptr  <= {PTR_W{1'b0}};
    end else begin
      if (raw_sof) wr_ptr <= wr_ptr + 1'b1;
      if (dc_use) dc_ptr <= dc_ptr + 1'b1;
      if (gain_use) gain_ptr <= gain_ptr + 1'b1;
      if (fe_sof_next) nco_ptr <= nco_ptr + 1'b1;
    end
  end

  assign raw_tag = wr_ptr[FRAG_W-1:0];

  wire [FRAG_W-1:0] dc_at = dc_ptr[FRAG_W-1:0];
  wire [FRAG_W-1:0] gain_at = gain_ptr[FRAG_W-1:0];
  wire [FRAG_W-1:0] nco_at = nco_ptr[FRAG_W-1:0];
  wire              dc_any = dc_ptr != wr_ptr;
  wire              gain_any = gain_ptr != wr_ptr;
  wire              nco_any = nco_ptr != wr_ptr;

  // --------------------------------------------------------------------------
  // Entries: step, estimate made, result slot
  // --------------------------------------------------------------------------
  reg  [      23:0] q_step                         [0:DEPTH-1];
  reg  [ DEPTH-1:0] q_est;
  reg  [SLOT_W-1:0] q_slot                         [0:DEPTH-1];
  reg  [SLOT_W-1:0] slot_next;
  reg  [ SLOTS-1:0] slot_done;
  wire [SLOT_W-1:0] res_slot = q_slot[res_tag];

  always @(posedge clk) begin
    if (raw_sof) q_step[raw_tag] <= step;
    if (fin_go) q_slot[fin_tag] <= slot_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_est     <= {DEPTH{1'b0}};
      slot_next <= {SLOT_W{1'b0}};
      slot_done <= {SLOTS{1'b0}};
    end else begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (raw_sof && raw_tag == k[FRAG_W-1:0]) q_est[k] <= 1'b0;
        else if (fin_go && fin_tag == k[FRAG_W-1:0]) q_est[k] <= 1'b1;
      end
      if (fin_go) slot_next <= slot_next + 1'b1;
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (fin_go && slot_next == k[SLOT_W-1:0]) slot_done[k] <= 1'b0;
        else if (res_vld && res_slot == k[SLOT_W-1:0]) slot_done[k] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result slots
  // --------------------------------------------------------------------------
  reg [READERS*14-1:0] s_dc       [0:SLOTS-1];
  reg [   READERS-1:0] s_dc_ok    [0:SLOTS-1];
  reg [READERS*16-1:0] s_gain     [0:SLOTS-1];
  reg [   READERS-1:0] s_gain_ok  [0:SLOTS-1];
  reg [          26:0] s_pos      [0:SLOTS-1];
  reg [          27:0] s_integ    [0:SLOTS-1];
  reg [     SLOTS-1:0] s_integ_ok;
  reg [          24:0] s_step     [0:SLOTS-1];
  reg [          10:0] s_centre   [0:SLOTS-1];
  reg [     SLOTS-1:0] s_lead;

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (res_vld && res_slot == k[SLOT_W-1:0]) begin
        s_dc[k]       <= res_dc;
        s_dc_ok[k]    <= res_dc_ok;
        s_gain[k]     <= res_gain;
        s_gain_ok[k]  <= res_gain_ok;
        s_pos[k]      <= res_pos;
        s_integ[k]    <= res_integ;
        s_integ_ok[k] <= res_integ_ok;
        s_step[k]     <= res_step;
        s_centre[k]   <= res_centre;
        s_lead[k]     <= res_lead;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Front-end loads of the next fragment to reach F1 and F5
  // --------------------------------------------------------------------------
  // An estimate still in computation reads as nominal, and the checker
  // asserts that none is left at the use point.
  wire [SLOT_W-1:0] dc_slot = q_slot[dc_at];
  wire              dc_est = dc_any && q_est[dc_at] && slot_done[dc_slot];
  wire [SLOT_W-1:0] gain_slot = q_slot[gain_at];
  wire              gain_est = gain_any && q_est[gain_at] && slot_done[gain_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc      <= {READERS * 14{1'b0}};
      fe_dc_ok   <= {READERS{1'b0}};
      fe_gain    <= {READERS * 16{1'b0}};
      fe_gain_ok <= {READERS{1'b0}};
    end else begin
      fe_dc_ok   <= dc_est ? s_dc_ok[dc_slot] : {READERS{1'b0}};
      fe_gain_ok <= gain_est ? s_gain_ok[gain_slot] : {READERS{1'b0}};
      if (dc_est) fe_dc <= s_dc[dc_slot];
      if (gain_est) fe_gain <= s_gain[gain_slot];
    end
  end

  // --------------------------------------------------------------------------
  // NCO loads of the next fragment to be taken, held while there is none
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] nco_slot = q_slot[nco_at];
  wire              nco_est = q_est[nco_at] && slot_done[nco_slot];
  wire [      24:0] step_next = nco_est ? s_step[nco_slot] : {1'b0, q_step[nco_at]};
  reg  [      27:0] mul_next                                                        [0:LANES-1];

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      mul_next[l] = {3'd0, step_next} * (l[27:0] + 28'd1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_sr       <= 24'h80_0000;
      nco_pos      <= POS_BASE;
      nco_integ    <= 28'd0;
      nco_integ_ok <= 1'b0;
      nco_step     <= STEP_MIN;
      nco_mul      <= {LANES * 28{1'b0}};
      nco_centre   <= 11'd0;
      nco_lead     <= 1'b0;
      nco_nominal  <= 1'b1;
      nco_rdy      <= 1'b0;
    end else begin
      nco_rdy <= nco_any && !(q_est[nco_at] && !slot_done[nco_slot]);
      if (nco_any) begin
        nco_sr       <= q_step[nco_at];
        nco_pos      <= nco_est ? s_pos[nco_slot] : POS_BASE;
        nco_integ    <= nco_est ? s_integ[nco_slot] : 28'd0;
        nco_integ_ok <= nco_est && s_integ_ok[nco_slot];
        nco_step     <= step_next;
        for (l = 0; l < LANES; l = l + 1) begin
          nco_mul[l*28+:28] <= mul_next[l];
        end
        nco_centre <= nco_est ? s_centre[nco_slot] : 11'd0;
        nco_lead    <= nco_est && s_lead[nco_slot];
        nco_nominal <= !nco_est;
      end
    end
  end

endmodule
