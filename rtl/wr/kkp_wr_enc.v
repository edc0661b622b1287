// ============================================================================
// kkp_wr_enc.v : CRC, scrambler and LDPC encoder into the buffer
// ============================================================================

module kkp_wr_enc #(
    parameter integer RING_AW = 10
) (
    input wire clk,
    input wire rst_n,

    // formatter data
    input  wire        s_wdata_tvalid,
    output wire        s_wdata_tready,
    input  wire [63:0] s_wdata_tdata,

    // sector LBA from the framer
    input  wire        wr_lba_push,
    input  wire [31:0] wr_lba_data,
    output wire        wr_lba_room,

    // codeword buffer write side
    output reg                wr_ram_wen,
    output wire [RING_AW-1:0] wr_ram_waddr,
    output reg  [       63:0] wr_ram_wdata,
    output wire [RING_AW+1:0] wr_wptr,
    input  wire [RING_AW+1:0] wr_rptr,

    // sectors complete in the buffer
    output wire [3:0] wr_enc_sectors
);

  `include "kkp_defs.vh"
  // The encoder reads only the column table of the generated code table
  /* verilator lint_off UNUSEDPARAM */
  `include "kkp_ldpc_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = 64;
  localparam integer SLOT_W = KKP_LDPC_COL_SLOT_W;
  localparam integer COL_TAB_W = 3 * SLOT_W;
  localparam integer ACC_W = KKP_ROWS * KKP_Z;

  localparam [9:0] USER_WORDS = 10'd512;
  localparam [9:0] INFO_LAST = 10'd515;
  localparam [9:0] SECT_LAST = 10'd575;
  localparam [6:0] SEED_STEPS_LAST = 7'd127;
  localparam [2:0] COL_WORD_LAST = 3'd5;
  localparam [6:0] COL_IDX_LAST = 7'd85;
  localparam integer SEED_BITS = 256;

  localparam [RING_AW+1:0] ROOM_LEVEL = (1 << RING_AW) - 4;

  localparam [1:0] ST_INFO = 2'd0;
  localparam [1:0] ST_CRC = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_PAR = 2'd3;

  // ---------------------------------------------------------------------------
  // CRC and scrambler steps
  // ---------------------------------------------------------------------------
  function [31:0] crc_word;
    input [31:0] state;
    input [63:0] data;
    integer j;
    reg feedback;
    begin
      crc_word = state;
      for (j = 0; j < WORD_W; j = j + 1) begin
        feedback = crc_word[31] ^ data[j];
        crc_word = {crc_word[30:0], 1'b0} ^ (feedback ? KKP_CRC_POLY : 32'd0);
      end
    end
  endfunction

  // The seed passes the zero bits of the sector in 128 steps of 256. With A
  // the register's one-bit update, A^n e0 is A^(n-j) ej, so column j of
  // A^256 is A^(256+j) e0. Row k of the result (bits 32k to 32k+31) is the
  // mask of new bit k over the old register.
  function [32*32-1:0] crc_zeros_rows;
    input integer steps;
    reg     [31:0] u;
    integer        n;
    integer        k;
    begin
      crc_zeros_rows = {32 * 32{1'b0}};
      u = 32'd1;
      for (n = 1; n < steps + 32; n = n + 1) begin
        u = {u[30:0], 1'b0} ^ (u[31] ? KKP_CRC_POLY : 32'd0);
        if (n >= steps) begin
          for (k = 0; k < 32; k = k + 1) crc_zeros_rows[k*32+n-steps] = u[k];
        end
      end
    end
  endfunction

  localparam [32*32-1:0] SEED_ROWS = crc_zeros_rows(SEED_BITS);

  // History bit k is s[i-1-k]; the new bit is s[i-18] ^ s[i-23]
  function [22+WORD_W:0] scramble_step;
    input [22:0] history;
    integer j;
    reg [22:0] state;
    reg [WORD_W-1:0] bits;
    begin
      state = history;
      bits  = {WORD_W{1'b0}};
      for (j = 0; j < WORD_W; j = j + 1) begin
        bits[j] = state[17] ^ state[22];
        state   = {state[21:0], bits[j]};
      end
      scramble_step = {state, bits};
    end
  endfunction

  function [31:0] reverse32;
    input [31:0] value;
    integer j;
    begin
      for (j = 0; j < 32; j = j + 1) reverse32[j] = value[31-j];
    end
  endfunction

  // Element m of the result is element (m + a) mod Z of the input
  function [KKP_Z-1:0] rotate_a;
    input [KKP_Z-1:0] column;
    integer m;
    integer source;
    begin
      for (m = 0; m < KKP_Z; m = m + 1) begin
        source = m + KKP_LDPC_SHIFT_A;
        if (source >= KKP_Z) source = source - KKP_Z;
        rotate_a[m] = column[source];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg  [             1:0] state_q;
  reg  [             9:0] beats_q;
  reg  [             9:0] widx_q;
  reg  [     RING_AW+1:0] wptr_q;
  reg  [             3:0] sectors_q;
  reg                     wr_vld_s1;
  reg  [            63:0] wr_beat_s1;
  reg  [            22:0] scr_q;
  reg  [            31:0] crc_q;

  // seed
  wire                    lba_vld;
  wire [            31:0] lba_head;
  reg  [            31:0] seed_q;
  reg  [             6:0] seed_step_q;
  reg                     seed_run_q;
  reg                     seed_done_q;

  // columns and accumulators
  reg  [KKP_Z-WORD_W-1:0] col_q;
  reg  [             2:0] col_word_q;
  reg  [             6:0] col_idx_q;
  reg  [       KKP_Z-1:0] hold_q;
  reg  [   COL_TAB_W-1:0] tab_q;
  reg  [             1:0] slot_q;
  reg  [       ACC_W-1:0] acc_q;

  // parity
  reg  [       KKP_Z-1:0] par_q;
  reg  [       KKP_Z-1:0] p0_q;
  reg  [             3:0] par_col_q;
  reg  [             2:0] par_word_q;

  // The read pointer may run ahead of the writes when the framer skips a
  // dropped sector, so the fill level is signed.
  wire [     RING_AW+1:0] used = wptr_q - wr_rptr;
  wire                    behind = used[RING_AW+1];
  wire                    room = behind || !used[RING_AW];
  wire                    beat_room = behind || (used < ROOM_LEVEL);
  wire [     22+WORD_W:0] scr_next = scramble_step(scr_q);
  wire [      WORD_W-1:0] scr_bits = scr_next[WORD_W-1:0];

  // Ready is a register. It is decided a cycle early with a margin of two
  // words, which covers the write of that cycle and of the beat taken in it.
  reg                     tready_q;
  wire                    beat_take = s_wdata_tvalid && tready_q;
  wire [             9:0] beats_next = beats_q + {9'd0, beat_take};

  assign s_wdata_tready = tready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tready_q <= 1'b0;
    else tready_q <= (state_q == ST_INFO) && (beats_next < USER_WORDS) && beat_room;
  end
  assign wr_wptr        = wptr_q;
  assign wr_enc_sectors = sectors_q;
  assign wr_ram_waddr   = wptr_q[RING_AW-1:0];


  // ---------------------------------------------------------------------------
  // Word to the buffer
  // ---------------------------------------------------------------------------
  reg [WORD_W-1:0] par_word;

  always @(*) begin
    case (par_word_q)
      3'd0:    par_word = par_q[0+:WORD_W];
      3'd1:    par_word = par_q[WORD_W+:WORD_W];
      3'd2:    par_word = par_q[2*WORD_W+:WORD_W];
      3'd3:    par_word = par_q[3*WORD_W+:WORD_W];
      3'd4:    par_word = par_q[4*WORD_W+:WORD_W];
      default: par_word = par_q[5*WORD_W+:WORD_W];
    endcase
  end

  wire crc_word_ready = (widx_q != USER_WORDS) || seed_done_q;
  wire [31:0] crc_value = crc_q ^ seed_q;

  always @(*) begin
    wr_ram_wen   = 1'b0;
    wr_ram_wdata = 64'd0;
    case (state_q)
      ST_INFO: begin
        wr_ram_wen   = wr_vld_s1;
        wr_ram_wdata = wr_beat_s1 ^ scr_bits;
      end
      ST_CRC: begin
        wr_ram_wen   = room && crc_word_ready;
        wr_ram_wdata = scr_bits ^ ((widx_q == USER_WORDS) ? {32'd0, reverse32(crc_value)} : 64'd0);
      end
      ST_PAR: begin
        wr_ram_wen   = room;
        wr_ram_wdata = par_word;
      end
      default: begin
        wr_ram_wen   = 1'b0;
        wr_ram_wdata = 64'd0;
      end
    endcase
  end

  wire info_write = wr_ram_wen && (state_q != ST_PAR);
  wire col_full = info_write && (col_word_q == COL_WORD_LAST);

  // ---------------------------------------------------------------------------
  // Sector sequence
  // ---------------------------------------------------------------------------
  wire rot_idle;
  wire sector_end = (state_q == ST_PAR) && wr_ram_wen && (widx_q == SECT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_INFO;
      beats_q    <= 10'd0;
      widx_q     <= 10'd0;
      wptr_q     <= {(RING_AW + 2) {1'b0}};
      sectors_q  <= 4'd0;
      wr_vld_s1  <= 1'b0;
      wr_beat_s1 <= 64'd0;
      scr_q      <= KKP_SCR_SEED;
      crc_q      <= 32'd0;
    end else begin
      wr_vld_s1 <= beat_take;
      if (beat_take) begin
        wr_beat_s1 <= s_wdata_tdata;
        beats_q    <= beats_q + 10'd1;
      end
      if (wr_vld_s1) begin
        crc_q <= crc_word(crc_q, wr_beat_s1);
      end

      if (wr_ram_wen) begin
        wptr_q <= wptr_q + 1'b1;
        widx_q <= widx_q + 10'd1;
      end
      if (info_write) begin
        scr_q <= scr_next[22+WORD_W:WORD_W];
      end

      case (state_q)
        ST_INFO: begin
          if (wr_ram_wen && (widx_q == USER_WORDS - 10'd1)) state_q <= ST_CRC;
        end
        ST_CRC: begin
          if (wr_ram_wen && (widx_q == INFO_LAST)) state_q <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (rot_idle) state_q <= ST_PAR;
        end
        default: begin
          if (sector_end) begin
            sectors_q <= sectors_q + 4'd1;
            state_q <= ST_INFO;
            beats_q <= 10'd0;
            widx_q <= 10'd0;
            scr_q <= KKP_SCR_SEED;
            crc_q <= 32'd0;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Seed of the CRC
  // ---------------------------------------------------------------------------
  wire seed_use = (state_q == ST_CRC) && wr_ram_wen && (widx_q == USER_WORDS);
  wire seed_load = lba_vld && !seed_run_q && !seed_done_q;

  // The framer can be one sector ahead of the encoder, so two LBAs may wait
  /* verilator lint_off UNUSEDSIGNAL */  // the ready of the queue is used, not its level
  wire [1:0] lba_level;
  /* verilator lint_on UNUSEDSIGNAL */

  kkp_fifo #(
      .WIDTH(32),
      .DEPTH(2)
  ) u_lba (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (wr_lba_push),
      .in_rdy  (wr_lba_room),
      .in_data (wr_lba_data),
      .out_vld (lba_vld),
      .out_rdy (seed_load),
      .out_data(lba_head),
      .level   (lba_level)
  );

  // Each bit is an XOR of at most 32 register bits
  wire [31:0] seed_zeros;

  genvar k;
  generate
    for (k = 0; k < 32; k = k + 1) begin : g_seed
      assign seed_zeros[k] = ^(SEED_ROWS[k*32+:32] & seed_q);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q      <= 32'd0;
      seed_step_q <= 7'd0;
      seed_run_q  <= 1'b0;
      seed_done_q <= 1'b0;
    end else begin
      if (seed_load) begin
        seed_q      <= ~lba_head;
        seed_step_q <= 7'd0;
        seed_run_q  <= 1'b1;
      end else if (seed_run_q) begin
        seed_q      <= seed_zeros;
        seed_step_q <= seed_step_q + 7'd1;
        if (seed_step_q == SEED_STEPS_LAST) begin
          seed_run_q  <= 1'b0;
          seed_done_q <= 1'b1;
        end
      end else if (seed_use) begin
        seed_done_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column assembly and rotation
  // ---------------------------------------------------------------------------
  reg [SLOT_W-1:0] slot_entry;

  always @(*) begin
    case (slot_q)
      2'd0:    slot_entry = tab_q[0+:SLOT_W];
      2'd1:    slot_entry = tab_q[SLOT_W+:SLOT_W];
      2'd2:    slot_entry = tab_q[2*SLOT_W+:SLOT_W];
      default: slot_entry = {SLOT_W{1'b0}};
    endcase
  end

  // Constant table lookup of the column being completed
  reg     [COL_TAB_W-1:0] col_entry;
  integer                 c;

  always @(*) begin
    col_entry = {COL_TAB_W{1'b0}};
    for (c = 0; c < KKP_INFO_COLS; c = c + 1) begin
      if (col_idx_q == c[6:0]) col_entry = KKP_LDPC_COLTAB[c*COL_TAB_W+:COL_TAB_W];
    end
  end
  wire             rot_issue = (slot_q != 2'd3) && slot_entry[SLOT_W-1];
  wire             rot_vld_s2;
  wire [KKP_Z-1:0] rot_col_s2;
  wire [      3:0] rot_row_s2;
  wire             rot_busy;

  assign rot_idle = (slot_q == 2'd3) && !rot_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_word_q <= 3'd0;
      col_idx_q  <= 7'd0;
      slot_q     <= 2'd3;
      tab_q      <= {COL_TAB_W{1'b0}};
    end else begin
      if (info_write) begin
        col_word_q <= col_full ? 3'd0 : col_word_q + 3'd1;
      end
      if (col_full) begin
        col_idx_q <= (col_idx_q == COL_IDX_LAST) ? 7'd0 : col_idx_q + 7'd1;
        tab_q     <= col_entry;
        slot_q    <= 2'd0;
      end else if (slot_q != 2'd3) begin
        slot_q <= slot_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (info_write && !col_full) begin
      col_q[col_word_q*WORD_W+:WORD_W] <= wr_ram_wdata;
    end
    if (col_full) begin
      hold_q <= {wr_ram_wdata, col_q};
    end
  end

  kkp_wr_rot #(
      .Z    (KKP_Z),
      .SW   (9),
      .TAG_W(4)
  ) u_rot (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_rot_vld   (rot_issue),
      .wr_rot_col   (hold_q),
      .wr_rot_shift (slot_entry[8:0]),
      .wr_rot_tag   (slot_entry[12:9]),
      .wr_rot_vld_s2(rot_vld_s2),
      .wr_rot_col_s2(rot_col_s2),
      .wr_rot_tag_s2(rot_row_s2),
      .wr_rot_busy  (rot_busy)
  );

  // ---------------------------------------------------------------------------
  // Accumulators and parity recursion
  // ---------------------------------------------------------------------------
  reg     [KKP_Z-1:0] lambda_sum;
  reg     [KKP_Z-1:0] par_next;
  reg     [KKP_Z-1:0] lambda_sel;
  integer             r;

  always @(*) begin
    lambda_sum = {KKP_Z{1'b0}};
    for (r = 0; r < KKP_ROWS; r = r + 1) begin
      lambda_sum = lambda_sum ^ acc_q[r*KKP_Z+:KKP_Z];
    end
  end

  always @(*) begin
    lambda_sel = {KKP_Z{1'b0}};
    for (r = 0; r < KKP_ROWS; r = r + 1) begin
      if (par_col_q == r[3:0]) lambda_sel = acc_q[r*KKP_Z+:KKP_Z];
    end
  end

  always @(*) begin
    if (par_col_q == 4'd0) begin
      par_next = acc_q[0+:KKP_Z] ^ rotate_a(p0_q);
    end else begin
      par_next = lambda_sel ^ par_q ^ ((par_col_q == 4'd5) ? p0_q : {KKP_Z{1'b0}});
    end
  end

  wire par_col_end = (state_q == ST_PAR) && wr_ram_wen && (par_word_q == COL_WORD_LAST);
  integer row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q      <= {ACC_W{1'b0}};
      par_q      <= {KKP_Z{1'b0}};
      p0_q       <= {KKP_Z{1'b0}};
      par_col_q  <= 4'd0;
      par_word_q <= 3'd0;
    end else begin
      if (rot_vld_s2) begin
        for (row = 0; row < KKP_ROWS; row = row + 1) begin
          if (rot_row_s2 == row[3:0]) begin
            acc_q[row*KKP_Z+:KKP_Z] <= acc_q[row*KKP_Z+:KKP_Z] ^ rot_col_s2;
          end
        end
      end

      if ((state_q == ST_DRAIN) && rot_idle) begin
        par_q      <= lambda_sum;
        p0_q       <= lambda_sum;
        par_col_q  <= 4'd0;
        par_word_q <= 3'd0;
      end else if ((state_q == ST_PAR) && wr_ram_wen) begin
        par_word_q <= par_col_end ? 3'd0 : par_word_q + 3'd1;
        if (par_col_end) begin
          par_col_q <= par_col_q + 4'd1;
          par_q     <= par_next;
        end
      end

      if (sector_end) begin
        acc_q <= {ACC_W{1'b0}};
      end
    end
  end

endmodule
