// ============================================================================
// kkp_servo_rro.v : servo RRO mark search and value decisions
// ============================================================================

module kkp_servo_rro #(
    parameter integer LANES = 8
) (
    input wire clk,
    input wire rst_n,

    // symbol and dibit rows
    input wire [(56+LANES)*13-1:0] s_recent,
    input wire [             15:0] c2_base,
    input wire [     LANES*14-1:0] gd_dibit,
    input wire [             15:0] gd_base,

    // wedge progress
    input wire        start,
    input wire        start_open,
    input wire        load,
    input wire [15:0] position,
    input wire        servo_missing,
    input wire        gate_level,

    // fields latched with the command
    input wire [ 4:0] bits,
    input wire [15:0] threshold,
    input wire [11:0] win_start,
    input wire [11:0] win_end,
    input wire [ 7:0] pattern,
    input wire [ 7:0] conf_thr,
    input wire [15:0] wedge,

    output reg         open,
    output wire        ending,
    output wire        word_vld,
    output reg  [63:0] word
);

  `include "kkp_regs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer SW = 13;
  localparam integer PW = 15;
  localparam integer RW = 17;
  localparam integer CW = 18;
  localparam integer DW = 14;
  localparam integer MW = 13;
  localparam integer IW = 16;
  localparam integer VW = 16;
  localparam integer SYMBOL = 8;
  localparam integer MARK = 8;
  localparam integer GROUPS = 2;
  localparam integer TERMS = MARK / GROUPS;
  localparam integer SLOT_W = 6;
  // The servo gate is delayed to the stage at which the mark search and the
  // dibit decisions of the same row are known.
  localparam integer GATE_DELAY = 7;
  localparam [IW-1:0] NO_WINDOW = {IW{1'b1}};

  integer                          lane;
  integer                          group;
  integer                          index;

  // ---------------------------------------------------------------------------
  // Stage RC1: partial correlations
  // ---------------------------------------------------------------------------
  reg signed [             PW-1:0] partial  [0:LANES*GROUPS-1];
  reg signed [             PW-1:0] term;
  reg        [LANES*GROUPS*PW-1:0] rc1_part;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        partial[lane*GROUPS+group] = {PW{1'b0}};
        for (index = group * TERMS; index < group * TERMS + TERMS; index = index + 1) begin
          term = {
            {(PW - SW) {s_recent[(lane+SYMBOL*index)*SW+SW-1]}},
            s_recent[(lane+SYMBOL*index)*SW+:SW]
          };
          if (pattern[MARK-1-index]) begin
            partial[lane*GROUPS+group] = partial[lane*GROUPS+group] + term;
          end else begin
            partial[lane*GROUPS+group] = partial[lane*GROUPS+group] - term;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc1_part <= {LANES * GROUPS * PW{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (group = 0; group < GROUPS; group = group + 1) begin
          rc1_part[(lane*GROUPS+group)*PW+:PW] <= partial[lane*GROUPS+group];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage RC2: correlation, aligned with the servo mark's
  // ---------------------------------------------------------------------------
  reg signed [      RW-1:0] corr     [0:LANES-1];
  reg        [LANES*CW-1:0] rc2_corr;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      corr[lane] = {RW{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        corr[lane] = corr[lane] + {{(RW - PW) {rc1_part[(lane*GROUPS+group)*PW+PW-1]}},
                                   rc1_part[(lane*GROUPS+group)*PW+:PW]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc2_corr <= {LANES * CW{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        rc2_corr[lane*CW+:CW] <= {corr[lane][RW-1], corr[lane]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RRO mark search
  // ---------------------------------------------------------------------------
  // The window is empty until the servo mark places it, so that the search
  // stages hold nothing of the wedge's earlier fields when it opens.
  reg  [IW-1:0] rwin_start_q;
  reg  [IW-1:0] rwin_end_q;
  reg           search_q;
  reg  [IW-1:0] mark_q;
  reg           mark_vld_q;
  wire          mark_found;
  wire          mark_missing;
  wire [IW-1:0] mark_position;

  kkp_servo_mark #(
      .LANES(LANES)
  ) u_mark (
      .clk      (clk),
      .rst_n    (rst_n),
      .c2_corr  (rc2_corr),
      .c2_base  (c2_base),
      .win_start(rwin_start_q),
      .win_end  (rwin_end_q),
      .threshold(threshold),
      .start    (start),
      .searching(search_q),
      .found    (mark_found),
      .missing  (mark_missing),
      .position (mark_position)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwin_start_q <= NO_WINDOW;
      rwin_end_q   <= NO_WINDOW;
      search_q     <= 1'b0;
      mark_q       <= {IW{1'b0}};
      mark_vld_q   <= 1'b0;
    end else if (start) begin
      rwin_start_q <= NO_WINDOW;
      rwin_end_q   <= NO_WINDOW;
      search_q     <= 1'b0;
      mark_vld_q   <= 1'b0;
    end else begin
      if (load) begin
        rwin_start_q <= position + {4'd0, win_start};
        rwin_end_q   <= position + {4'd0, win_end};
      end
      if (load && open && !ending) begin
        search_q <= 1'b1;
      end else if (mark_found || mark_missing || ending) begin
        search_q <= 1'b0;
      end
      if (mark_found) begin
        mark_q     <= mark_position;
        mark_vld_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage RS1: dibit select
  // ---------------------------------------------------------------------------
  // A dibit ends every 16 samples after the RRO mark, so at most one lane of
  // a row holds one.
  reg  [    IW-1:0] offset;
  reg               hit;
  reg  [    DW-1:0] hit_value;
  reg  [SLOT_W-1:0] hit_slot;
  reg               rs1_vld;
  reg  [    DW-1:0] rs1_dibit;
  reg  [SLOT_W-1:0] rs1_slot;
  wire [    IW-1:0] relative;
  wire [SLOT_W-1:0] bits_x;
  wire [SLOT_W-1:0] read_parity_slot;
  wire [SLOT_W-1:0] write_first_slot;
  wire [SLOT_W-1:0] last_slot;

  assign relative         = gd_base - mark_q;
  assign bits_x           = {1'b0, bits};
  assign read_parity_slot = bits_x + 6'd1;
  assign write_first_slot = bits_x + 6'd2;
  assign last_slot        = {bits_x[SLOT_W-2:0], 1'b0} + 6'd2;

  always @(*) begin
    hit       = 1'b0;
    hit_value = {DW{1'b0}};
    hit_slot  = {SLOT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      offset = relative + lane[IW-1:0];
      if (mark_vld_q && open && !offset[IW-1] && (offset[3:0] == 4'd0) &&
          (offset[IW-2:4+SLOT_W] == {(IW - 5 - SLOT_W) {1'b0}}) &&
          (offset[4+:SLOT_W] != {SLOT_W{1'b0}}) && (offset[4+:SLOT_W] <= last_slot)) begin
        hit       = 1'b1;
        hit_value = gd_dibit[lane*DW+:DW];
        hit_slot  = offset[4+:SLOT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs1_vld   <= 1'b0;
      rs1_dibit <= {DW{1'b0}};
      rs1_slot  <= {SLOT_W{1'b0}};
    end else begin
      rs1_vld   <= hit;
      rs1_dibit <= hit_value;
      rs1_slot  <= hit_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage RS2: values, parities and weakest dibit
  // ---------------------------------------------------------------------------
  // Slot k holds bit k - 1: the read value's bits, its parity, the write
  // value's bits and its parity. The first bit of a value fills the whole
  // register, so that the value ends sign-extended.
  reg  [VW-1:0] read_q;
  reg  [VW-1:0] write_q;
  reg           read_par_q;
  reg           write_par_q;
  reg  [MW-1:0] weakest_q;
  wire          bit_one;
  wire [MW-1:0] magnitude;

  assign bit_one   = !rs1_dibit[DW-1] && (rs1_dibit != {DW{1'b0}});
  assign magnitude = rs1_dibit[DW-1] ? (~rs1_dibit[MW-1:0] + 1'b1) : rs1_dibit[MW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= {VW{1'b0}};
      write_q     <= {VW{1'b0}};
      read_par_q  <= 1'b0;
      write_par_q <= 1'b0;
      weakest_q   <= {MW{1'b1}};
    end else if (start || mark_found) begin
      read_q      <= {VW{1'b0}};
      write_q     <= {VW{1'b0}};
      read_par_q  <= 1'b0;
      write_par_q <= 1'b0;
      weakest_q   <= {MW{1'b1}};
    end else if (rs1_vld) begin
      if (magnitude < weakest_q) begin
        weakest_q <= magnitude;
      end
      if (rs1_slot == 6'd1) begin
        read_q     <= {VW{bit_one}};
        read_par_q <= bit_one;
      end else if (rs1_slot <= bits_x) begin
        read_q     <= {read_q[VW-2:0], bit_one};
        read_par_q <= read_par_q ^ bit_one;
      end else if (rs1_slot == read_parity_slot) begin
        read_par_q <= read_par_q ^ bit_one;
      end else if (rs1_slot == write_first_slot) begin
        write_q     <= {VW{bit_one}};
        write_par_q <= bit_one;
      end else if (rs1_slot != last_slot) begin
        write_q     <= {write_q[VW-2:0], bit_one};
        write_par_q <= write_par_q ^ bit_one;
      end else begin
        write_par_q <= write_par_q ^ bit_one;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Servo gate, delayed to stage RS1
  // ---------------------------------------------------------------------------
  // The gate of the take cycle itself is not the wedge's, so it is masked.
  reg [GATE_DELAY-1:0] gate_low_q;
  reg                  start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_low_q <= {GATE_DELAY{1'b0}};
      start_q    <= 1'b0;
    end else begin
      start_q <= start;
      if (start) begin
        gate_low_q <= {GATE_DELAY{1'b0}};
      end else begin
        gate_low_q <= {gate_low_q[GATE_DELAY-2:0], !gate_level && !start_q};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of the RRO field
  // ---------------------------------------------------------------------------
  // Every way to end the field is seen for the same row, so a gate fall in the
  // row of the last sample wins over the decoded value.
  wire decoded;
  wire gate_end;
  reg  end_q;
  reg  decoded_q;

  assign decoded  = rs1_vld && (rs1_slot == last_slot);
  assign gate_end = gate_low_q[GATE_DELAY-1];
  assign ending   = open && (gate_end || servo_missing || mark_missing || decoded);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open      <= 1'b0;
      end_q     <= 1'b0;
      decoded_q <= 1'b0;
    end else begin
      if (start) begin
        open <= start_open;
      end else if (ending) begin
        open <= 1'b0;
      end
      end_q     <= ending;
      decoded_q <= ending && decoded && !gate_end;
    end
  end

  // ---------------------------------------------------------------------------
  // RRO word
  // ---------------------------------------------------------------------------
  reg [7:0] confidence;
  reg       low_conf;

  always @(*) begin
    confidence                  = weakest_q[MW-1] ? 8'd255 : weakest_q[MW-2:4];
    low_conf                    = (confidence < conf_thr);
    word                        = 64'd0;
    word[KKP_SVR_WEDGE_LSB+:16] = wedge;
    word[KKP_SVR_F_TYPE]        = 1'b1;
    if (decoded_q) begin
      word[KKP_SVR_RREAD_LSB+:16]  = read_q;
      word[KKP_SVR_RWRITE_LSB+:16] = write_q;
      word[KKP_SVR_CONF_LSB+:8]    = confidence;
      word[KKP_SVR_F_LOWCONF]      = low_conf;
      word[KKP_SVR_F_RPARITY]      = read_par_q;
      word[KKP_SVR_F_WPARITY]      = write_par_q;
    end else begin
      word[KKP_SVR_F_MISSING] = 1'b1;
    end
  end

  assign word_vld = end_q;

endmodule
