// ============================================================================
// kkp_servo_pes.v : PES normalization and servo result word
// ============================================================================

module kkp_servo_pes (
    input wire clk,
    input wire rst_n,

    // burst amplitudes
    input wire        amp_vld,
    input wire [ 1:0] amp_burst,
    input wire [25:0] amp,

    // wedge outcome
    input wire        inject,
    input wire        tok_missing,
    input wire [15:0] tok_wedge,
    input wire [15:0] tok_track,
    input wire [ 7:0] tok_conf,
    input wire        tok_low_conf,
    input wire        tok_last,

    output reg        word_vld,
    output reg [63:0] word,
    output reg        word_last
);

  `include "kkp_regs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer AW = 26;
  localparam integer DFW = AW + 1;
  localparam integer SW = AW + 2;
  localparam integer QW = 13;
  localparam integer TAG_W = 47;
  localparam [15:0] HALF_TRACK = 16'd2048;

  // ---------------------------------------------------------------------------
  // Amplitudes of bursts A to C
  // ---------------------------------------------------------------------------
  reg [AW-1:0] amp_a_q;
  reg [AW-1:0] amp_b_q;
  reg [AW-1:0] amp_c_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_a_q <= {AW{1'b0}};
      amp_b_q <= {AW{1'b0}};
      amp_c_q <= {AW{1'b0}};
    end else if (amp_vld) begin
      case (amp_burst)
        2'd0: amp_a_q <= amp;
        2'd1: amp_b_q <= amp;
        2'd2: amp_c_q <= amp;
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stage PS1: differences and sum
  // ---------------------------------------------------------------------------
  // Burst stripes alternate from track to track, so both differences change
  // sign on an odd track.
  reg                   ps1_vld;
  reg                   ps1_missing;
  reg         [   15:0] ps1_wedge;
  reg         [   15:0] ps1_track;
  reg         [    7:0] ps1_conf;
  reg                   ps1_low;
  reg                   ps1_last;
  reg signed  [DFW-1:0] ps1_n;
  reg signed  [DFW-1:0] ps1_m;
  reg         [ SW-1:0] ps1_s;
  wire signed [DFW-1:0] diff_ab;
  wire signed [DFW-1:0] diff_cd;
  wire        [ AW-1:0] amp_d;

  assign amp_d   = tok_missing ? {AW{1'b0}} : amp;
  assign diff_ab = $signed({1'b0, amp_a_q}) - $signed({1'b0, amp_b_q});
  assign diff_cd = $signed({1'b0, amp_c_q}) - $signed({1'b0, amp_d});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps1_vld     <= 1'b0;
      ps1_missing <= 1'b0;
      ps1_wedge   <= 16'd0;
      ps1_track   <= 16'd0;
      ps1_conf    <= 8'd0;
      ps1_low     <= 1'b0;
      ps1_last    <= 1'b0;
      ps1_n       <= {DFW{1'b0}};
      ps1_m       <= {DFW{1'b0}};
      ps1_s       <= {SW{1'b0}};
    end else begin
      ps1_vld     <= inject;
      ps1_missing <= tok_missing;
      ps1_wedge   <= tok_wedge;
      ps1_track   <= tok_track;
      ps1_conf    <= tok_conf;
      ps1_low     <= tok_low_conf;
      ps1_last    <= tok_last;
      ps1_n       <= tok_track[0] ? -diff_ab : diff_ab;
      ps1_m       <= tok_track[0] ? -diff_cd : diff_cd;
      ps1_s       <= {2'b00, amp_a_q} + {2'b00, amp_b_q} + {2'b00, amp_c_q} + {2'b00, amp_d};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage PS2: region and numerator
  // ---------------------------------------------------------------------------
  reg           ps2_vld;
  reg  [AW-1:0] ps2_num;
  reg  [SW-1:0] ps2_s;
  reg           ps2_region_m;
  reg           ps2_neg_n;
  reg           ps2_neg_m;
  reg  [  42:0] ps2_fields;
  wire [AW-1:0] abs_n;
  wire [AW-1:0] abs_m;

  // Both differences are within an amplitude of zero, so AW bits hold them
  assign abs_n = ps1_n[DFW-1] ? (~ps1_n[AW-1:0] + 1'b1) : ps1_n[AW-1:0];
  assign abs_m = ps1_m[DFW-1] ? (~ps1_m[AW-1:0] + 1'b1) : ps1_m[AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps2_vld      <= 1'b0;
      ps2_num      <= {AW{1'b0}};
      ps2_s        <= {SW{1'b0}};
      ps2_region_m <= 1'b0;
      ps2_neg_n    <= 1'b0;
      ps2_neg_m    <= 1'b0;
      ps2_fields   <= 43'd0;
    end else begin
      ps2_vld      <= ps1_vld;
      ps2_num      <= (abs_n > abs_m) ? abs_m : abs_n;
      ps2_s        <= ps1_s;
      ps2_region_m <= (abs_n > abs_m);
      ps2_neg_n    <= ps1_n[DFW-1];
      ps2_neg_m    <= ps1_m[DFW-1];
      ps2_fields   <= {ps1_last, ps1_missing, ps1_low, ps1_conf, ps1_track, ps1_wedge};
    end
  end

  // ---------------------------------------------------------------------------
  // Division
  // ---------------------------------------------------------------------------
  wire [     39:0] dividend;
  wire [     28:0] divisor;
  wire [TAG_W-1:0] div_tag_in;
  wire             div_vld;
  wire [   QW-1:0] quotient;
  wire [TAG_W-1:0] div_tag;

  assign dividend   = {1'b0, ps2_num, 13'd0} + {12'd0, ps2_s};
  assign divisor    = {ps2_s, 1'b0};
  assign div_tag_in = {ps2_fields, ps2_s == {SW{1'b0}}, ps2_region_m, ps2_neg_n,
                       ps2_neg_m};

  kkp_servo_div #(
      .TAG_W(TAG_W)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_vld      (ps2_vld),
      .in_dividend (dividend),
      .in_divisor  (divisor),
      .in_tag      (div_tag_in),
      .out_vld     (div_vld),
      .out_quotient(quotient),
      .out_tag     (div_tag)
  );

  // ---------------------------------------------------------------------------
  // Stage PS4: PES and result word
  // ---------------------------------------------------------------------------
  wire        last;
  wire        missing;
  wire        low_conf;
  wire [ 7:0] conf;
  wire [15:0] track;
  wire [15:0] wedge;
  wire        zero_sum;
  wire        region_m;
  wire        neg_n_out;
  wire        neg_m_out;
  wire [15:0] q_ext;
  wire [15:0] towards;
  wire [15:0] magnitude;
  wire [15:0] pes;

  assign {last, missing, low_conf, conf, track, wedge, zero_sum, region_m, neg_n_out,
          neg_m_out} = div_tag;
  assign q_ext = {3'd0, quotient};
  assign towards = neg_m_out ? (HALF_TRACK + q_ext) : (HALF_TRACK - q_ext);
  assign magnitude = region_m ? towards : q_ext;
  assign pes = (missing || zero_sum) ? 16'd0 : (neg_n_out ? -magnitude : magnitude);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_vld  <= 1'b0;
      word      <= 64'd0;
      word_last <= 1'b0;
    end else begin
      word_vld <= div_vld;
      word_last <= last;
      word[KKP_SVR_WEDGE_LSB+:16] <= wedge;
      word[KKP_SVR_TRACK_LSB+:16] <= missing ? 16'd0 : track;
      word[KKP_SVR_PES_LSB+:16] <= pes;
      word[KKP_SVR_CONF_LSB+:8] <= missing ? 8'd0 : conf;
      word[KKP_SVR_FLAGS_LSB+:8] <= {6'd0, !missing && low_conf, missing};
    end
  end

endmodule
