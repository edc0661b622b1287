// ============================================================================
// kkp_wr_frm.v : write framer, precompensation and sector status
// ============================================================================

module kkp_wr_frm #(
    parameter integer RING_AW = 10
) (
    input wire clk,
    input wire rst_n,

    // gate and descriptors
    input  wire        ctl_wr_gate,
    input  wire        ctl_wd_vld,
    output wire        ctl_wd_rdy,
    input  wire [63:0] ctl_wd_data,
    input  wire [ 7:0] cfg_pcomp_table,

    // sector LBA to the encoder
    output wire        wr_lba_push,
    output wire [31:0] wr_lba_data,

    // codeword buffer read side
    output wire               wr_ram_ren,
    output wire [RING_AW-1:0] wr_ram_raddr,
    input  wire [       63:0] wr_ram_rdata,
    input  wire [RING_AW+1:0] wr_wptr,
    output wire [RING_AW+1:0] wr_rptr,

    // serializer
    output wire        m_nrz_valid,
    input  wire        m_nrz_ready,
    output wire [ 7:0] m_nrz_data,
    output wire [15:0] m_nrz_pcomp,

    // sector status
    output wire        wr_st_push,
    input  wire        wr_st_room,
    output wire [63:0] wr_st_data,
    output wire        wr_fault
);

  `include "kkp_defs.vh"
  `include "kkp_regs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer D_SBYTES_LSB = 32;
  localparam integer D_SPLIT = 45;
  localparam integer D_SECOND = 46;
  localparam integer D_DISCARD = 47;
  localparam integer D_NOCAP = 48;
  localparam integer D_ILLEGAL = 49;
  localparam integer D_ABORTED = 50;

  localparam [1:0] FS_IDLE = 2'd0;
  localparam [1:0] FS_FRAME = 2'd1;
  localparam [1:0] FS_DROP = 2'd2;

  localparam [2:0] FD_PRE = 3'd0;
  localparam [2:0] FD_SM1 = 3'd1;
  localparam [2:0] FD_DA = 3'd2;
  localparam [2:0] FD_SM2 = 3'd3;
  localparam [2:0] FD_DB = 3'd4;
  localparam [2:0] FD_POST = 3'd5;
  localparam [2:0] FD_END = 3'd6;

  localparam [12:0] PRE_BYTES = 13'd16;
  localparam [12:0] MARK_BYTES = 13'd4;
  localparam [12:0] PART_A_BYTES = 13'd128;
  localparam [12:0] POST_BYTES = 13'd2;
  localparam [12:0] SECT_BYTES = 13'd4608;
  localparam [9:0] SECT_WORD_LAST = 10'd575;
  localparam [9:0] SECT_WORDS = 10'd576;
  localparam [7:0] PATTERN = 8'h33;

  // NRZ byte k of a mark, most significant mark bit first on the medium
  function [7:0] mark_byte;
    input [31:0] mark;
    input [1:0] k;
    integer j;
    begin
      for (j = 0; j < 8; j = j + 1) mark_byte[j] = mark[31-8*k-j];
    end
  endfunction

  // Code of bit k: table[2 x before + after] when it carries a transition
  function [15:0] pcomp_code;
    input [7:0] bits;
    input [1:0] history;
    input next_level;
    input [7:0] codes;
    reg [10:0] level;
    reg trans_here;
    reg trans_before;
    reg trans_after;
    integer k;
    begin
      level = {next_level, bits, history};
      for (k = 0; k < 8; k = k + 1) begin
        trans_here = level[k+2] ^ level[k+1];
        trans_before = level[k+1] ^ level[k];
        trans_after = level[k+3] ^ level[k+2];
        pcomp_code[2*k+:2] = trans_here ? codes[{trans_before, trans_after, 1'b0}+:2] : 2'd0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write gate
  // ---------------------------------------------------------------------------
  reg         alive_q;
  reg         gate_q;
  reg  [ 1:0] age_q;
  reg  [ 2:0] rise_cnt_q;
  reg  [ 2:0] used_cnt_q;

  wire        gate_rise = ctl_wr_gate && !gate_q;
  wire [ 2:0] rise_total = rise_cnt_q + {2'd0, gate_rise};
  wire [ 2:0] gate_lead = rise_total - used_cnt_q;
  wire        on_time = ctl_wr_gate && (age_q <= 2'd1) && (gate_lead == 3'd1);

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  reg  [ 1:0] state_q;
  reg  [31:0] sect_lba_q;
  reg         sect_illegal_q;
  reg         sect_aborted_q;
  reg         sect_fault_q;
  reg         sect_last_q;
  reg         drained_q;

  wire        d_split = ctl_wd_data[D_SPLIT];
  wire        d_second = ctl_wd_data[D_SECOND];
  wire        d_discard = ctl_wd_data[D_DISCARD];
  wire        d_nocap = ctl_wd_data[D_NOCAP];
  wire        d_illegal = ctl_wd_data[D_ILLEGAL];
  wire        d_aborted = ctl_wd_data[D_ABORTED];
  wire [12:0] d_sbytes = ctl_wd_data[D_SBYTES_LSB+:13];
  wire        d_first = !d_second;
  wire        d_framed = !d_discard && !d_nocap && !(d_second && sect_fault_q);
  wire [12:0] d_bytes = !d_split ? SECT_BYTES : (d_second ? SECT_BYTES - d_sbytes : d_sbytes);

  assign ctl_wd_rdy = alive_q && (state_q == FS_IDLE) && wr_st_room;

  wire desc_take = ctl_wd_vld && ctl_wd_rdy;
  wire frame_start = desc_take && d_framed && on_time;
  wire late_fault = desc_take && d_framed && !on_time;

  // A descriptor taken in the first gate cycle waits a cycle, so every
  // fragment starts at the end of the second gate cycle. Starting at once
  // would want the first codeword byte before the formatter lead has it.
  reg  start_wait_q;
  wire start_defer = frame_start && (age_q == 2'd0);

  assign wr_lba_push = desc_take && d_first;
  assign wr_lba_data = ctl_wd_data[31:0];

  // ---------------------------------------------------------------------------
  // Word queue from the buffer
  // ---------------------------------------------------------------------------
  reg  [RING_AW+1:0] rptr_q;
  reg                pend_q;
  reg  [        1:0] wq_cnt_q;
  reg  [       63:0] wq0_q;
  reg  [       63:0] wq1_q;
  reg  [        9:0] cw_q;
  reg  [        2:0] boff_q;
  wire               word_pop;

  wire [        1:0] cnt_after_pop = wq_cnt_q - {1'b0, word_pop};
  wire [        1:0] occ_after = cnt_after_pop + {1'b0, pend_q};
  wire               head_ok = (wq_cnt_q != 2'd0);

  // A dropped sector's remaining words are skipped by moving the read pointer,
  // also past words the encoder has not written yet, so a dropped sector never
  // holds up the next fragment. Reads stop while the queue empties first, and
  // the pointer runs ahead of the writes by at most one sector.
  wire               dropping = (state_q == FS_DROP) && !drained_q;
  wire [RING_AW+1:0] held = wr_wptr - rptr_q;
  wire               ahead = held[RING_AW+1];
  wire [        9:0] words_left = SECT_WORDS - cw_q;
  wire               drop_skip = dropping && !head_ok && !pend_q && !ahead;

  assign wr_ram_ren   = alive_q && !ahead && (held != {(RING_AW + 2) {1'b0}}) &&
      (occ_after < 2'd2) && !dropping;
  assign wr_ram_raddr = rptr_q[RING_AW-1:0];
  assign wr_rptr = rptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rptr_q   <= {(RING_AW + 2) {1'b0}};
      pend_q   <= 1'b0;
      wq_cnt_q <= 2'd0;
    end else begin
      if (wr_ram_ren) rptr_q <= rptr_q + 1'b1;
      else if (drop_skip) rptr_q <= rptr_q + {2'b00, words_left};
      pend_q   <= wr_ram_ren;
      wq_cnt_q <= occ_after;
    end
  end

  always @(posedge clk) begin
    if (word_pop) wq0_q <= wq1_q;
    if (pend_q) begin
      if (cnt_after_pop == 2'd0) wq0_q <= wr_ram_rdata;
      else wq1_q <= wr_ram_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Byte of the fragment and its next bit
  // ---------------------------------------------------------------------------
  reg  [ 2:0] field_q;
  reg  [12:0] left_q;
  reg  [12:0] part_b_q;
  reg  [ 1:0] hist_q;
  reg  [ 7:0] table_q;
  reg         out_vld_q;
  reg  [ 7:0] out_data_q;
  reg  [15:0] out_pcomp_q;

  wire [ 1:0] mark_k = 2'd0 - left_q[1:0];
  wire        field_last = (left_q == 13'd1);
  wire [ 7:0] head_byte = wq0_q[{boff_q, 3'b000}+:8];
  wire        head_next = wq0_q[{boff_q+3'd1, 3'b000}];
  wire [ 7:0] sm1_byte = mark_byte(KKP_SM1, mark_k);
  wire [ 7:0] sm2_byte = mark_byte(KKP_SM2, mark_k);
  wire [ 4:0] next_mark_bit = 5'd23 - {mark_k, 3'b000};
  wire        sm1_next = KKP_SM1[next_mark_bit];
  wire        sm2_next = KKP_SM2[next_mark_bit];

  reg  [ 7:0] cur_byte;
  reg         cur_data;
  reg         next_bit;
  reg         next_ok;

  always @(*) begin
    cur_byte = PATTERN;
    cur_data = 1'b0;
    case (field_q)
      FD_SM1:  cur_byte = sm1_byte;
      FD_SM2:  cur_byte = sm2_byte;
      FD_DA, FD_DB: begin
        cur_byte = head_byte;
        cur_data = 1'b1;
      end
      default: cur_byte = PATTERN;
    endcase

    next_ok = 1'b1;
    if (!field_last) begin
      case (field_q)
        FD_SM1:  next_bit = sm1_next;
        FD_SM2:  next_bit = sm2_next;
        FD_DA, FD_DB: begin
          if (boff_q != 3'd7) begin
            next_bit = head_next;
            next_ok  = head_ok;
          end else begin
            next_bit = wq1_q[0];
            next_ok  = (wq_cnt_q == 2'd2);
          end
        end
        default: next_bit = PATTERN[0];
      endcase
    end else begin
      case (field_q)
        FD_PRE:  next_bit = KKP_SM1[31];
        FD_SM1, FD_SM2: begin
          next_bit = head_byte[0];
          next_ok  = head_ok;
        end
        FD_DA:   next_bit = KKP_SM2[31];
        FD_DB:   next_bit = PATTERN[0];
        default: next_bit = 1'b0;
      endcase
    end
  end

  wire cur_ok = !cur_data || head_ok;
  wire out_free = !out_vld_q || m_nrz_ready;

  // ---------------------------------------------------------------------------
  // Fragment end and faults
  // ---------------------------------------------------------------------------
  wire in_frame = (state_q == FS_FRAME);
  wire frag_done = in_frame && (field_q == FD_END) && out_vld_q && m_nrz_ready;
  wire underrun = (age_q >= 2'd2) && m_nrz_ready && !out_vld_q;
  wire frame_fault = in_frame && !frag_done && (!ctl_wr_gate || underrun);
  wire emit = in_frame && (field_q != FD_END) && cur_ok && next_ok && out_free && !frame_fault;
  wire emit_pop = emit && cur_data && (boff_q == 3'd7);
  wire drop_pop = dropping && head_ok;
  wire drop_done = (state_q == FS_DROP) && drained_q;
  wire frag_open = (frame_start && !start_defer) || (start_wait_q && !frame_fault);
  wire [7:0] start_table = start_wait_q ? table_q : cfg_pcomp_table;

  assign word_pop = emit_pop || drop_pop;
  assign wr_fault = frame_fault || late_fault;

  // ---------------------------------------------------------------------------
  // Framer state
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q    <= 1'b0;
      gate_q     <= 1'b0;
      age_q      <= 2'd0;
      rise_cnt_q <= 3'd0;
      used_cnt_q <= 3'd0;
    end else begin
      alive_q    <= 1'b1;
      gate_q     <= ctl_wr_gate;
      age_q      <= !ctl_wr_gate ? 2'd0 : ((age_q == 2'd3) ? 2'd3 : age_q + 2'd1);
      rise_cnt_q <= rise_total;
      if (desc_take && !d_nocap) used_cnt_q <= used_cnt_q + 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= FS_IDLE;
      start_wait_q   <= 1'b0;
      sect_lba_q     <= 32'd0;
      sect_illegal_q <= 1'b0;
      sect_aborted_q <= 1'b0;
      sect_fault_q   <= 1'b0;
      sect_last_q    <= 1'b0;
      drained_q      <= 1'b0;
      cw_q           <= 10'd0;
      boff_q         <= 3'd0;
      field_q        <= FD_END;
      left_q         <= 13'd0;
      part_b_q       <= 13'd0;
      hist_q         <= 2'd0;
      table_q        <= 8'd0;
      out_vld_q      <= 1'b0;
      out_data_q     <= 8'd0;
      out_pcomp_q    <= 16'd0;
    end else begin
      // descriptor
      if (desc_take) begin
        sect_last_q <= !d_split || d_second;
        part_b_q    <= d_bytes - PART_A_BYTES;
        table_q     <= cfg_pcomp_table;
        if (d_first) begin
          sect_lba_q     <= ctl_wd_data[31:0];
          sect_illegal_q <= d_illegal;
          sect_aborted_q <= d_aborted;
          sect_fault_q   <= late_fault;
          drained_q      <= 1'b0;
        end else begin
          sect_illegal_q <= sect_illegal_q || d_illegal;
          sect_aborted_q <= sect_aborted_q || d_aborted;
          sect_fault_q   <= sect_fault_q || late_fault;
        end
        state_q <= frame_start ? FS_FRAME : FS_DROP;
      end

      // consumed words
      if (word_pop) begin
        cw_q   <= (cw_q == SECT_WORD_LAST) ? 10'd0 : cw_q + 10'd1;
        boff_q <= 3'd0;
        if (cw_q == SECT_WORD_LAST) drained_q <= 1'b1;
      end else if (drop_skip) begin
        cw_q      <= 10'd0;
        boff_q    <= 3'd0;
        drained_q <= 1'b1;
      end else if (emit && cur_data) begin
        boff_q <= boff_q + 3'd1;
      end

      // output word
      start_wait_q <= start_defer;
      if (frag_open) begin
        out_vld_q   <= 1'b1;
        out_data_q  <= PATTERN;
        out_pcomp_q <= pcomp_code(PATTERN, 2'b00, PATTERN[0], start_table);
        hist_q      <= PATTERN[7:6];
        field_q     <= FD_PRE;
        left_q      <= PRE_BYTES - 13'd1;
      end else if (frame_fault) begin
        out_vld_q    <= 1'b0;
        sect_fault_q <= 1'b1;
        state_q      <= FS_DROP;
        field_q      <= FD_END;
      end else if (emit) begin
        out_vld_q   <= 1'b1;
        out_data_q  <= cur_byte;
        out_pcomp_q <= pcomp_code(cur_byte, hist_q, next_bit, table_q);
        hist_q      <= cur_byte[7:6];
        if (field_last) begin
          case (field_q)
            FD_PRE: begin
              field_q <= FD_SM1;
              left_q  <= MARK_BYTES;
            end
            FD_SM1: begin
              field_q <= FD_DA;
              left_q  <= PART_A_BYTES;
            end
            FD_DA: begin
              field_q <= FD_SM2;
              left_q  <= MARK_BYTES;
            end
            FD_SM2: begin
              field_q <= FD_DB;
              left_q  <= part_b_q;
            end
            FD_DB: begin
              field_q <= FD_POST;
              left_q  <= POST_BYTES;
            end
            default: begin
              field_q <= FD_END;
              left_q  <= 13'd0;
            end
          endcase
        end else begin
          left_q <= left_q - 13'd1;
        end
      end else if (out_vld_q && m_nrz_ready) begin
        out_vld_q <= 1'b0;
      end

      // fragment and sector end
      if (frag_done || drop_done) begin
        state_q <= FS_IDLE;
      end
    end
  end

  assign m_nrz_valid = out_vld_q;
  assign m_nrz_data  = out_data_q;
  assign m_nrz_pcomp = out_pcomp_q;

  // ---------------------------------------------------------------------------
  // Sector status
  // ---------------------------------------------------------------------------
  wire [KKP_FLAGS-1:0] flags = ({{(KKP_FLAGS - 1) {1'b0}}, sect_illegal_q} << KKP_F_ILLEGAL) |
      ({{(KKP_FLAGS - 1) {1'b0}}, sect_aborted_q} << KKP_F_ABORTED) |
      ({{(KKP_FLAGS - 1) {1'b0}}, sect_fault_q} << KKP_F_WFAULT);
  wire sect_ok = !(sect_illegal_q || sect_aborted_q || sect_fault_q);

  assign wr_st_push = (frag_done || drop_done) && sect_last_q;
  assign wr_st_data = {KKP_ST_WRITE, sect_ok, 1'b0, flags, 4'd0, 12'd0, sect_lba_q};

endmodule
