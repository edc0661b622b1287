// ============================================================================
// kkp_ctrl_stat.v : status merge and channel-quality statistics
// ============================================================================

module kkp_ctrl_stat (
    input  wire         clk,
    input  wire         rst_n,
    // Status order from the command parser
    input  wire         ord_vld,
    input  wire         ord_write,
    input  wire [  8:0] ord_count,
    output wire         ord_pop,
    input  wire         ord_zero_done,
    // Sector statuses
    input  wire         sb_stat_vld,
    output wire         sb_stat_rdy,
    input  wire [ 63:0] sb_stat_data,
    input  wire [  7:0] sb_stat_user,
    input  wire         wr_stat_vld,
    output wire         wr_stat_rdy,
    input  wire [ 63:0] wr_stat_data,
    output wire         m_stat_tvalid,
    input  wire         m_stat_tready,
    output wire [ 63:0] m_stat_tdata,
    output wire [  7:0] m_stat_tuser,
    // Equalizer error power
    input  wire         eq_mse_vld,
    input  wire [ 15:0] eq_mse,
    // Register file
    input  wire [ 15:0] snr_thr,
    input  wire         stat_clr,
    input  wire         stat_snap,
    output reg  [ 31:0] snap_ok,
    output reg  [ 31:0] snap_fail,
    output reg  [ 31:0] snap_snr,
    output wire [511:0] snap_hist,
    output reg          ev_fail
);

  /* verilator lint_off UNUSEDPARAM */  // shared constant file, only some of it is used here
  `include "kkp_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [15:0] SNR_NONE = 16'h7FFF;

  // ===========================================================================
  // Merge in command order
  // ===========================================================================
  reg  [ 8:0] taken_q;
  wire        out_in_rdy;
  wire        head_busy;
  wire        take_rd;
  wire        take_wr;
  wire        take;
  wire [63:0] take_data;
  wire [ 7:0] take_user;
  wire        head_last;
  /* verilator lint_off UNUSEDSIGNAL */  // output pair level is not needed
  wire [ 1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_busy   = ord_vld && (ord_count != 9'd0);
  assign sb_stat_rdy = head_busy && !ord_write && out_in_rdy;
  assign wr_stat_rdy = head_busy && ord_write && out_in_rdy;
  assign take_rd     = sb_stat_vld && sb_stat_rdy;
  assign take_wr     = wr_stat_vld && wr_stat_rdy;
  assign take        = take_rd || take_wr;
  assign take_data   = ord_write ? wr_stat_data : sb_stat_data;
  assign take_user   = ord_write ? 8'd0 : sb_stat_user;
  assign head_last   = (taken_q + 9'd1) == ord_count;

  // A command of count zero has no sector and leaves the order once dispatched
  assign ord_pop     = (ord_vld && (ord_count == 9'd0) && ord_zero_done) || (take && head_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 9'd0;
    end else if (take) begin
      taken_q <= head_last ? 9'd0 : taken_q + 9'd1;
    end
  end

  // Output register pair, so that no ready passes straight through
  kkp_fifo #(
      .WIDTH(72),
      .DEPTH(2)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (take),
      .in_rdy  (out_in_rdy),
      .in_data ({take_user, take_data}),
      .out_vld (m_stat_tvalid),
      .out_rdy (m_stat_tready),
      .out_data({m_stat_tuser, m_stat_tdata}),
      .level   (out_level)
  );

  // ===========================================================================
  // Sector counts and iteration histogram
  // ===========================================================================
  reg            count_vld_q;
  reg            count_ok_q;
  reg     [ 3:0] count_iter_q;
  reg     [31:0] ok_q;
  reg     [31:0] fail_q;
  reg     [31:0] hist_q       [0:15];
  reg     [31:0] snap_hist_q  [0:15];

  integer        bin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_vld_q  <= 1'b0;
      count_ok_q   <= 1'b0;
      count_iter_q <= 4'd0;
      ev_fail      <= 1'b0;
    end else begin
      count_vld_q  <= take_rd;
      count_ok_q   <= take_data[KKP_S_OK];
      count_iter_q <= take_data[KKP_S_ITER_LSB+:4];
      ev_fail      <= take && !take_data[KKP_S_OK];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_q   <= 32'd0;
      fail_q <= 32'd0;
      for (bin = 0; bin < 16; bin = bin + 1) begin
        hist_q[bin] <= 32'd0;
      end
    end else if (stat_clr) begin
      ok_q   <= 32'd0;
      fail_q <= 32'd0;
      for (bin = 0; bin < 16; bin = bin + 1) begin
        hist_q[bin] <= 32'd0;
      end
    end else if (count_vld_q) begin
      if (count_ok_q && (ok_q != 32'hFFFF_FFFF)) begin
        ok_q <= ok_q + 32'd1;
      end
      if (!count_ok_q && (fail_q != 32'hFFFF_FFFF)) begin
        fail_q <= fail_q + 32'd1;
      end
      if (hist_q[count_iter_q] != 32'hFFFF_FFFF) begin
        hist_q[count_iter_q] <= hist_q[count_iter_q] + 32'd1;
      end
    end
  end

  // ===========================================================================
  // SNR margin
  // ===========================================================================
  // log2 of the error power is the leading-one position with the next four
  // bits as a linear fraction (LSB 1/16). dB is 3 + 1/64 times that.
  reg                mse_vld_q;
  reg         [15:0] mse_q;
  reg         [ 3:0] lead;
  /* verilator lint_off UNUSEDSIGNAL */  // only the four bits below the leading one are kept
  reg         [15:0] mse_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [ 7:0] log2_q4;
  wire        [ 9:0] db_q4;
  wire signed [16:0] margin_wide;
  wire signed [15:0] margin;
  reg signed  [15:0] snr_last_q;
  reg signed  [15:0] snr_min_q;

  integer            bit_index;

  always @(*) begin
    lead = 4'd0;
    for (bit_index = 1; bit_index < 16; bit_index = bit_index + 1) begin
      if (mse_q[bit_index]) begin
        lead = bit_index[3:0];
      end
    end
    mse_norm = mse_q << (4'd15 - lead);
  end

  assign log2_q4 = {lead, mse_norm[14:11]};
  assign db_q4 = ({2'd0, log2_q4} << 1) + {2'd0, log2_q4} + {8'd0, log2_q4[7:6]};
  assign margin_wide = $signed({snr_thr[15], snr_thr}) - $signed({7'd0, db_q4});
  assign margin = (margin_wide < -17'sd32768) ? 16'sh8000 : $signed(margin_wide[15:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mse_vld_q  <= 1'b0;
      mse_q      <= 16'd0;
      snr_last_q <= 16'sd0;
      snr_min_q  <= SNR_NONE;
    end else begin
      mse_vld_q <= eq_mse_vld;
      if (eq_mse_vld) begin
        mse_q <= eq_mse;
      end
      if (stat_clr) begin
        snr_last_q <= 16'sd0;
        snr_min_q  <= SNR_NONE;
      end else if (mse_vld_q) begin
        snr_last_q <= margin;
        if (margin < snr_min_q) begin
          snr_min_q <= margin;
        end
      end
    end
  end

  // ===========================================================================
  // Snapshot
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_ok   <= 32'd0;
      snap_fail <= 32'd0;
      snap_snr  <= {SNR_NONE, 16'd0};
      for (bin = 0; bin < 16; bin = bin + 1) begin
        snap_hist_q[bin] <= 32'd0;
      end
    end else if (stat_snap) begin
      snap_ok   <= ok_q;
      snap_fail <= fail_q;
      snap_snr  <= {snr_min_q, snr_last_q};
      for (bin = 0; bin < 16; bin = bin + 1) begin
        snap_hist_q[bin] <= hist_q[bin];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_hist
      assign snap_hist[g*32+:32] = snap_hist_q[g];
    end
  endgenerate

endmodule
