// ============================================================================
// kkp_ctrl_cmd.v : command parser, queues, dispatch and gates
// ============================================================================

module kkp_ctrl_cmd #(
    parameter integer QDEPTH  = 8,
    parameter integer SQDEPTH = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    // Command stream
    input  wire         s_cmd_tvalid,
    output wire         s_cmd_tready,
    input  wire [ 63:0] s_cmd_tdata,
    // Gates from the formatter
    input  wire         rd_gate,
    input  wire         wr_gate,
    input  wire         servo_gate,
    // Read path
    output reg          ctl_rd_gate,
    output reg          ctl_rd_cmd_first,
    output reg  [255:0] ctl_zone,
    output reg  [ 23:0] ctl_ratio,
    output wire         ctl_fd_vld,
    input  wire         ctl_fd_rdy,
    output wire [ 79:0] ctl_fd_data,
    // Write path
    output reg          ctl_wr_gate,
    output reg          ctl_wr_cmd_first,
    output wire         ctl_wd_vld,
    input  wire         ctl_wd_rdy,
    output wire [ 63:0] ctl_wd_data,
    // Servo demodulator
    output reg          ctl_sv_gate,
    output wire         ctl_sv_level,
    output reg          ctl_sv_cmd_vld,
    input  wire         ctl_sv_cmd_rdy,
    output reg  [ 15:0] ctl_sv_cmd_wedge,
    // Zone table read for dispatch
    output wire         zone_req,
    output wire [  5:0] zone_idx,
    input  wire [255:0] zone_rdata,
    input  wire         zone_ok,
    input  wire [ 23:0] zone_ratio,
    // Status order to the status merge
    output wire         ord_vld,
    output wire         ord_write,
    output wire [  8:0] ord_count,
    input  wire         ord_pop,
    output wire         ord_zero_done,
    // Firmware controls
    input  wire         abort_req,
    input  wire [ 31:0] timeout_cycles,
    // Events and state for the register file
    output reg  [  1:0] ev_gate_rw,
    output reg          ev_gate_servo,
    output reg          ev_cmd_illegal,
    output reg          ev_opcode,
    output reg          ev_timeout,
    output reg          ev_aborted_sector,
    output reg          ev_abort_done,
    output wire [  3:0] st_outstanding,
    output wire [  3:0] st_queued,
    output wire [  2:0] st_servo,
    output wire         st_active,
    output wire         st_active_write,
    output wire         st_aborting
);

  /* verilator lint_off UNUSEDPARAM */  // shared constant files, only some of them are used here
  `include "kkp_defs.vh"
  `include "kkp_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QLEVEL_W = $clog2(QDEPTH + 1);
  localparam integer SLEVEL_W = $clog2(SQDEPTH + 1);
  localparam integer CMD_W = 88;
  localparam integer ORD_W = 10;
  localparam [QLEVEL_W:0] QLIMIT = QDEPTH[QLEVEL_W:0];
  localparam [SLEVEL_W:0] SLIMIT = SQDEPTH[SLEVEL_W:0];

  // Zone entry shown after reset and kept across commands with an invalid
  // entry, so that the read path never runs on an illegal step.
  localparam [255:0] ZONE_IDLE = {224'd0, 4'd0, 4'd1, KKP_STEP_MAX};

  // Descriptor fields
  localparam integer D_SBYTES_LSB = 32;
  localparam integer D_SPLIT = 45;
  localparam integer D_SECOND = 46;
  localparam integer D_DISCARD = 47;
  localparam integer D_NOCAP = 48;
  localparam integer D_ILLEGAL = 49;
  localparam integer D_ABORTED = 50;
  localparam integer D_BUDGET_LSB = 51;
  localparam integer D_CMD_FIRST = 55;
  localparam integer D_KEEP = 56;
  localparam integer D_AVG = 57;
  localparam integer D_WEVENT = 58;
  localparam integer D_RSVD_LSB = 59;
  localparam integer D_LBA_HI_LSB = 64;
  localparam integer FD_W = 80;
  localparam integer WD_W = 64;

  // ===========================================================================
  // Command parser
  // ===========================================================================
  reg                 second_q;
  reg  [        63:0] first_q;
  reg                 tready_q;
  wire                take;
  wire [         3:0] word_op;
  wire                word_rw;
  wire                word_servo;

  wire                cmdq_push;
  /* verilator lint_off UNUSEDSIGNAL */  // queue space is promised by s_cmd_tready and asserted in the checker
  wire                cmdq_in_rdy;
  wire                ordq_in_rdy;
  wire                svq_in_rdy;
  wire [         2:0] fdq_level;
  wire [         2:0] wdq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   CMD_W-1:0] cmdq_in;
  wire                cmdq_vld;
  wire                cmdq_pop;
  wire [   CMD_W-1:0] cmdq_out;
  wire [QLEVEL_W-1:0] cmdq_level;

  wire [   ORD_W-1:0] ordq_out;
  wire [QLEVEL_W-1:0] ordq_level;

  wire                svq_push;
  wire                svq_vld;
  wire                svq_pop;
  wire [        15:0] svq_out;
  wire [SLEVEL_W-1:0] svq_level;

  wire [  QLEVEL_W:0] ord_level_next;
  wire [  SLEVEL_W:0] sv_level_next;
  wire                second_next;

  assign take = s_cmd_tvalid && tready_q;
  assign word_op = s_cmd_tdata[KKP_C_OP_LSB+:4];
  assign word_rw = (word_op == KKP_OP_READ) || (word_op == KKP_OP_WRITE);
  assign word_servo = (word_op == KKP_OP_SERVO);

  assign cmdq_push = take && second_q;
  assign svq_push = take && !second_q && word_servo;

  // Queued command: write, zone, count, split, split sector, split bytes,
  // keep, avg, LBA
  assign cmdq_in = {
    (first_q[KKP_C_OP_LSB+:4] == KKP_OP_WRITE),
    first_q[KKP_C_ZONE_LSB+:6],
    first_q[KKP_C_COUNT_LSB+:9],
    first_q[KKP_C_SPLIT],
    first_q[KKP_C_SSECT_LSB+:8],
    first_q[KKP_C_SBYTE_LSB+:13],
    first_q[KKP_C_KEEP],
    first_q[KKP_C_AVG],
    s_cmd_tdata[47:0]
  };

  assign second_next = take ? (!second_q && word_rw) : second_q;
  assign ord_level_next = {1'b0, ordq_level} + {{QLEVEL_W{1'b0}}, cmdq_push} -
      {{QLEVEL_W{1'b0}}, ord_pop};
  assign sv_level_next  = {1'b0, svq_level} + {{SLEVEL_W{1'b0}}, svq_push} -
      {{SLEVEL_W{1'b0}}, svq_pop};

  // Ready for a first word needs servo queue space, so a servo command is
  // never held. A second word waits only beyond the outstanding limit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q  <= 1'b0;
      tready_q  <= 1'b0;
      ev_opcode <= 1'b0;
    end else begin
      second_q  <= second_next;
      tready_q  <= second_next ? (ord_level_next < QLIMIT) : (sv_level_next < SLIMIT);
      ev_opcode <= take && !second_q && !word_rw && !word_servo;
    end
  end

  always @(posedge clk) begin
    if (take && !second_q) begin
      first_q <= s_cmd_tdata;
    end
  end

  assign s_cmd_tready = tready_q;

  // ===========================================================================
  // Queues
  // ===========================================================================
  kkp_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(QDEPTH)
  ) u_cmdq (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (cmdq_push),
      .in_rdy  (cmdq_in_rdy),
      .in_data (cmdq_in),
      .out_vld (cmdq_vld),
      .out_rdy (cmdq_pop),
      .out_data(cmdq_out),
      .level   (cmdq_level)
  );

  // Status order: one entry per read or write until its last status leaves
  kkp_fifo #(
      .WIDTH(ORD_W),
      .DEPTH(QDEPTH)
  ) u_ordq (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (cmdq_push),
      .in_rdy  (ordq_in_rdy),
      .in_data ({cmdq_in[CMD_W-1], cmdq_in[CMD_W-8-:9]}),
      .out_vld (ord_vld),
      .out_rdy (ord_pop),
      .out_data(ordq_out),
      .level   (ordq_level)
  );

  assign ord_write = ordq_out[9];
  assign ord_count = ordq_out[8:0];

  kkp_fifo #(
      .WIDTH(16),
      .DEPTH(SQDEPTH)
  ) u_svq (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (svq_push),
      .in_rdy  (svq_in_rdy),
      .in_data (s_cmd_tdata[KKP_C_WEDGE_LSB+:16]),
      .out_vld (svq_vld),
      .out_rdy (svq_pop),
      .out_data(svq_out),
      .level   (svq_level)
  );

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  reg                 disp_busy_q;
  reg                 disp_abort_q;
  /* verilator lint_off UNUSEDSIGNAL */  // zone is read at the queue head
  reg  [   CMD_W-1:0] disp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                 abort_pending_q;
  reg  [QLEVEL_W-1:0] abort_left_q;
  reg                 aborting_q;

  reg                 cur_valid_q;
  reg                 cur_write_q;
  reg                 cur_illegal_q;
  reg                 cur_abort_q;
  reg  [         8:0] cur_count_q;
  reg                 cur_split_q;
  reg  [         7:0] cur_ssect_q;
  reg  [        12:0] cur_sbytes_q;
  reg                 cur_keep_q;
  reg                 cur_avg_q;
  reg  [        47:0] cur_lba_q;
  reg  [         3:0] cur_budget_q;
  reg  [         8:0] cur_sector_q;
  reg                 cur_second_q;
  reg                 cur_first_q;

  wire                can_dispatch;
  wire                disp_write;
  wire [         8:0] disp_count;
  wire                disp_split;
  wire [         7:0] disp_ssect;
  wire [        12:0] disp_sbytes;
  wire                disp_keep;
  wire                disp_avg;
  wire                disp_illegal;

  assign can_dispatch = cmdq_vld && !cur_valid_q && !disp_busy_q && !abort_pending_q;
  assign cmdq_pop = can_dispatch;
  assign zone_req = can_dispatch;
  assign zone_idx = cmdq_out[CMD_W-2-:6];

  assign disp_write = disp_q[87];
  assign disp_count = disp_q[80:72];
  assign disp_split = disp_q[71];
  assign disp_ssect = disp_q[70:63];
  assign disp_sbytes = disp_q[62:50];

  // A write ignores keep and avg
  assign disp_keep = disp_q[49] && !disp_write;
  assign disp_avg = disp_q[48] && !disp_write;

  assign disp_illegal = !zone_ok || (disp_count == 9'd0) || (disp_count > 9'd256) ||
      (disp_split && (({1'b0, disp_ssect} >= disp_count) ||
                      (disp_sbytes < KKP_SPLIT_MIN[12:0]) ||
                      (disp_sbytes > KKP_SPLIT_MAX[12:0]))) ||
      ((disp_keep || disp_avg) && (disp_count != 9'd1));

  // ===========================================================================
  // Active command and fragments
  // ===========================================================================
  reg         rd_gate_q;
  reg         wr_gate_q;
  reg         servo_gate_q;
  reg  [31:0] wait_q;

  wire [ 8:0] split_target;
  wire        split_here;
  wire        frags_left;
  wire        in_frag;
  wire        rd_rise;
  wire        wr_rise;
  wire        sv_rise;
  wire        rd_claim;
  wire        wr_claim;
  wire        claim;
  wire        abort_emit;
  wire        desc_push;
  wire        last_sector_step;
  wire        waiting;
  wire        timeout_fire;
  wire        fd_in_rdy;
  wire        wd_in_rdy;
  wire        desc_rdy;
  wire [47:0] desc_lba;
  wire [79:0] desc;
  wire        wevent_push;
  wire [79:0] wevent;
  wire        fdq_push;
  wire [79:0] fdq_in;
  wire        cur_end;

  assign split_target = ({1'b0, cur_ssect_q} < cur_count_q) ? {1'b0, cur_ssect_q} : cur_count_q - 9'd1;
  assign split_here = cur_split_q && (cur_sector_q == split_target);
  assign frags_left = cur_valid_q && (cur_sector_q != cur_count_q);
  assign in_frag = ctl_rd_gate || ctl_wr_gate;

  assign rd_rise = rd_gate && !rd_gate_q;
  assign wr_rise = wr_gate && !wr_gate_q;
  assign sv_rise = servo_gate && !servo_gate_q;
  assign ctl_sv_level = servo_gate_q;

  assign rd_claim = rd_rise && frags_left && !cur_write_q && !cur_abort_q && !in_frag;
  assign wr_claim = wr_rise && frags_left && cur_write_q && !cur_abort_q && !in_frag;
  assign claim = rd_claim || wr_claim;

  assign desc_rdy = cur_write_q ? wd_in_rdy : fd_in_rdy;
  assign abort_emit = frags_left && cur_abort_q && desc_rdy;
  assign desc_push = claim || abort_emit;

  // An abort descriptor closes its sector. It is the second fragment of a
  // split sector only when the first fragment was already taken.
  assign last_sector_step = cur_abort_q || !split_here || cur_second_q;

  assign desc_lba = cur_lba_q + {39'd0, cur_sector_q};

  assign desc[31:0] = desc_lba[31:0];
  assign desc[D_SBYTES_LSB+:13] = (split_here && (!cur_abort_q || cur_second_q)) ? cur_sbytes_q : 13'd0;
  assign desc[D_SPLIT] = split_here && (!cur_abort_q || cur_second_q);
  assign desc[D_SECOND] = cur_second_q;
  assign desc[D_DISCARD] = cur_illegal_q && !cur_abort_q;
  assign desc[D_NOCAP] = cur_abort_q;
  assign desc[D_ILLEGAL] = cur_illegal_q;
  assign desc[D_ABORTED] = cur_abort_q;
  assign desc[D_BUDGET_LSB+:4] = cur_budget_q;
  assign desc[D_CMD_FIRST] = cur_first_q;
  assign desc[D_KEEP] = cur_keep_q;
  assign desc[D_AVG] = cur_avg_q;
  assign desc[D_WEVENT] = 1'b0;
  assign desc[D_LBA_HI_LSB-1:D_RSVD_LSB] = {(D_LBA_HI_LSB - D_RSVD_LSB) {1'b0}};
  assign desc[FD_W-1:D_LBA_HI_LSB] = desc_lba[47:32];

  // Write event to the sector buffer at the first fragment of each sector of
  // a legal write, so that the averaging store sees rewrites in command order
  assign wevent_push = wr_claim && !cur_illegal_q && !cur_second_q;
  assign wevent = {
    desc_lba[47:32],
    {(D_LBA_HI_LSB - D_WEVENT - 1) {1'b0}},
    1'b1,
    {(D_WEVENT - 32) {1'b0}},
    desc_lba[31:0]
  };

  assign fdq_push = (desc_push && !cur_write_q) || wevent_push;
  assign fdq_in = cur_write_q ? wevent : desc;

  assign cur_end = cur_valid_q && !frags_left && !in_frag;

  // Next-fragment timeout
  assign waiting = frags_left && !cur_abort_q && !in_frag && !claim;
  assign timeout_fire = waiting && (timeout_cycles != 32'd0) && ((wait_q + 32'd1) >= timeout_cycles);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gate_q    <= 1'b0;
      wr_gate_q    <= 1'b0;
      servo_gate_q <= 1'b0;
      wait_q       <= 32'd0;
    end else begin
      rd_gate_q    <= rd_gate;
      wr_gate_q    <= wr_gate;
      servo_gate_q <= servo_gate;
      wait_q       <= (waiting && !timeout_fire) ? wait_q + 32'd1 : 32'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_busy_q       <= 1'b0;
      disp_abort_q      <= 1'b0;
      abort_pending_q   <= 1'b0;
      abort_left_q      <= {QLEVEL_W{1'b0}};
      aborting_q        <= 1'b0;
      cur_valid_q       <= 1'b0;
      cur_write_q       <= 1'b0;
      cur_illegal_q     <= 1'b0;
      cur_abort_q       <= 1'b0;
      cur_count_q       <= 9'd0;
      cur_split_q       <= 1'b0;
      cur_ssect_q       <= 8'd0;
      cur_sbytes_q      <= 13'd0;
      cur_keep_q        <= 1'b0;
      cur_avg_q         <= 1'b0;
      cur_lba_q         <= 48'd0;
      cur_budget_q      <= 4'd0;
      cur_sector_q      <= 9'd0;
      cur_second_q      <= 1'b0;
      cur_first_q       <= 1'b0;
      ctl_zone          <= ZONE_IDLE;
      ctl_ratio         <= KKP_RATIO_MIN;
      ev_cmd_illegal    <= 1'b0;
      ev_timeout        <= 1'b0;
      ev_abort_done     <= 1'b0;
      ev_aborted_sector <= 1'b0;
    end else begin
      ev_cmd_illegal    <= 1'b0;
      ev_timeout        <= timeout_fire;
      ev_abort_done     <= 1'b0;
      ev_aborted_sector <= abort_emit;

      // Dispatch: zone entry read, then the command becomes active
      disp_busy_q       <= can_dispatch;
      if (can_dispatch) begin
        disp_abort_q <= (abort_left_q != {QLEVEL_W{1'b0}});
        if (abort_left_q != {QLEVEL_W{1'b0}}) begin
          abort_left_q <= abort_left_q - 1'b1;
        end
      end
      if (disp_busy_q) begin
        cur_valid_q    <= 1'b1;
        cur_write_q    <= disp_write;
        cur_illegal_q  <= disp_illegal;
        cur_abort_q    <= disp_abort_q;
        cur_count_q    <= disp_count;
        cur_split_q    <= disp_split;
        cur_ssect_q    <= disp_ssect;
        cur_sbytes_q   <= disp_sbytes;
        cur_keep_q     <= disp_keep;
        cur_avg_q      <= disp_avg;
        cur_lba_q      <= disp_q[47:0];
        cur_budget_q   <= zone_rdata[KKP_Z_BUDGET_LSB+:4];
        cur_sector_q   <= 9'd0;
        cur_second_q   <= 1'b0;
        cur_first_q    <= 1'b1;
        ev_cmd_illegal <= disp_illegal;
        if (zone_ok) begin
          ctl_zone  <= zone_rdata;
          ctl_ratio <= zone_ratio;
        end
      end

      // Fragment or abort descriptor
      if (desc_push) begin
        cur_first_q <= 1'b0;
        if (last_sector_step) begin
          cur_sector_q <= cur_sector_q + 9'd1;
          cur_second_q <= 1'b0;
        end else begin
          cur_second_q <= 1'b1;
        end
      end

      if (cur_end) begin
        cur_valid_q <= 1'b0;
        cur_abort_q <= 1'b0;
      end

      // Abort: the active command, then the commands queued at this moment
      if (timeout_fire || abort_req) begin
        abort_pending_q <= 1'b1;
      end else if (abort_pending_q && !disp_busy_q) begin
        abort_pending_q <= 1'b0;
        abort_left_q    <= cmdq_level;
        if (cur_valid_q && !cur_end) begin
          cur_abort_q <= 1'b1;
        end
        aborting_q <= (cur_valid_q && !cur_end) || (cmdq_level != {QLEVEL_W{1'b0}});
      end else if (aborting_q && (abort_left_q == {QLEVEL_W{1'b0}}) &&
                   !(disp_busy_q && disp_abort_q) && !(cur_valid_q && cur_abort_q)) begin
        aborting_q    <= 1'b0;
        ev_abort_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (can_dispatch) begin
      disp_q <= cmdq_out;
    end
  end

  // Count-zero commands dispatched and still in the status order. Such a
  // command leaves the order only after its dispatch, so that the command
  // queue never holds more entries than the order.
  reg  [QLEVEL_W-1:0] zero_done_q;
  wire                zero_disp;
  wire                zero_pop;

  assign zero_disp = disp_busy_q && (disp_count == 9'd0);
  assign zero_pop = ord_pop && (ord_count == 9'd0);
  assign ord_zero_done = (zero_done_q != {QLEVEL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_done_q <= {QLEVEL_W{1'b0}};
    end else if (zero_disp != zero_pop) begin
      zero_done_q <= zero_disp ? zero_done_q + 1'b1 : zero_done_q - 1'b1;
    end
  end

  // ===========================================================================
  // Gated gates
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rd_gate      <= 1'b0;
      ctl_rd_cmd_first <= 1'b0;
      ctl_wr_gate      <= 1'b0;
      ctl_wr_cmd_first <= 1'b0;
      ev_gate_rw       <= 2'd0;
    end else begin
      ctl_rd_gate      <= rd_gate && (ctl_rd_gate || rd_claim);
      ctl_rd_cmd_first <= rd_gate && (rd_claim ? cur_first_q : ctl_rd_cmd_first);
      ctl_wr_gate      <= wr_gate && (ctl_wr_gate || wr_claim);
      ctl_wr_cmd_first <= wr_gate && (wr_claim ? cur_first_q : ctl_wr_cmd_first);
      ev_gate_rw       <= {1'b0, rd_rise && !rd_claim} + {1'b0, wr_rise && !wr_claim};
    end
  end

  // ===========================================================================
  // Descriptor queues
  // ===========================================================================
  kkp_fifo #(
      .WIDTH(FD_W),
      .DEPTH(4)
  ) u_fdq (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (fdq_push),
      .in_rdy  (fd_in_rdy),
      .in_data (fdq_in),
      .out_vld (ctl_fd_vld),
      .out_rdy (ctl_fd_rdy),
      .out_data(ctl_fd_data),
      .level   (fdq_level)
  );

  kkp_fifo #(
      .WIDTH(WD_W),
      .DEPTH(4)
  ) u_wdq (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (desc_push && cur_write_q),
      .in_rdy  (wd_in_rdy),
      .in_data (desc[WD_W-1:0]),
      .out_vld (ctl_wd_vld),
      .out_rdy (ctl_wd_rdy),
      .out_data(ctl_wd_data),
      .level   (wdq_level)
  );

  // ===========================================================================
  // Servo commands
  // ===========================================================================
  wire sv_take;

  assign sv_take = sv_rise && svq_vld && !ctl_sv_cmd_vld;
  assign svq_pop = sv_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sv_gate      <= 1'b0;
      ctl_sv_cmd_vld   <= 1'b0;
      ctl_sv_cmd_wedge <= 16'd0;
      ev_gate_servo    <= 1'b0;
    end else begin
      ctl_sv_gate   <= servo_gate && (ctl_sv_gate || sv_take);
      ev_gate_servo <= sv_rise && !sv_take;
      if (sv_take) begin
        ctl_sv_cmd_vld   <= 1'b1;
        ctl_sv_cmd_wedge <= svq_out;
      end else if (ctl_sv_cmd_rdy) begin
        ctl_sv_cmd_vld <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  assign st_outstanding  = ordq_level;
  assign st_queued       = cmdq_level;
  assign st_servo        = svq_level;
  assign st_active       = cur_valid_q;
  assign st_active_write = cur_write_q && cur_valid_q;
  assign st_aborting     = aborting_q || abort_pending_q;

endmodule
