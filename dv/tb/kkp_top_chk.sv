// ============================================================================
// kkp_top_chk.sv : block invariants at the ports of kkp_top
// ============================================================================

`timescale 1ps / 1ps

module kkp_top_chk #(
    parameter integer READERS = 2,
    parameter integer LANES   = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        pclk,
    input wire        presetn,
    input wire        psel,
    input wire        penable,
    input wire        pready,
    input wire        pslverr,
    input wire        s_cmd_tvalid,
    input wire        s_cmd_tready,
    input wire [63:0] s_cmd_tdata,
    input wire        m_stat_tvalid,
    input wire        m_stat_tready,
    input wire [63:0] m_stat_tdata,
    input wire [7:0]  m_stat_tuser,
    input wire        m_rdata_tvalid,
    input wire        m_rdata_tready,
    input wire [63:0] m_rdata_tdata,
    input wire        m_rdata_tlast,
    input wire        s_wdata_tvalid,
    input wire        s_wdata_tready,
    input wire [63:0] s_wdata_tdata,
    input wire        s_wdata_tlast,
    input wire        m_nrz_valid,
    input wire        m_nrz_ready,
    input wire [7:0]  m_nrz_data,
    input wire [15:0] m_nrz_pcomp,
    input wire        m_servo_tvalid,
    input wire        m_servo_tready,
    input wire [63:0] m_servo_tdata,
    input wire        m_servo_tlast
);

  import kkp_tb_pkg::*;

  wire cmd_fire   = s_cmd_tvalid && s_cmd_tready;
  wire stat_fire  = m_stat_tvalid && m_stat_tready;
  wire rdata_fire = m_rdata_tvalid && m_rdata_tready;
  wire wdata_fire = s_wdata_tvalid && s_wdata_tready;
  wire nrz_fire   = m_nrz_valid && m_nrz_ready;
  wire servo_fire = m_servo_tvalid && m_servo_tready;

  // ==========================================================================
  // Order model
  // ==========================================================================
  // Every read or write sector the formatter commands is one entry, kept in
  // command order. Status words, read sectors and servo words must leave in
  // that order, each exactly once.
  bit [35:0] sect_q    [$];  // {kind, lba}
  bit [31:0] rd_q      [$];  // read LBAs awaiting their data
  bit [31:0] crc_q     [$];  // CRC of each complete read sector
  bit [15:0] servo_q   [$];
  bit [31:0] wr_lba_q  [$];  // write LBAs awaiting their data
  bit [31:0] wr_crc0_q [$];  // unseeded CRC of each complete written sector
  bit [31:0] wr_crc    [bit [31:0]];
  bit [31:0] wr_pend   [bit [31:0]];

  bit        cmd_second;
  bit [63:0] cmd_first;
  int        beat;
  bit [31:0] rd_crc;
  int        wbeat;
  bit [31:0] wcrc;
  bit [31:0] seed_crc;
  int        rd_done;

  // Heads, registered so the properties see the state left by earlier edges
  reg        head_vld;
  reg [35:0] head;
  reg        rd_vld;
  reg [31:0] rd_lba;
  reg        crc_vld;
  reg [31:0] crc_head;
  reg        wr_known;
  reg [31:0] wr_crc_head;
  reg        servo_vld;
  reg [15:0] servo_head;
  reg [9:0]  beat_index;
  reg        stat_after_data;

  // Sectors commanded and not yet reported, for the end of a test
  function automatic int outstanding();
    return sect_q.size();
  endfunction

  function automatic bit [31:0] lba_of(input bit [35:0] entry);
    return entry[31:0];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sect_q.delete();
      rd_q.delete();
      crc_q.delete();
      servo_q.delete();
      wr_lba_q.delete();
      wr_crc0_q.delete();
      wr_pend.delete();
      cmd_second = 1'b0;
      beat       = 0;
      wbeat      = 0;
      rd_done    = 0;
    end else begin
      // commands
      if (cmd_fire) begin
        if (!cmd_second) begin
          if (s_cmd_tdata[63:60] == 4'h1 || s_cmd_tdata[63:60] == 4'h2) begin
            cmd_second = 1'b1;
            cmd_first  = s_cmd_tdata;
          end else if (s_cmd_tdata[63:60] == 4'h3) begin
            servo_q.push_back(s_cmd_tdata[59:44]);
          end
        end else begin
          cmd_second = 1'b0;
          for (int k = 0; k < int'(cmd_first[53:45]); k++) begin
            sect_q.push_back({cmd_first[63:60], s_cmd_tdata[31:0] + 32'(k)});
            if (cmd_first[63:60] == 4'h1) rd_q.push_back(s_cmd_tdata[31:0] + 32'(k));
            else wr_lba_q.push_back(s_cmd_tdata[31:0] + 32'(k));
          end
        end
      end

      // read data, CRC per sector with its LBA seed
      if (rdata_fire) begin
        if (beat == 0) rd_crc = crc_seed(rd_q.size() != 0 ? rd_q[0] : 32'h0);
        rd_crc = crc_beat(rd_crc, m_rdata_tdata);
        beat++;
        if (m_rdata_tlast) begin
          crc_q.push_back(rd_crc);
          if (rd_q.size() != 0) void'(rd_q.pop_front());
          beat = 0;
        end
      end

      // write data, CRC per sector, filed once its status says ok. Beats may
      // be taken before their command, so each sector's CRC runs from zero
      // and takes its LBA seed, advanced over the sector, when the LBA is
      // known. The CRC is linear, so the sum is the seeded CRC.
      if (wdata_fire) begin
        if (wbeat == 0) wcrc = 32'h0;
        wcrc = crc_beat(wcrc, s_wdata_tdata);
        wbeat++;
        if (s_wdata_tlast) begin
          wr_crc0_q.push_back(wcrc);
          wbeat = 0;
        end
      end
      while (wr_lba_q.size() != 0 && wr_crc0_q.size() != 0) begin
        seed_crc = crc_seed(wr_lba_q[0]);
        for (int k = 0; k < 512; k++) seed_crc = crc_beat(seed_crc, 64'h0);
        wr_pend[wr_lba_q.pop_front()] = wr_crc0_q.pop_front() ^ seed_crc;
      end

      // status words
      if (stat_fire && sect_q.size() != 0) begin
        if (sect_q[0][35:32] == 4'h1 && crc_q.size() != 0) void'(crc_q.pop_front());
        if (sect_q[0][35:32] == 4'h2) begin
          if (m_stat_tdata[59] && wr_pend.exists(lba_of(sect_q[0])))
            wr_crc[lba_of(sect_q[0])] = wr_pend[lba_of(sect_q[0])];
          else if (wr_crc.exists(lba_of(sect_q[0]))) wr_crc.delete(lba_of(sect_q[0]));
          if (wr_pend.exists(lba_of(sect_q[0]))) wr_pend.delete(lba_of(sect_q[0]));
        end
        void'(sect_q.pop_front());
      end

      if (servo_fire && m_servo_tlast && servo_q.size() != 0) void'(servo_q.pop_front());
    end

    head_vld    <= rst_n && sect_q.size() != 0;
    head        <= sect_q.size() != 0 ? sect_q[0] : 36'h0;
    rd_vld      <= rst_n && rd_q.size() != 0;
    rd_lba      <= rd_q.size() != 0 ? rd_q[0] : 32'h0;
    crc_vld     <= rst_n && crc_q.size() != 0;
    crc_head    <= crc_q.size() != 0 ? crc_q[0] : 32'h0;
    wr_known    <= sect_q.size() != 0 && (wr_crc.exists(lba_of(sect_q[0])) ||
                                          written_crc.exists(lba_of(sect_q[0])));
    wr_crc_head <= sect_q.size() == 0 ? 32'h0 :
        wr_crc.exists(lba_of(sect_q[0])) ? wr_crc[lba_of(sect_q[0])] :
        written_crc.exists(lba_of(sect_q[0])) ? written_crc[lba_of(sect_q[0])] : 32'h0;
    servo_vld   <= rst_n && servo_q.size() != 0;
    servo_head  <= servo_q.size() != 0 ? servo_q[0] : 16'h0;
    beat_index  <= 10'(beat);
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // No port accepts or presents a transfer while its domain is in reset.
  // The first clk edge is skipped: under a random start the reset
  // synchronizer can already hold 0, so no falling edge clears the flops
  // before that edge, which a real asynchronous clear would have done.
  reg clk_started;
  always @(posedge clk) clk_started <= 1'b1;
  initial clk_started = 1'b0;

  a_rst_stat : assert property (@(posedge clk) clk_started && !rst_n |-> !m_stat_tvalid)
  else begin
    chk_errors++;
    $error("m_stat_tvalid high while rst_n is low");
  end

  a_rst_rdata : assert property (@(posedge clk) clk_started && !rst_n |-> !m_rdata_tvalid)
  else begin
    chk_errors++;
    $error("m_rdata_tvalid high while rst_n is low");
  end

  a_rst_servo : assert property (@(posedge clk) clk_started && !rst_n |-> !m_servo_tvalid)
  else begin
    chk_errors++;
    $error("m_servo_tvalid high while rst_n is low");
  end

  a_rst_nrz : assert property (@(posedge clk) clk_started && !rst_n |-> !m_nrz_valid)
  else begin
    chk_errors++;
    $error("m_nrz_valid high while rst_n is low");
  end

  a_rst_cmd : assert property (@(posedge clk) clk_started && !rst_n |-> !s_cmd_tready)
  else begin
    chk_errors++;
    $error("s_cmd_tready high while rst_n is low");
  end

  a_rst_wdata : assert property (@(posedge clk) clk_started && !rst_n |-> !s_wdata_tready)
  else begin
    chk_errors++;
    $error("s_wdata_tready high while rst_n is low");
  end

  a_rst_apb : assert property (@(posedge pclk) !presetn |-> !(psel && penable && pready))
  else begin
    chk_errors++;
    $error("APB access completes while presetn is low");
  end

  // s_cmd_tready rises within four cycles of the release of rst_n
  a_cmd_ready_after_reset : assert property (@(posedge clk) clk_started && $rose(rst_n)
      |-> ##[0:4] s_cmd_tready)
  else begin
    chk_errors++;
    $error("s_cmd_tready not high within four cycles after rst_n was released");
  end

  // An APB access made while clk is held in reset completes with PSLVERR
  reg apb_rst_seen;
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) apb_rst_seen <= 1'b0;
    else if (!psel || (penable && pready)) apb_rst_seen <= 1'b0;
    else if (!penable && !rst_n) apb_rst_seen <= 1'b1;
  end

  a_apb_err_in_reset : assert property (@(posedge pclk) disable iff (!presetn)
      psel && penable && pready && apb_rst_seen && !rst_n |-> pslverr)
  else begin
    chk_errors++;
    $error("APB access during the clk reset completed without PSLVERR");
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_cmd_tready, m_stat_tvalid, m_rdata_tvalid, s_wdata_tready, m_nrz_valid,
                   m_servo_tvalid}))
  else begin
    chk_errors++;
    $error("stream handshake signal unknown");
  end

  a_apb_known : assert property (@(posedge pclk) disable iff (!presetn)
      psel && penable |-> !$isunknown(pready) && (!pready || !$isunknown(pslverr)))
  else begin
    chk_errors++;
    $error("APB PREADY or PSLVERR unknown");
  end

  a_stat_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_stat_tvalid && !m_stat_tready |=> m_stat_tvalid && $stable({m_stat_tuser, m_stat_tdata}))
  else begin
    chk_errors++;
    $error("m_stat dropped or changed before it was taken");
  end

  a_stat_user_write : assert property (@(posedge clk) disable iff (!rst_n)
      m_stat_tvalid && m_stat_tdata[63:60] == 4'h2 |-> m_stat_tuser == 8'h00)
  else begin
    chk_errors++;
    $error("write status with m_stat_tuser 0x%02h", $sampled(m_stat_tuser));
  end

  a_rdata_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_rdata_tvalid && !m_rdata_tready |=> m_rdata_tvalid && $stable({m_rdata_tdata, m_rdata_tlast}))
  else begin
    chk_errors++;
    $error("m_rdata dropped or changed before it was taken");
  end

  a_servo_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_servo_tvalid && !m_servo_tready |=> m_servo_tvalid && $stable(m_servo_tdata))
  else begin
    chk_errors++;
    $error("m_servo dropped or changed before it was taken");
  end

  a_nrz_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_nrz_valid && !m_nrz_ready |=> m_nrz_valid && $stable({m_nrz_data, m_nrz_pcomp}))
  else begin
    chk_errors++;
    $error("m_nrz dropped or changed before it was taken");
  end

  // ==========================================================================
  // Sector order and content
  // ==========================================================================
  // Every read sector is exactly 512 beats with tlast on the last
  a_rdata_tlast : assert property (@(posedge clk) disable iff (!rst_n)
      rdata_fire |-> m_rdata_tlast == (beat_index == 10'd511))
  else begin
    chk_errors++;
    $error("m_rdata tlast on beat %0d", $sampled(beat_index));
  end

  a_rdata_commanded : assert property (@(posedge clk) disable iff (!rst_n)
      rdata_fire |-> rd_vld)
  else begin
    chk_errors++;
    $error("m_rdata beat with no read sector outstanding");
  end

  // Status words in command order, each sector once
  a_stat_commanded : assert property (@(posedge clk) disable iff (!rst_n)
      stat_fire |-> head_vld)
  else begin
    chk_errors++;
    $error("m_stat word with no sector outstanding");
  end

  a_stat_order : assert property (@(posedge clk) disable iff (!rst_n)
      stat_fire && head_vld |-> m_stat_tdata[63:60] == head[35:32] && m_stat_tdata[31:0] == head[31:0])
  else begin
    chk_errors++;
    $error("m_stat kind %0d LBA %0d, command order gives kind %0d LBA %0d",
           $sampled(m_stat_tdata[63:60]), $sampled(m_stat_tdata[31:0]), $sampled(head[35:32]),
           $sampled(head[31:0]));
  end

  // A read status follows its sector's last beat
  a_stat_after_data : assert property (@(posedge clk) disable iff (!rst_n)
      stat_fire && head_vld && head[35:32] == 4'h1 |-> crc_vld)
  else begin
    chk_errors++;
    $error("read status for LBA %0d before its last data beat", $sampled(head[31:0]));
  end

  // A sector reported ok carries the data that was written, by its CRC. The
  // written CRC comes from the block's own s_wdata or, for sectors the model
  // wrote, from the writer copy of the model.
  a_ok_crc : assert property (@(posedge clk) disable iff (!rst_n)
      stat_fire && head_vld && head[35:32] == 4'h1 && m_stat_tdata[59] && crc_vld && wr_known
      |-> crc_head == wr_crc_head)
  else begin
    chk_errors++;
    $error("LBA %0d reported ok with data CRC %h, written CRC %h", $sampled(head[31:0]),
           $sampled(crc_head),
           $sampled(wr_crc_head));
  end

  // Servo words in command order, a wedge's words together
  a_servo_order : assert property (@(posedge clk) disable iff (!rst_n)
      servo_fire |-> servo_vld && m_servo_tdata[63:48] == servo_head)
  else begin
    chk_errors++;
    $error("m_servo wedge %0d, command order gives %0d", $sampled(m_servo_tdata[63:48]),
           $sampled(servo_head));
  end

endmodule

// A netlist takes no parameters, so its file list gives the build's values
`ifdef KKP_TB_GATES
bind kkp_top kkp_top_chk #(
    .READERS(`KKP_TB_GATES_READERS),
    .LANES  (`KKP_TB_GATES_LANES)
) u_top_chk (
`else
bind kkp_top kkp_top_chk #(
    .READERS(READERS),
    .LANES  (LANES)
) u_top_chk (
`endif
    .clk           (clk),
    .rst_n         (rst_n),
    .pclk          (pclk),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .pready        (pready),
    .pslverr       (pslverr),
    .s_cmd_tvalid  (s_cmd_tvalid),
    .s_cmd_tready  (s_cmd_tready),
    .s_cmd_tdata   (s_cmd_tdata),
    .m_stat_tvalid (m_stat_tvalid),
    .m_stat_tready (m_stat_tready),
    .m_stat_tdata  (m_stat_tdata),
    .m_stat_tuser  (m_stat_tuser),
    .m_rdata_tvalid(m_rdata_tvalid),
    .m_rdata_tready(m_rdata_tready),
    .m_rdata_tdata (m_rdata_tdata),
    .m_rdata_tlast (m_rdata_tlast),
    .s_wdata_tvalid(s_wdata_tvalid),
    .s_wdata_tready(s_wdata_tready),
    .s_wdata_tdata (s_wdata_tdata),
    .s_wdata_tlast (s_wdata_tlast),
    .m_nrz_valid   (m_nrz_valid),
    .m_nrz_ready   (m_nrz_ready),
    .m_nrz_data    (m_nrz_data),
    .m_nrz_pcomp   (m_nrz_pcomp),
    .m_servo_tvalid(m_servo_tvalid),
    .m_servo_tready(m_servo_tready),
    .m_servo_tdata (m_servo_tdata),
    .m_servo_tlast (m_servo_tlast)
);
