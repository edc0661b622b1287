// ============================================================================
// kkp_wr.v : write path, encoder to NRZ words
// ============================================================================

module kkp_wr (
    input wire clk,
    input wire rst_n,

    // gate and descriptors
    input  wire        ctl_wr_gate,
    /* verilator lint_off UNUSEDSIGNAL */  // fragment order comes from the descriptors
    input  wire        ctl_wr_cmd_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        ctl_wd_vld,
    output wire        ctl_wd_rdy,
    input  wire [63:0] ctl_wd_data,

    // sector status
    output wire        wr_stat_vld,
    input  wire        wr_stat_rdy,
    output wire [63:0] wr_stat_data,

    // register
    /* verilator lint_off UNUSEDSIGNAL */  // reserved PCOMP bits are ignored
    input wire [31:0] cfg_pcomp,
    /* verilator lint_on UNUSEDSIGNAL */

    // formatter data
    input  wire        s_wdata_tvalid,
    output wire        s_wdata_tready,
    input  wire [63:0] s_wdata_tdata,
    /* verilator lint_off UNUSEDSIGNAL */  // sectors are counted as 512 beats, the checker asserts tlast
    input  wire        s_wdata_tlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // serializer
    output wire        m_nrz_valid,
    input  wire        m_nrz_ready,
    output wire [ 7:0] m_nrz_data,
    output wire [15:0] m_nrz_pcomp
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer RING_AW = 10;
  localparam integer RING_WORDS = 1 << RING_AW;
  localparam integer STAT_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------
  wire               wr_lba_push;
  wire [       31:0] wr_lba_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the handoff room and the fault pulse are read by the checker only
  wire               wr_lba_room;
  wire               wr_fault;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        3:0] wr_enc_sectors;
  reg  [        3:0] wr_stat_sent_q;
  wire               wr_stat_held;
  wire               wr_stat_ok;
  wire               wr_ram_wen;
  wire [RING_AW-1:0] wr_ram_waddr;
  wire [       63:0] wr_ram_wdata;
  wire               wr_ram_ren;
  wire [RING_AW-1:0] wr_ram_raddr;
  wire [       63:0] wr_ram_rdata;
  wire [RING_AW+1:0] wr_wptr;
  wire [RING_AW+1:0] wr_rptr;
  wire               wr_st_push;
  wire               wr_st_room;
  wire [       63:0] wr_st_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the ready of the queue is used, not its level
  wire [        2:0] wr_st_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  kkp_wr_enc #(
      .RING_AW(RING_AW)
  ) u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_wdata_tvalid(s_wdata_tvalid),
      .s_wdata_tready(s_wdata_tready),
      .s_wdata_tdata (s_wdata_tdata),
      .wr_lba_push   (wr_lba_push),
      .wr_lba_data   (wr_lba_data),
      .wr_lba_room   (wr_lba_room),
      .wr_ram_wen    (wr_ram_wen),
      .wr_ram_waddr  (wr_ram_waddr),
      .wr_ram_wdata  (wr_ram_wdata),
      .wr_wptr       (wr_wptr),
      .wr_rptr       (wr_rptr),
      .wr_enc_sectors(wr_enc_sectors)
  );

  // ---------------------------------------------------------------------------
  // Codeword buffer
  // ---------------------------------------------------------------------------
  kkp_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(RING_WORDS)
  ) u_ring (
      .clk  (clk),
      .wen  (wr_ram_wen),
      .waddr(wr_ram_waddr),
      .wdata(wr_ram_wdata),
      .ren  (wr_ram_ren),
      .raddr(wr_ram_raddr),
      .rdata(wr_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Framer
  // ---------------------------------------------------------------------------
  kkp_wr_frm #(
      .RING_AW(RING_AW)
  ) u_frm (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_wr_gate    (ctl_wr_gate),
      .ctl_wd_vld     (ctl_wd_vld),
      .ctl_wd_rdy     (ctl_wd_rdy),
      .ctl_wd_data    (ctl_wd_data),
      .cfg_pcomp_table(cfg_pcomp[7:0]),
      .wr_lba_push    (wr_lba_push),
      .wr_lba_data    (wr_lba_data),
      .wr_ram_ren     (wr_ram_ren),
      .wr_ram_raddr   (wr_ram_raddr),
      .wr_ram_rdata   (wr_ram_rdata),
      .wr_wptr        (wr_wptr),
      .wr_rptr        (wr_rptr),
      .m_nrz_valid    (m_nrz_valid),
      .m_nrz_ready    (m_nrz_ready),
      .m_nrz_data     (m_nrz_data),
      .m_nrz_pcomp    (m_nrz_pcomp),
      .wr_st_push     (wr_st_push),
      .wr_st_room     (wr_st_room),
      .wr_st_data     (wr_st_data),
      .wr_fault       (wr_fault)
  );

  // ---------------------------------------------------------------------------
  // Status queue
  // ---------------------------------------------------------------------------
  // A dropped sector's status can be queued before its beats have all arrived,
  // so a status leaves only once the encoder has completed its sector.
  assign wr_stat_ok  = (wr_enc_sectors != wr_stat_sent_q);
  assign wr_stat_vld = wr_stat_held && wr_stat_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_stat_sent_q <= 4'd0;
    end else if (wr_stat_vld && wr_stat_rdy) begin
      wr_stat_sent_q <= wr_stat_sent_q + 4'd1;
    end
  end

  kkp_fifo #(
      .WIDTH(64),
      .DEPTH(STAT_DEPTH)
  ) u_stat (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_vld  (wr_st_push),
      .in_rdy  (wr_st_room),
      .in_data (wr_st_data),
      .out_vld (wr_stat_held),
      .out_rdy (wr_stat_rdy && wr_stat_ok),
      .out_data(wr_stat_data),
      .level   (wr_st_level)
  );

endmodule
