// ============================================================================
// kkp_smd.v : preamble and sync-mark detector with search windows
// ============================================================================

module kkp_smd #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    // packed decisions
    input wire             pk_vld,
    input wire [      3:0] pk_cnt,
    input wire [LANES-1:0] pk_dec,
    input wire             pk_sof,
    input wire             pk_eof,

    // registers
    /* verilator lint_off UNUSEDSIGNAL */  // reserved SM_CFG and SM_WIN bits are ignored
    input wire [31:0] cfg_sm_cfg,
    input wire [31:0] cfg_sm_win,
    /* verilator lint_on UNUSEDSIGNAL */

    // sync events
    output reg        sm_pre,
    output reg        sm_track,
    output reg        sm_align,
    output reg [15:0] sm_align_idx,
    output reg        sm_align_rec,
    output reg        sm_fail
);

  `include "kkp_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer MB = KKP_MARK_BITS;
  localparam integer HIST = MB - 1;
  localparam integer WIN = HIST + LANES;
  localparam integer IXW = KKP_BIDX_W;
  localparam integer XW = IXW + 1;
  localparam [3:0] LANES_CNT = LANES[3:0];

  localparam [XW-1:0] SM1_LO = 17'd31;
  localparam [XW-1:0] SM1_END = 17'd30;
  localparam [XW-1:0] SM2_LO = 17'd1087;
  localparam [XW-1:0] SM2_END = 17'd1086;
  localparam [IXW-1:0] SM2_BACK = 16'd1055;

  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_PRE = 2'd1;
  localparam [1:0] PH_SM1 = 2'd2;
  localparam [1:0] PH_SM2 = 2'd3;

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------
  wire    [     1:0] thr = (cfg_sm_cfg[1:0] == 2'd3) ? 2'd2 : cfg_sm_cfg[1:0];
  wire    [     7:0] run_len = (cfg_sm_cfg[15:8] == 8'd0) ? 8'd1 : cfg_sm_cfg[15:8];
  wire    [     9:0] win_pre = cfg_sm_win[9:0];
  wire    [     9:0] win_sm1 = cfg_sm_win[19:10];
  wire    [     9:0] win_sm2 = cfg_sm_win[29:20];

  // ---------------------------------------------------------------------------
  // Decision window and baud index
  // ---------------------------------------------------------------------------
  reg     [HIST-1:0] hist_d;
  wire    [ WIN-1:0] win_d = {pk_dec, hist_d};
  reg     [ IXW-1:0] next_idx;
  wire    [ IXW-1:0] base_idx = pk_sof ? {IXW{1'b0}} : next_idx;

  integer            hs;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_d   <= {HIST{1'b0}};
      next_idx <= {IXW{1'b0}};
    end else if (pk_vld && pk_cnt <= LANES_CNT) begin
      for (hs = 0; hs <= LANES; hs = hs + 1) begin
        if (pk_cnt == hs[3:0]) hist_d <= win_d[hs+:HIST];
      end
      next_idx <= base_idx + {{(IXW - 4) {1'b0}}, pk_cnt};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: mark errors and preamble pattern per offset
  // ---------------------------------------------------------------------------
  // Offset i ends a mark at index base+i, its first bit is window entry i.
  function [5:0] errors;
    input [MB-1:0] bits;
    input [MB-1:0] mark;
    integer eb;
    begin
      errors = 6'd0;
      for (eb = 0; eb < MB; eb = eb + 1) begin
        errors = errors + {5'd0, bits[eb] ^ mark[MB-1-eb]};
      end
    end
  endfunction

  reg [LANES-1:0] hit1;
  reg [LANES-1:0] hit2;
  reg [LANES-1:0] pat;
  integer ol;

  always @(*) begin
    for (ol = 0; ol < LANES; ol = ol + 1) begin
      hit1[ol] = errors(win_d[ol+:MB], KKP_SM1) <= {4'd0, thr};
      hit2[ol] = errors(win_d[ol+:MB], KKP_SM2) <= {4'd0, thr};
      pat[ol]  = (win_d[HIST+ol] != win_d[HIST+ol-2]) && (base_idx + ol[IXW-1:0] >= 16'd2);
    end
  end

  reg             vld_s1;
  reg [      3:0] cnt_s1;
  reg [  IXW-1:0] base_s1;
  reg             sof_s1;
  reg             eof_s1;
  reg [LANES-1:0] hit1_s1;
  reg [LANES-1:0] hit2_s1;
  reg [LANES-1:0] pat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1  <= 1'b0;
      cnt_s1  <= 4'd0;
      base_s1 <= {IXW{1'b0}};
      sof_s1  <= 1'b0;
      eof_s1  <= 1'b0;
      hit1_s1 <= {LANES{1'b0}};
      hit2_s1 <= {LANES{1'b0}};
      pat_s1  <= {LANES{1'b0}};
    end else begin
      vld_s1  <= pk_vld;
      cnt_s1  <= pk_cnt;
      base_s1 <= base_idx;
      sof_s1  <= pk_vld & pk_sof;
      eof_s1  <= pk_vld & pk_eof;
      hit1_s1 <= hit1;
      hit2_s1 <= hit2;
      pat_s1  <= pat;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: preamble run, windows, phase
  // ---------------------------------------------------------------------------
  reg     [    1:0] phase_q;
  reg               track_q;
  reg     [    7:0] run_q;
  reg     [ XW-1:0] lo1_q;
  reg     [ XW-1:0] end1_q;
  reg     [ XW-1:0] lo2_q;
  reg     [ XW-1:0] end2_q;

  reg     [    7:0] run;
  reg     [    7:0] run_end;
  reg               pre_found;
  reg     [IXW-1:0] pre_idx;
  reg               sm1_found;
  reg     [IXW-1:0] sm1_idx;
  reg               sm2_found;
  reg     [IXW-1:0] sm2_idx;
  reg     [ XW-1:0] lane_idx;
  reg     [ XW-1:0] group_end;
  integer           sl;

  always @(*) begin
    run       = sof_s1 ? 8'd0 : run_q;
    run_end   = run;
    pre_found = 1'b0;
    pre_idx   = {IXW{1'b0}};
    sm1_found = 1'b0;
    sm1_idx   = {IXW{1'b0}};
    sm2_found = 1'b0;
    sm2_idx   = {IXW{1'b0}};
    group_end = {1'b0, base_s1} + {{(XW - 4) {1'b0}}, cnt_s1};
    for (sl = 0; sl < LANES; sl = sl + 1) begin
      lane_idx = {1'b0, base_s1} + sl[XW-1:0];
      if (sl[3:0] < cnt_s1) begin
        if (!pat_s1[sl]) begin
          run = 8'd0;
        end else if (run != 8'hFF) begin
          run = run + 8'd1;
        end
        run_end = run;
        if (!pre_found && run >= run_len && lane_idx < {7'd0, win_pre}) begin
          pre_found = 1'b1;
          pre_idx   = lane_idx[IXW-1:0];
        end
        if (!sm1_found && hit1_s1[sl] && lane_idx >= lo1_q && lane_idx <= end1_q) begin
          sm1_found = 1'b1;
          sm1_idx   = lane_idx[IXW-1:0];
        end
        if (!sm2_found && hit2_s1[sl] && lane_idx >= lo2_q && lane_idx <= end2_q) begin
          sm2_found = 1'b1;
          sm2_idx   = lane_idx[IXW-1:0];
        end
      end
    end
  end

  reg [    1:0] phase_next;
  reg           track_next;
  reg           ev_pre;
  reg           ev_track;
  reg           ev_align;
  reg           ev_rec;
  reg           ev_fail;
  reg [IXW-1:0] ev_idx;
  reg [    1:0] phase_now;
  reg           track_now;

  always @(*) begin
    phase_now  = sof_s1 ? PH_PRE : phase_q;
    track_now  = sof_s1 ? 1'b0 : track_q;
    phase_next = phase_now;
    ev_pre     = 1'b0;
    ev_track   = 1'b0;
    ev_align   = 1'b0;
    ev_rec     = 1'b0;
    ev_fail    = 1'b0;
    ev_idx     = {IXW{1'b0}};

    case (phase_now)
      PH_PRE: begin
        if (pre_found) begin
          ev_pre     = 1'b1;
          phase_next = PH_SM1;
        end else if (group_end >= {7'd0, win_pre}) begin
          ev_fail    = 1'b1;
          ev_track   = 1'b1;
          phase_next = PH_IDLE;
        end
      end
      PH_SM1: begin
        if (sm1_found) begin
          ev_track   = 1'b1;
          ev_align   = 1'b1;
          ev_idx     = sm1_idx + 16'd1;
          phase_next = PH_IDLE;
        end else if (group_end > end1_q) begin
          ev_track   = 1'b1;
          phase_next = PH_SM2;
        end
      end
      PH_SM2: begin
        if (sm2_found) begin
          ev_align   = 1'b1;
          ev_rec     = 1'b1;
          ev_idx     = sm2_idx - SM2_BACK;
          phase_next = PH_IDLE;
        end else if (group_end > end2_q) begin
          ev_fail    = 1'b1;
          phase_next = PH_IDLE;
        end
      end
      default: begin
        phase_next = PH_IDLE;
      end
    endcase

    // Fragment end closes any open search
    if (eof_s1 && phase_next != PH_IDLE) begin
      ev_fail    = 1'b1;
      ev_track   = ev_track | ~track_now;
      phase_next = PH_IDLE;
    end
    track_next = track_now | ev_track;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PH_IDLE;
      track_q      <= 1'b0;
      run_q        <= 8'd0;
      lo1_q        <= {XW{1'b0}};
      end1_q       <= {XW{1'b0}};
      lo2_q        <= {XW{1'b0}};
      end2_q       <= {XW{1'b0}};
      sm_pre       <= 1'b0;
      sm_track     <= 1'b0;
      sm_align     <= 1'b0;
      sm_align_idx <= {IXW{1'b0}};
      sm_align_rec <= 1'b0;
      sm_fail      <= 1'b0;
    end else begin
      sm_pre   <= 1'b0;
      sm_track <= 1'b0;
      sm_align <= 1'b0;
      sm_fail  <= 1'b0;
      if (vld_s1) begin
        phase_q  <= phase_next;
        track_q  <= track_next;
        run_q    <= run_end;
        sm_pre   <= ev_pre;
        sm_track <= ev_track;
        sm_align <= ev_align;
        sm_fail  <= ev_fail;
        if (ev_align) begin
          sm_align_idx <= ev_idx;
          sm_align_rec <= ev_rec;
        end
        if (ev_pre) begin
          lo1_q  <= {1'b0, pre_idx} + SM1_LO;
          end1_q <= {1'b0, pre_idx} + SM1_END + {7'd0, win_sm1};
          lo2_q  <= {1'b0, pre_idx} + SM2_LO;
          end2_q <= {1'b0, pre_idx} + SM2_END + {7'd0, win_sm2};
        end
      end
    end
  end

endmodule
