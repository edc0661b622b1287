// ============================================================================
// kkp_sbuf_rel.v : in-order sector release to the formatter
// ============================================================================

module kkp_sbuf_rel #(
    parameter integer SLOTS = 4,
    // Beats per sector. The proofs run with a few, so that a release fits
    // within their depth.
    parameter integer BEATS = 512
) (
    input wire clk,
    input wire rst_n,

    // release queue head
    input  wire        oq_vld,
    input  wire        oq_slotless,
    input  wire [ 1:0] oq_slot,
    input  wire [31:0] oq_lba,
    input  wire [ 8:0] oq_count,
    input  wire [ 9:0] oq_flags,
    output wire        oq_pop,
    output wire        oq_lock,

    // slot state
    input wire [   SLOTS-1:0] slot_final,
    input wire [   SLOTS-1:0] slot_result,
    input wire [SLOTS*64-1:0] slot_stat,
    input wire [   SLOTS-1:0] slot_step_done,
    input wire [ SLOTS*8-1:0] slot_user,

    // decoded region read
    output reg          rr_en,
    output wire [  1:0] rr_slot,
    output reg  [  6:0] rr_col,
    input  wire [383:0] rr_data,

    // slot free
    output wire       fr_vld,
    output wire [1:0] fr_slot,

    // read data
    output wire        m_rdata_tvalid,
    input  wire        m_rdata_tready,
    output wire [63:0] m_rdata_tdata,
    output wire        m_rdata_tlast,

    // status word
    output reg         sb_stat_vld,
    input  wire        sb_stat_rdy,
    output reg  [63:0] sb_stat_data,
    output reg  [ 7:0] sb_stat_user
);

  /* verilator lint_off UNUSEDPARAM */  // shared header, only the status fields are used here
  `include "kkp_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SW = (SLOTS > 2) ? 2 : 1;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_STAT = 2'd2;

  localparam [6:0] LAST_COL = 7'd85;
  localparam [8:0] LAST_BEAT = BEATS[8:0] - 9'd1;
  localparam [2:0] LAST_SUB = 3'd5;

  reg  [1:0] state;
  reg  [1:0] cur_slot;
  reg        cur_zero;
  reg  [8:0] run_idx;
  reg  [8:0] beat;
  reg  [2:0] sub;

  wire       stat_take = (state == ST_STAT) && sb_stat_vld && sb_stat_rdy;
  wire       run_end = oq_slotless ? (run_idx + 9'd1 == oq_count) : 1'b1;

  assign oq_lock = (state != ST_IDLE);
  assign oq_pop  = stat_take && run_end;
  assign fr_vld  = stat_take && !oq_slotless;
  assign fr_slot = cur_slot;
  assign rr_slot = cur_slot;

  wire head_ready = oq_vld && (oq_slotless || slot_final[oq_slot[SW-1:0]]);
  wire beat_take = m_rdata_tvalid && m_rdata_tready;
  wire last_take = beat_take && (beat == LAST_BEAT);

  // ------------------------------------------------------------------------
  // Column prefetch, two entries
  // ------------------------------------------------------------------------
  reg [383:0] cb_data[0:1];
  reg [1:0] cb_vld;
  reg cb_wp;
  reg cb_rp;
  reg rd_pend;
  reg rd_slot_wp;
  reg [6:0] fetch_col;
  reg fetch_done;

  wire [1:0] cb_count = {1'b0, cb_vld[0]} + {1'b0, cb_vld[1]} + {1'b0, rd_pend};
  wire col_end = beat_take && ((sub == LAST_SUB) || (beat == LAST_BEAT));
  wire         issue      = (state == ST_DATA) && !cur_zero && !fetch_done
                              && ((cb_count < 2'd2) || (col_end && (cb_count == 2'd2) && !rd_pend));

  always @(*) begin
    rr_en  = issue;
    rr_col = fetch_col;
  end

  // The column is widened with zero beats to the eight that sub can name,
  // so that the select stays in the word although sub stops at 5.
  wire [511:0] cb_beats = {128'd0, cb_data[cb_rp]};

  assign m_rdata_tvalid = (state == ST_DATA) && (cur_zero || cb_vld[cb_rp]);
  assign m_rdata_tdata  = cur_zero ? 64'd0 : cb_beats[{sub, 6'd0}+:64];
  assign m_rdata_tlast  = (beat == LAST_BEAT);

  // ------------------------------------------------------------------------
  // Status word of the head sector
  // ------------------------------------------------------------------------
  reg [63:0] head_stat;

  always @(*) begin
    head_stat = 64'd0;
    if (oq_slotless) begin
      head_stat[63:60] = KKP_ST_READ;
      head_stat[57:48] = oq_flags;
      head_stat[31:0]  = oq_lba + {23'd0, run_idx};
    end else begin
      head_stat = slot_stat[{oq_slot[SW-1:0], 6'd0}+:64];
    end
  end

  // ------------------------------------------------------------------------
  // Status user bits, known once the slot's store step has ended
  // ------------------------------------------------------------------------
  wire       head_step_done = oq_slotless || slot_step_done[oq_slot[SW-1:0]];
  wire [7:0] head_user = oq_slotless ? 8'd0 : slot_user[{oq_slot[SW-1:0], 3'd0}+:8];

  // ------------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      cur_slot     <= 2'd0;
      cur_zero     <= 1'b1;
      run_idx      <= 9'd0;
      beat         <= 9'd0;
      sub          <= 3'd0;
      sb_stat_vld  <= 1'b0;
      sb_stat_data <= 64'd0;
      sb_stat_user <= 8'd0;
      cb_vld       <= 2'b00;
      cb_wp        <= 1'b0;
      cb_rp        <= 1'b0;
      rd_pend      <= 1'b0;
      rd_slot_wp   <= 1'b0;
      fetch_col    <= 7'd0;
      fetch_done   <= 1'b0;
    end else begin
      // fetch return
      rd_pend <= issue;
      if (issue) begin
        rd_slot_wp <= cb_wp;
        cb_wp      <= !cb_wp;
        fetch_col  <= fetch_col + 7'd1;
        fetch_done <= (fetch_col == LAST_COL);
      end
      if (rd_pend) begin
        cb_vld[rd_slot_wp] <= 1'b1;
      end

      // beats
      if (beat_take) begin
        beat <= beat + 9'd1;
        sub  <= (sub == LAST_SUB) ? 3'd0 : sub + 3'd1;
        if (col_end && !cur_zero) begin
          cb_vld[cb_rp] <= 1'b0;
          cb_rp         <= !cb_rp;
        end
      end

      case (state)
        ST_IDLE: begin
          if (head_ready) begin
            state      <= ST_DATA;
            cur_slot   <= oq_slot;
            cur_zero   <= oq_slotless || !slot_result[oq_slot[SW-1:0]];
            beat       <= 9'd0;
            sub        <= 3'd0;
            cb_vld     <= 2'b00;
            cb_wp      <= 1'b0;
            cb_rp      <= 1'b0;
            fetch_col  <= 7'd0;
            fetch_done <= 1'b0;
          end
        end
        ST_DATA: begin
          if (last_take) begin
            state        <= ST_STAT;
            sb_stat_vld  <= head_step_done;
            sb_stat_data <= head_stat;
            sb_stat_user <= head_user;
          end
        end
        default: begin
          if (!sb_stat_vld) begin
            sb_stat_vld  <= head_step_done;
            sb_stat_user <= head_user;
          end else if (sb_stat_rdy) begin
            sb_stat_vld <= 1'b0;
            state       <= ST_IDLE;
            run_idx     <= run_end ? 9'd0 : run_idx + 9'd1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rd_pend) begin
      cb_data[rd_slot_wp] <= rr_data;
    end
  end

endmodule
