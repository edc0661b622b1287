// ============================================================================
// kkp_sbuf_col.v : slot regions and their column ports
// ============================================================================

module kkp_sbuf_col #(
    parameter integer LANES  = 8,
    parameter integer SLOTS  = 4,
    parameter integer SMP_AW = 12
) (
    input wire clk,
    input wire rst_n,

    // pass state
    input wire       dec_busy,
    input wire       dj_start,
    input wire [1:0] dj_slot,
    input wire [2:0] dj_shift,
    input wire       dj_abort,
    input wire       dec_lost,
    input wire       it_start,
    input wire [1:0] it_slot,
    input wire       it_run,
    input wire       it_abort,
    input wire       it_lost,

    // allocation and capture writes
    input wire          al_vld,
    input wire [   1:0] al_slot,
    input wire          lw_en,
    input wire [   1:0] lw_slot,
    input wire [   6:0] lw_col,
    input wire [2303:0] lw_data,

    // decoder loads
    input  wire       dl_req,
    input  wire [6:0] dl_col,
    input  wire       dl_own,
    output wire       dl_gnt,

    // decoder decoded and extrinsic columns
    input  wire          dw_vld,
    input  wire [   6:0] dw_col,
    input  wire [ 383:0] dw_data,
    output wire          dw_rdy,
    input  wire          dx_vld,
    input  wire [   6:0] dx_col,
    input  wire [2303:0] dx_data,
    output wire          dx_rdy,

    // feed columns
    input  wire          ir_req,
    input  wire [   6:0] ir_col,
    output wire          ir_gnt,
    output reg           ir_vld,
    output reg  [2303:0] ir_data,
    input  wire          iw_vld,
    input  wire [   6:0] iw_col,
    input  wire [2303:0] iw_data,
    output wire          iw_rdy,

    // registered writes, one cycle after their handshake
    output reg dxw_vld,
    output reg dww_vld,
    output reg iww_vld,

    // store read and combined loads
    output wire          ld_rd,
    output wire [   6:0] ld_col,
    input  wire [3455:0] st_rdata,
    output wire          dl_vld,
    output wire [2303:0] dl_data,

    // decoded region: descriptor word at capture end, release reads
    input  wire         sx_vld,
    input  wire [  1:0] sx_slot,
    input  wire [ 55:0] sx_desc,
    input  wire         rr_en,
    input  wire [  1:0] rr_slot,
    input  wire [  6:0] rr_col,
    output wire [383:0] rr_data,

    // samples region: capture writes, feed reads
    input  wire                smp_wen,
    input  wire [         1:0] smp_slot,
    input  wire [  SMP_AW-1:0] smp_addr,
    input  wire [LANES*18-1:0] smp_wdata,
    input  wire                sr_en,
    input  wire [  SMP_AW-1:0] sr_addr,
    output wire [LANES*18-1:0] sr_data
);

  localparam integer LLR_COLS = 96;
  localparam integer COL_SPAN = 128;
  localparam integer COL_W = 2304;
  localparam integer DEC_W = 384;
  localparam integer DEC_COLS = 87;
  localparam [6:0] DESC_COL = 7'd86;
  localparam integer SMP_WORDS = 37504 / (2 * LANES);
  localparam integer SMP_W = LANES * 18;
  localparam integer SW = (SLOTS > 2) ? 2 : 1;

  reg     [            6:0] dxw_col;
  reg     [      COL_W-1:0] dxw_data;
  reg     [            6:0] iww_col;
  reg     [      COL_W-1:0] iww_data;
  reg     [            6:0] dww_col;
  reg     [      DEC_W-1:0] dww_data;
  wire    [SLOTS*COL_W-1:0] llr_rdata;
  wire                      dl_take;
  wire                      ir_take;

  // ------------------------------------------------------------------------
  // Column flags
  // ------------------------------------------------------------------------
  // A column whose flag is clear reads as zero, so allocation needs no sweep
  // of the LLR RAM.
  reg     [   LLR_COLS-1:0] sl_colv   [0:SLOTS-1];
  integer                   s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        sl_colv[s] <= {LLR_COLS{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (al_vld && (al_slot == s[1:0])) begin
          sl_colv[s] <= {LLR_COLS{1'b0}};
        end else begin
          if (lw_en && (lw_slot == s[1:0])) begin
            sl_colv[s][lw_col] <= 1'b1;
          end
          if (dxw_vld && (dj_slot == s[1:0])) begin
            sl_colv[s][dxw_col] <= 1'b1;
          end
          if (iww_vld && (it_slot == s[1:0])) begin
            sl_colv[s][iww_col] <= 1'b1;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Column writes
  // ------------------------------------------------------------------------
  // While the feed works on the slot of a decoder pass in its write-out, the
  // slot's LLR port runs a fixed round of four cycles: dx write, dl read, iw
  // write, ir read. A write taken in one cycle lands in the next, so its
  // ready is high one cycle ahead of its turn.
  localparam [1:0] PH_DX = 2'd0;
  localparam [1:0] PH_DL = 2'd1;
  localparam [1:0] PH_IW = 2'd2;
  localparam [1:0] PH_IR = 2'd3;

  reg  [1:0] phase;
  wire       same_slot = (dj_slot == it_slot);
  wire       shared = dec_busy && it_run && same_slot;
  wire       dx_take = dx_vld && dx_rdy;
  wire       dw_take = dw_vld && dw_rdy;
  wire       iw_take = iw_vld && iw_rdy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PH_DX;
    end else begin
      phase <= phase + 2'd1;
    end
  end

  // A pass orphaned by a reclaim of its slot hands nothing more to the slot.
  assign dw_rdy = dec_busy && !dj_abort && !dec_lost;
  assign dx_rdy = dec_busy && !dj_abort && !dec_lost && (!shared || (phase == PH_DX - 2'd1));
  assign iw_rdy = it_run && !it_abort && !it_lost && (!shared || (phase == PH_IW - 2'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dxw_vld <= 1'b0;
      dxw_col <= 7'd0;
      dww_vld <= 1'b0;
      dww_col <= 7'd0;
      iww_vld <= 1'b0;
      iww_col <= 7'd0;
    end else begin
      dxw_vld <= dx_take;
      dww_vld <= dw_take;
      iww_vld <= iw_take;
      if (dx_take) begin
        dxw_col <= dx_col;
      end
      if (dw_take) begin
        dww_col <= dw_col;
      end
      if (iw_take) begin
        iww_col <= iw_col;
      end
    end
  end

  always @(posedge clk) begin
    if (dx_take) begin
      dxw_data <= dx_data;
    end
    if (dw_take) begin
      dww_data <= dw_data;
    end
    if (iw_take) begin
      iww_data <= iw_data;
    end
  end

  // ------------------------------------------------------------------------
  // Column read grants
  // ------------------------------------------------------------------------
  // Capture keeps priority on the LLR RAM, then the column writes. The read
  // grants leave capture out: a slot that is decoded or iterated has ended its
  // capture (asserted), and the grants stay short paths from registers.
  // An orphaned pass gets no grant either.
  wire       dec_port_busy = dxw_vld || (iww_vld && same_slot) || dec_lost;
  wire       it_port_busy = iww_vld || (dxw_vld && same_slot) || it_lost;

  // The feed reads a column of the decoder's slot only once the pass has
  // written that column's extrinsics. Its requests never pass the column
  // after the last one granted, so the bound is kept in a register.
  reg  [6:0] ext_mark;
  reg  [6:0] ir_next;
  wire       prior_ok = !(dec_busy && same_slot) || (ir_next < ext_mark);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_mark <= 7'd0;
      ir_next  <= 7'd0;
    end else begin
      if (dj_start) begin
        ext_mark <= 7'd0;
      end else if (dxw_vld) begin
        ext_mark <= ext_mark + 7'd1;
      end
      if (it_start) begin
        ir_next <= 7'd0;
      end else if (ir_take) begin
        ir_next <= ir_col + 7'd1;
      end
    end
  end

  assign dl_gnt = dec_busy && !dec_port_busy && (!shared || (phase == PH_DL));
  assign ir_gnt = it_run && !it_abort && !it_port_busy && prior_ok && (!shared || (phase == PH_IR));
  assign dl_take = dl_req && dl_gnt;
  assign ir_take = ir_req && ir_gnt;

  // ------------------------------------------------------------------------
  // Store read
  // ------------------------------------------------------------------------
  // Only the loads of a combining pass read the store. The write-out re-reads
  // (dl_own high) return the slot's own column.
  wire dl_comb = !dl_own && (dj_shift != 3'd0);

  assign ld_rd  = dl_take && dl_comb;
  assign ld_col = dl_col;

  // ------------------------------------------------------------------------
  // Read returns
  // ------------------------------------------------------------------------
  reg          dlr_pend;
  reg [SW-1:0] dlr_slot;
  reg [   6:0] dlr_col;
  reg          dlr_comb;
  reg [   2:0] dlr_shift;
  reg          irr_pend;
  reg [SW-1:0] irr_slot;
  reg [   6:0] irr_col;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlr_pend  <= 1'b0;
      dlr_slot  <= {SW{1'b0}};
      dlr_col   <= 7'd0;
      dlr_comb  <= 1'b0;
      dlr_shift <= 3'd0;
      irr_pend  <= 1'b0;
      irr_slot  <= {SW{1'b0}};
      irr_col   <= 7'd0;
      ir_vld    <= 1'b0;
    end else begin
      dlr_pend <= dl_take;
      if (dl_take) begin
        dlr_slot  <= dj_slot[SW-1:0];
        dlr_col   <= dl_col;
        dlr_comb  <= dl_comb;
        dlr_shift <= dj_shift;
      end
      irr_pend <= ir_take;
      if (ir_take) begin
        irr_slot <= it_slot[SW-1:0];
        irr_col  <= ir_col;
      end
      ir_vld <= irr_pend;
    end
  end

  // The flags are widened with clear entries to the span of a column index,
  // so that an index past the last column reads zero and stays in the array.
  wire [COL_SPAN-1:0] dl_flags = {{(COL_SPAN - LLR_COLS) {1'b0}}, sl_colv[dlr_slot]};
  wire [COL_SPAN-1:0] ir_flags = {{(COL_SPAN - LLR_COLS) {1'b0}}, sl_colv[irr_slot]};
  wire [   COL_W-1:0] dl_rdata = llr_rdata[dlr_slot*COL_W+:COL_W];
  wire [   COL_W-1:0] ir_rdata = llr_rdata[irr_slot*COL_W+:COL_W];

  wire [COL_W-1:0] dl_masked = dl_flags[dlr_col] ? dl_rdata : {COL_W{1'b0}};

  always @(posedge clk) begin
    if (irr_pend) begin
      ir_data <= ir_flags[irr_col] ? ir_rdata : {COL_W{1'b0}};
    end
  end

  // ------------------------------------------------------------------------
  // Combine stage, two cycles
  // ------------------------------------------------------------------------
  kkp_sbuf_comb u_comb (
      .clk     (clk),
      .rst_n   (rst_n),
      .cb_vld  (dlr_pend),
      .cb_shift(dlr_shift),
      .cb_use  (dlr_comb),
      .cb_slot (dl_masked),
      .cb_store(st_rdata),
      .dl_vld  (dl_vld),
      .dl_data (dl_data)
  );

  // ------------------------------------------------------------------------
  // Release reads
  // ------------------------------------------------------------------------
  wire [DEC_W-1:0] dec_rdata [0:SLOTS-1];
  wire [DEC_W-1:0] desc_word = {{(DEC_W - 56) {1'b0}}, sx_desc};
  reg  [   SW-1:0] rr_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_slot_q <= {SW{1'b0}};
    end else if (rr_en) begin
      rr_slot_q <= rr_slot[SW-1:0];
    end
  end

  assign rr_data = dec_rdata[rr_slot_q];

  // ------------------------------------------------------------------------
  // Feed sample reads
  // ------------------------------------------------------------------------
  wire [SMP_W-1:0] smp_rdata[0:SLOTS-1];
  reg  [   SW-1:0] sr_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_slot_q <= {SW{1'b0}};
    end else if (sr_en) begin
      sr_slot_q <= it_slot[SW-1:0];
    end
  end

  assign sr_data = smp_rdata[sr_slot_q];

  // ------------------------------------------------------------------------
  // Slot regions
  // ------------------------------------------------------------------------
  genvar g;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      // samples region, capture first
      wire              smp_cap = smp_wen && (smp_slot == g);
      wire              smp_it = sr_en && (it_slot == g);
      wire [SMP_AW-1:0] smp_port_addr = smp_cap ? smp_addr : sr_addr;

      kkp_ram_sp #(
          .WIDTH(SMP_W),
          .DEPTH(SMP_WORDS)
      ) u_smp (
          .clk  (clk),
          .en   (smp_cap || smp_it),
          .we   (smp_cap),
          .addr (smp_port_addr),
          .wdata(smp_wdata),
          .rdata(smp_rdata[g])
      );

      // LLR region, fixed priority: capture, dx, iw, dl, ir
      wire             llr_cap = lw_en && (lw_slot == g);
      wire             llr_dx = dxw_vld && (dj_slot == g);
      wire             llr_iw = iww_vld && (it_slot == g);
      wire             llr_dl = dl_take && (dj_slot == g);
      wire             llr_ir = ir_take && (it_slot == g);
      wire             llr_en = llr_cap || llr_dx || llr_iw || llr_dl || llr_ir;
      wire             llr_we = llr_cap || llr_dx || llr_iw;
      reg  [      6:0] llr_addr;
      reg  [COL_W-1:0] llr_wdata;

      always @(*) begin
        if (llr_cap) begin
          llr_addr  = lw_col;
          llr_wdata = lw_data;
        end else if (llr_dx) begin
          llr_addr  = dxw_col;
          llr_wdata = dxw_data;
        end else if (llr_iw) begin
          llr_addr  = iww_col;
          llr_wdata = iww_data;
        end else if (llr_dl) begin
          llr_addr  = dl_col;
          llr_wdata = dxw_data;
        end else begin
          llr_addr  = ir_col;
          llr_wdata = iww_data;
        end
      end

      kkp_ram_sp #(
          .WIDTH(COL_W),
          .DEPTH(LLR_COLS)
      ) u_llr (
          .clk  (clk),
          .en   (llr_en),
          .we   (llr_we),
          .addr (llr_addr),
          .wdata(llr_wdata),
          .rdata(llr_rdata[g*COL_W+:COL_W])
      );

      // decoded region, written after the decoded columns at capture end
      wire             desc_wr = sx_vld && (sx_slot == g);
      wire             dec_wr = dww_vld && (dj_slot == g);
      wire             dec_rd = rr_en && (rr_slot == g) && !dec_wr && !desc_wr;
      wire [      6:0] dec_addr = desc_wr ? DESC_COL : (dec_wr ? dww_col : rr_col);
      wire [DEC_W-1:0] dec_wdata = desc_wr ? desc_word : dww_data;

      kkp_ram_sp #(
          .WIDTH(DEC_W),
          .DEPTH(DEC_COLS)
      ) u_dec (
          .clk  (clk),
          .en   (desc_wr || dec_wr || dec_rd),
          .we   (desc_wr || dec_wr),
          .addr (dec_addr),
          .wdata(dec_wdata),
          .rdata(dec_rdata[g])
      );
    end
  endgenerate

endmodule
