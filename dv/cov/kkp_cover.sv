// ============================================================================
// kkp_cover.sv : test-plan cover points on the block's ports
// ============================================================================

module kkp_cover #(
    parameter integer LANES = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        pclk,
    input wire        presetn,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire        s_cmd_tvalid,
    input wire        s_cmd_tready,
    input wire [63:0] s_cmd_tdata,
    input wire        m_stat_tvalid,
    input wire        m_stat_tready,
    input wire [63:0] m_stat_tdata,
    input wire [ 7:0] m_stat_tuser,
    input wire        m_servo_tvalid,
    input wire        m_servo_tready,
    input wire [63:0] m_servo_tdata,
    input wire        m_servo_tlast,
    input wire        servo_gate,
    input wire        rd_gate,
    input wire [ 3:0] eq_cnt,
    input wire [ 3:0] ld_cnt
);

  `include "kkp_regs.vh"

  // --------------------------------------------------------------------------
  // Command words
  // --------------------------------------------------------------------------
  wire        servo_take = m_servo_tvalid && m_servo_tready;

  reg         cmd_second;
  reg  [63:0] cmd_first_word;
  reg  [ 9:0] outstanding;

  wire        cmd_take = s_cmd_tvalid && s_cmd_tready;
  wire [ 3:0] cmd_op = s_cmd_tdata[KKP_C_OP_LSB+:4];
  wire [ 8:0] cmd_count = s_cmd_tdata[KKP_C_COUNT_LSB+:9];
  wire        cmd_split = s_cmd_tdata[KKP_C_SPLIT];
  wire [12:0] cmd_bytes = s_cmd_tdata[KKP_C_SBYTE_LSB+:13];
  wire        cmd_first = cmd_take && !cmd_second;
  wire        cmd_rw = (cmd_op == KKP_OP_READ) || (cmd_op == KKP_OP_WRITE);

  wire        stat_take = m_stat_tvalid && m_stat_tready;
  wire [ 9:0] stat_flags = m_stat_tdata[KKP_S_FLAG_LSB+:10];
  wire [ 3:0] stat_iters = m_stat_tdata[KKP_S_ITER_LSB+:4];
  wire        stat_ok = m_stat_tdata[KKP_S_OK];
  wire        stat_read = (m_stat_tdata[KKP_S_KIND_LSB+:4] == KKP_ST_READ);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_second     <= 1'b0;
      cmd_first_word <= 64'd0;
    end else if (cmd_take) begin
      cmd_second <= !cmd_second && cmd_rw;
      if (!cmd_second) begin
        cmd_first_word <= s_cmd_tdata;
      end
    end
  end

  // Outstanding sectors, counted from command words and status words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 10'd0;
    end else begin
      outstanding <= outstanding
          + ((cmd_take && cmd_second) ? {1'b0, cmd_first_word[KKP_C_COUNT_LSB+:9]} : 10'd0)
          - (stat_take ? 10'd1 : 10'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Command fields at their limits
  // --------------------------------------------------------------------------
  cov_count_1 :
  cover property (@(posedge clk) cmd_first && cmd_rw && cmd_count == 9'd1);
  cov_count_256 :
  cover property (@(posedge clk) cmd_first && cmd_rw && cmd_count == 9'd256);
  cov_split_256 :
  cover property (@(posedge clk) cmd_first && cmd_rw && cmd_split && cmd_bytes == 13'd256);
  cov_split_4352 :
  cover property (@(posedge clk) cmd_first && cmd_rw && cmd_split && cmd_bytes == 13'd4352);
  cov_write_cmd : cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_WRITE);
  cov_servo_cmd : cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_SERVO);

  // --------------------------------------------------------------------------
  // Queue at its limit with a servo command behind it
  // --------------------------------------------------------------------------
  cov_servo_behind_full :
  cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_SERVO && outstanding >= 10'd8);

  // --------------------------------------------------------------------------
  // Zone-table write during a command
  // --------------------------------------------------------------------------
  reg outstanding_sync_q;
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      outstanding_sync_q <= 1'b0;
    end else begin
      outstanding_sync_q <= (outstanding != 10'd0);
    end
  end

  cov_zone_write_busy :
  cover property (@(posedge pclk) psel && penable && pwrite && paddr == KKP_R_ZONE_CMD
                  && outstanding_sync_q);

  // --------------------------------------------------------------------------
  // Status outcomes
  // --------------------------------------------------------------------------
  cov_read_ok : cover property (@(posedge clk) stat_take && stat_read && stat_ok);
  cov_recovered :
  cover property (@(posedge clk) stat_take && stat_ok && stat_flags[KKP_F_RECOVERED]);
  cov_sync_fail : cover property (@(posedge clk) stat_take && stat_flags[KKP_F_SYNCFAIL]);
  cov_truncated : cover property (@(posedge clk) stat_take && stat_flags[KKP_F_TRUNCATED]);
  cov_illegal : cover property (@(posedge clk) stat_take && stat_flags[KKP_F_ILLEGAL]);
  cov_aborted : cover property (@(posedge clk) stat_take && stat_flags[KKP_F_ABORTED]);
  cov_forced : cover property (@(posedge clk) stat_take && stat_flags[KKP_F_FORCED]);
  cov_overrun : cover property (@(posedge clk) stat_take && stat_flags[KKP_F_OVERRUN]);
  cov_write_fault : cover property (@(posedge clk) stat_take && stat_flags[KKP_F_WFAULT]);
  cov_read_failed :
  cover property (@(posedge clk) stat_take && stat_read && !stat_ok && stat_iters != 4'd0);
  cov_iters_1 : cover property (@(posedge clk) stat_take && stat_read && stat_iters == 4'd1);
  cov_iters_2 : cover property (@(posedge clk) stat_take && stat_read && stat_iters == 4'd2);
  cov_iters_3 : cover property (@(posedge clk) stat_take && stat_read && stat_iters == 4'd3);

  // Illegal command followed by a good sector
  reg illegal_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_seen <= 1'b0;
    end else if (stat_take) begin
      illegal_seen <= stat_flags[KKP_F_ILLEGAL] || (illegal_seen && !stat_ok);
    end
  end

  cov_illegal_then_ok : cover property (@(posedge clk) stat_take && stat_ok && illegal_seen);

  // --------------------------------------------------------------------------
  // Soft averaging at the ports
  // --------------------------------------------------------------------------
  wire cmd_keep = s_cmd_tdata[22];
  wire cmd_avg = s_cmd_tdata[21];
  wire ctrl_write = psel && penable && pwrite && paddr == KKP_R_CTRL;

  cov_keep_cmd : cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_READ && cmd_keep);
  cov_avg_cmd : cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_READ && cmd_avg);
  cov_keep_avg_cmd :
  cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_READ && cmd_keep && cmd_avg);
  cov_avg_count_2 :
  cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_READ && (cmd_keep || cmd_avg)
                  && cmd_count == 9'd2);
  cov_avg_split :
  cover property (@(posedge clk) cmd_first && cmd_op == KKP_OP_READ && (cmd_keep || cmd_avg)
                  && cmd_split);

  cov_avg_alone : cover property (@(posedge clk) stat_take && stat_read && m_stat_tuser[4:0] == 5'h01);
  cov_avg_used : cover property (@(posedge clk) stat_take && m_stat_tuser[4]);
  cov_avg_store_1 : cover property (@(posedge clk) stat_take && m_stat_tuser[4:0] == 5'h12);
  cov_avg_store_3 : cover property (@(posedge clk) stat_take && m_stat_tuser[4:0] == 5'h14);
  cov_avg_store_8 : cover property (@(posedge clk) stat_take && m_stat_tuser[4:0] == 5'h19);
  cov_avg_used_ok : cover property (@(posedge clk) stat_take && m_stat_tuser[4] && stat_ok);
  cov_avg_used_failed : cover property (@(posedge clk) stat_take && m_stat_tuser[4] && !stat_ok);
  cov_avg_no_pass :
  cover property (@(posedge clk) stat_take && stat_read && stat_iters == 4'd0
                  && (stat_flags[KKP_F_SYNCFAIL] || stat_flags[KKP_F_ABORTED]));
  cov_keep_updated : cover property (@(posedge clk) stat_take && m_stat_tuser[5]);
  cov_keep_full : cover property (@(posedge clk) stat_take && m_stat_tuser[6]);
  cov_keep_busy : cover property (@(posedge clk) stat_take && m_stat_tuser[7]);
  cov_keep_forced :
  cover property (@(posedge clk) stat_take && m_stat_tuser[5] && stat_flags[KKP_F_FORCED]);
  cov_avg_recovered :
  cover property (@(posedge clk) stat_take && m_stat_tuser != 8'h00 && stat_flags[KKP_F_RECOVERED]);
  cov_avg_truncated :
  cover property (@(posedge clk) stat_take && m_stat_tuser != 8'h00 && stat_flags[KKP_F_TRUNCATED]);
  cov_avg_clr_write : cover property (@(posedge pclk) ctrl_write && pwdata[3]);

  // --------------------------------------------------------------------------
  // Servo results
  // --------------------------------------------------------------------------

  cov_servo_found : cover property (@(posedge clk) servo_take && !m_servo_tdata[0]);
  cov_servo_missing : cover property (@(posedge clk) servo_take && m_servo_tdata[0]);
  cov_servo_lowconf : cover property (@(posedge clk) servo_take && m_servo_tdata[1]);
  cov_servo_held :
  cover property (@(posedge clk) m_servo_tvalid && !m_servo_tready);

  // --------------------------------------------------------------------------
  // Servo words with the repeatable-runout fields
  // --------------------------------------------------------------------------
  localparam integer FIELD_END = 1520 / LANES;  // nominal RRO field of 12 bits

  wire        servo_rro = m_servo_tdata[7];
  wire [15:0] rro_read = m_servo_tdata[47:32];
  wire [15:0] rro_write = m_servo_tdata[31:16];
  reg         rro_due;      // a PES word without tlast was taken
  reg         pes_missing;  // that PES word had the mark missing
  reg         gate_q;
  reg  [11:0] gate_length;
  reg  [11:0] gate_last;    // length of the last servo gate
  reg         reset_seen;   // no servo word since a reset of clk

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rro_due     <= 1'b0;
      pes_missing <= 1'b0;
      gate_q      <= 1'b0;
      gate_length <= 12'd0;
      gate_last   <= 12'd0;
    end else begin
      gate_q <= servo_gate;
      if (servo_gate && !gate_q) gate_length <= 12'd1;
      else if (servo_gate && gate_length != 12'hFFF) gate_length <= gate_length + 12'd1;
      if (!servo_gate && gate_q) gate_last <= gate_length;
      if (servo_take && !servo_rro) begin
        rro_due     <= !m_servo_tlast;
        pes_missing <= m_servo_tdata[0];
      end else if (servo_take) begin
        rro_due <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    else if (servo_take) reset_seen <= 1'b0;
  end

  cov_pes_tlast : cover property (@(posedge clk) servo_take && !servo_rro && m_servo_tlast);
  cov_pes_then_rro :
  cover property (@(posedge clk) servo_take && !servo_rro && !m_servo_tlast);
  cov_rro_decoded :
  cover property (@(posedge clk) servo_take && servo_rro && m_servo_tlast && !m_servo_tdata[0]);
  cov_rro_read_min :
  cover property (@(posedge clk) servo_take && servo_rro && !m_servo_tdata[0] && rro_read == 16'hF800);
  cov_rro_read_max :
  cover property (@(posedge clk) servo_take && servo_rro && !m_servo_tdata[0] && rro_read == 16'h07FF);
  cov_rro_write_min :
  cover property (@(posedge clk) servo_take && servo_rro && !m_servo_tdata[0] && rro_write == 16'hF800);
  cov_rro_write_max :
  cover property (@(posedge clk) servo_take && servo_rro && !m_servo_tdata[0] && rro_write == 16'h07FF);
  cov_rro_parity_read : cover property (@(posedge clk) servo_take && servo_rro && m_servo_tdata[2]);
  cov_rro_parity_write : cover property (@(posedge clk) servo_take && servo_rro && m_servo_tdata[3]);
  cov_rro_lowconf : cover property (@(posedge clk) servo_take && servo_rro && m_servo_tdata[1]);

  // The mark-missing RRO word after a missing servo mark, after a gate that
  // fell before the field's end, and after a full gate with no RRO crossing
  cov_rro_servo_missing :
  cover property (@(posedge clk) servo_take && servo_rro && m_servo_tdata[0] && pes_missing);
  cov_rro_gate_fall :
  cover property (@(posedge clk) servo_take && servo_rro && m_servo_tdata[0] && !pes_missing
                  && !servo_gate && gate_last < FIELD_END);
  cov_rro_no_crossing :
  cover property (@(posedge clk) servo_take && servo_rro && m_servo_tdata[0] && !pes_missing
                  && (servo_gate || gate_last >= FIELD_END));

  // A servo gate with the wedge before still holding both its words, so
  // that four words are held or reserved
  cov_rro_four_words :
  cover property (@(posedge clk) servo_gate && !gate_q && m_servo_tvalid && !m_servo_tready
                  && !servo_rro && !m_servo_tlast);

  // RRO words with reads or writes outstanding
  cov_rro_with_traffic :
  cover property (@(posedge clk) servo_take && servo_rro && outstanding != 10'd0);

  // A PES word first after a reset of clk
  cov_pes_first_after_reset :
  cover property (@(posedge clk) rst_n && servo_take && reset_seen && !servo_rro);

  // SV_RRO writes during a wedge: ENABLE cleared with an RRO word due, ENABLE
  // set after a PES word with tlast, and BITS changed, each while the gate
  // is high
  reg        gate_sync_q;
  reg        due_sync_q;
  reg        pes_only_sync_q;
  reg [31:0] rro_written;

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      gate_sync_q     <= 1'b0;
      due_sync_q      <= 1'b0;
      pes_only_sync_q <= 1'b0;
      rro_written     <= 32'h04B0_0C00;
    end else begin
      gate_sync_q     <= servo_gate;
      due_sync_q      <= rro_due;
      pes_only_sync_q <= servo_gate && !rro_due && !pes_missing && !m_servo_tvalid;
      if (psel && penable && pwrite && paddr == 12'h090) rro_written <= pwdata;
    end
  end

  wire rro_write_access = psel && penable && pwrite && paddr == 12'h090;

  cov_rro_clear_between :
  cover property (@(posedge pclk) rro_write_access && !pwdata[0] && rro_written[0] && due_sync_q);
  cov_rro_set_in_wedge :
  cover property (@(posedge pclk) rro_write_access && pwdata[0] && !rro_written[0] && gate_sync_q);
  cov_rro_bits_in_wedge :
  cover property (@(posedge pclk) rro_write_access && pwdata[12:8] != rro_written[12:8]
                  && gate_sync_q);

  // --------------------------------------------------------------------------
  // Read gate falling inside a fragment of a read
  // --------------------------------------------------------------------------
  reg rd_gate_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gate_q <= 1'b0;
    end else begin
      rd_gate_q <= rd_gate;
    end
  end

  cov_rd_gate_fall : cover property (@(posedge clk) rd_gate_q && !rd_gate);

  // --------------------------------------------------------------------------
  // Partial groups of every count at the equalizer and the gearbox input
  // --------------------------------------------------------------------------
  cov_eq_count_0 : cover property (@(posedge clk) eq_cnt == 4'd0);
  cov_eq_count_1 : cover property (@(posedge clk) eq_cnt == 4'd1);
  cov_eq_count_2 : cover property (@(posedge clk) eq_cnt == 4'd2);
  cov_eq_count_3 : cover property (@(posedge clk) eq_cnt == 4'd3);
  cov_eq_count_4 : cover property (@(posedge clk) eq_cnt == 4'd4);
  cov_eq_count_5 : cover property (@(posedge clk) LANES >= 5 && eq_cnt == 4'd5);
  cov_eq_count_6 : cover property (@(posedge clk) LANES >= 6 && eq_cnt == 4'd6);
  cov_eq_count_7 : cover property (@(posedge clk) LANES >= 7 && eq_cnt == 4'd7);
  cov_eq_count_8 : cover property (@(posedge clk) LANES >= 8 && eq_cnt == 4'd8);

  cov_ld_count_0 : cover property (@(posedge clk) ld_cnt == 4'd0);
  cov_ld_count_1 : cover property (@(posedge clk) ld_cnt == 4'd1);
  cov_ld_count_2 : cover property (@(posedge clk) ld_cnt == 4'd2);
  cov_ld_count_3 : cover property (@(posedge clk) ld_cnt == 4'd3);
  cov_ld_count_4 : cover property (@(posedge clk) ld_cnt == 4'd4);
  cov_ld_count_5 : cover property (@(posedge clk) LANES >= 5 && ld_cnt == 4'd5);
  cov_ld_count_6 : cover property (@(posedge clk) LANES >= 6 && ld_cnt == 4'd6);
  cov_ld_count_7 : cover property (@(posedge clk) LANES >= 7 && ld_cnt == 4'd7);
  cov_ld_count_8 : cover property (@(posedge clk) LANES >= 8 && ld_cnt == 4'd8);

  // --------------------------------------------------------------------------
  // Resets in mid-traffic and an access in the first cycle after each
  // --------------------------------------------------------------------------
  reg rst_q;
  reg traffic_q;
  always @(posedge clk) begin
    rst_q     <= rst_n;
    traffic_q <= (outstanding != 10'd0);
  end

  cov_clk_reset_traffic : cover property (@(posedge clk) rst_q && !rst_n && traffic_q);

  // A reset of clk between the PES and RRO words of a wedge. The flag is
  // sampled ahead of the reset, which clears it at once.
  reg rro_due_q;
  always @(posedge clk) rro_due_q <= rro_due;

  cov_rro_reset_between : cover property (@(posedge clk) rst_q && !rst_n && rro_due_q);
  cov_clk_access_after :
  cover property (@(posedge clk) !rst_q && rst_n && (s_cmd_tvalid || m_stat_tready));

  reg presetn_q;
  always @(posedge pclk) begin
    presetn_q <= presetn;
  end

  cov_pclk_reset : cover property (@(posedge pclk) presetn_q && !presetn);
  cov_pclk_access_after : cover property (@(posedge pclk) !presetn_q && presetn && psel);

endmodule

bind kkp_top kkp_cover #(
    .LANES(LANES)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .pclk          (pclk),
    .presetn       (presetn),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pwdata        (pwdata),
    .s_cmd_tvalid  (s_cmd_tvalid),
    .s_cmd_tready  (s_cmd_tready),
    .s_cmd_tdata   (s_cmd_tdata),
    .m_stat_tvalid (m_stat_tvalid),
    .m_stat_tready (m_stat_tready),
    .m_stat_tdata  (m_stat_tdata),
    .m_stat_tuser  (m_stat_tuser),
    .m_servo_tvalid(m_servo_tvalid),
    .m_servo_tready(m_servo_tready),
    .m_servo_tdata (m_servo_tdata),
    .m_servo_tlast (m_servo_tlast),
    .servo_gate    (servo_gate),
    .rd_gate       (rd_gate),
    .eq_cnt        (eq_cnt),
    .ld_cnt        (ld_cnt)
);

// ============================================================================
// Soft averaging inside the sector buffer
// ============================================================================
// Store steps, clears and empties at the ports of the averaging store
module kkp_cover_store (
    input wire        clk,
    input wire        rst_n,
    input wire        ld_rd,
    input wire        sw_start,
    input wire [47:0] sw_lba,
    input wire        sw_busy,
    input wire        sw_done,
    input wire        sw_updated,
    input wire        sw_full,
    input wire        em_req,
    input wire [47:0] em_lba,
    input wire        av_clr,
    input wire        av_hold,
    input wire [ 3:0] av_reads,
    input wire [47:0] av_lba,
    input wire        av_clr_pend
);

  // Sampled without reset, so that the cycle a reset falls in still sees
  // the state before it
  reg rst_q;
  reg busy_q;
  reg hold_q;
  reg reads_q;

  always @(posedge clk) begin
    rst_q   <= rst_n;
    busy_q  <= sw_busy;
    hold_q  <= av_hold;
    reads_q <= av_reads != 4'd0;
  end

  wire em_match = em_req && av_reads != 4'd0 && av_lba == em_lba;

  cov_sweep_updated : cover property (@(posedge clk) sw_done && sw_updated);
  cov_sweep_full : cover property (@(posedge clk) sw_done && sw_full);
  cov_sweep_other_lba :
  cover property (@(posedge clk) sw_start && av_reads != 4'd0 && av_lba != sw_lba);
  cov_store_8 : cover property (@(posedge clk) av_reads == 4'd8);
  cov_load_store_8 : cover property (@(posedge clk) ld_rd && av_reads == 4'd8);
  cov_empty_match : cover property (@(posedge clk) em_match);
  cov_empty_no_match : cover property (@(posedge clk) em_req && !em_match);
  cov_clr_in_sweep : cover property (@(posedge clk) av_clr && sw_busy);
  cov_clr_in_avg : cover property (@(posedge clk) av_clr && av_hold && !sw_busy);
  cov_clr_merged : cover property (@(posedge clk) av_clr && av_clr_pend);
  cov_clr_idle : cover property (@(posedge clk) av_clr && !sw_busy && !av_hold);
  cov_rst_in_sweep : cover property (@(posedge clk) rst_q && !rst_n && busy_q);
  cov_rst_in_avg : cover property (@(posedge clk) rst_q && !rst_n && hold_q);
  cov_rst_store_held : cover property (@(posedge clk) rst_q && !rst_n && reads_q);

endmodule

// Staging decisions and the wait of an avg sector's first pass
module kkp_cover_order #(
    parameter integer SLOTS = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             al_vld,
    input wire             al_keep,
    input wire             al_avg,
    input wire             sg_own,
    input wire [SLOTS-1:0] avg_wait,
    input wire             we_vld
);

  cov_keep_staging_free : cover property (@(posedge clk) al_vld && al_keep && !sg_own);
  cov_keep_staging_busy : cover property (@(posedge clk) al_vld && al_keep && sg_own);
  cov_avg_alloc : cover property (@(posedge clk) al_vld && al_avg);
  cov_avg_waits : cover property (@(posedge clk) avg_wait != '0);
  cov_write_event : cover property (@(posedge clk) we_vld);

endmodule

// A combining pass that starts while the formatter holds a release
module kkp_cover_sbuf (
    input wire       clk,
    input wire       rst_n,
    input wire       dj_start,
    input wire [2:0] dj_shift,
    input wire       m_rdata_tvalid,
    input wire       m_rdata_tready
);

  cov_comb_start_held :
  cover property (@(posedge clk) dj_start && dj_shift != 3'd0 && m_rdata_tvalid && !m_rdata_tready);
  cov_shift_1 : cover property (@(posedge clk) dj_start && dj_shift == 3'd1);
  cov_shift_2 : cover property (@(posedge clk) dj_start && dj_shift == 3'd2);
  cov_shift_3 : cover property (@(posedge clk) dj_start && dj_shift == 3'd3);
  cov_shift_4 : cover property (@(posedge clk) dj_start && dj_shift == 3'd4);

endmodule

bind kkp_sbuf_store kkp_cover_store u_cover_store (
    .clk        (clk),
    .rst_n      (rst_n),
    .ld_rd      (ld_rd),
    .sw_start   (sw_start),
    .sw_lba     (sw_lba),
    .sw_busy    (sw_busy),
    .sw_done    (sw_done),
    .sw_updated (sw_updated),
    .sw_full    (sw_full),
    .em_req     (em_req),
    .em_lba     (em_lba),
    .av_clr     (av_clr),
    .av_hold    (av_hold),
    .av_reads   (av_reads),
    .av_lba     (av_lba),
    .av_clr_pend(av_clr_pend)
);

bind kkp_sbuf_order kkp_cover_order #(
    .SLOTS(SLOTS)
) u_cover_order (
    .clk     (clk),
    .rst_n   (rst_n),
    .al_vld  (al_vld),
    .al_keep (al_keep),
    .al_avg  (al_avg),
    .sg_own  (sg_own),
    .avg_wait(avg_wait),
    .we_vld  (we_vld)
);

bind kkp_sbuf kkp_cover_sbuf u_cover_sbuf (
    .clk           (clk),
    .rst_n         (rst_n),
    .dj_start      (dj_start),
    .dj_shift      (dj_shift),
    .m_rdata_tvalid(m_rdata_tvalid),
    .m_rdata_tready(m_rdata_tready)
);
