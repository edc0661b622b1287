// ============================================================================
// kkp_tb_streams.sv : unit-boundary stream monitors against the model
// ============================================================================

`timescale 1ps / 1ps

// ============================================================================
// Generic stream monitor
// ============================================================================
// One record per cycle that carries a baud, a sample or a marker, compared in
// sequence with the model's record of the same stream. Records the block
// produces before the model has queued them wait in order.
module kkp_tb_stream_mon #(
    parameter integer STREAM = 0
) (
    input wire          clk,
    input wire          rst_n,
    input wire          carry,
    input wire          sof,
    input wire          frag_end,
    input wire [2047:0] rec
);

  import kkp_tb_pkg::*;

  bit [2047:0] pend [$];
  int          seen_episode;
  bit          enabled;
  int          frag;

  // The soft detector's iterative instance shares the module, so only the
  // streaming instance is compared here
  function automatic bit is_iterative(input string path);
    return is_iterative_path(path);
  endfunction

  // Partial-group counts seen, a cover point of the test plan
  covergroup cg_count with function sample (bit [3:0] count);
    coverpoint count {bins lanes[] = {[0 : 8]};}
  endgroup
  cg_count cov_count = new();

  initial begin
    enabled = !(STREAM == STREAM_SD && is_iterative($sformatf("%m")));
    if (enabled) stream_seen[STREAM] = 1'b1;
  end

  function automatic void drain();
    bit [2047:0] expected;
    bit [2047:0] got;
    int          rc;
    while (pend.size() != 0 && !stream_absent[STREAM]) begin
      rc = kkp_model_exp_stream(model, STREAM, expected);
      if (rc < 0) begin
        stream_absent[STREAM] = 1'b1;
        pend.delete();
        return;
      end
      if (rc == 0) return;
      got      = lane_mask(STREAM, pend.pop_front());
      expected = lane_mask(STREAM, expected);
      stream_records[STREAM]++;
      if (got !== expected) begin
        stream_mismatch(STREAM, stream_records[STREAM] - 1);
        if (stream_errors[STREAM] <= 8)
          $error("[%s stream] record %0d: expected %h, seen %h", stream_name(STREAM),
                 stream_records[STREAM] - 1, expected[255:0], got[255:0]);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!enabled || rst_n !== 1'b1 || episode != seen_episode || model == null) begin
      pend.delete();
      seen_episode = episode;
      frag         = STREAM == STREAM_SM ? 0 : -1;
    end else begin
      if (sof === 1'b1) frag++;
      if (carry !== 1'b0 && frag_skip(frag)) begin
        stream_skipped[STREAM]++;
      end else if (carry !== 1'b0) begin
        pend.push_back(rec);
        if (STREAM == STREAM_EQ) cov_count.sample(rec[3:0]);
        if (STREAM == STREAM_PK) cov_count.sample(rec[4:1]);
      end
      if (frag_end === 1'b1) frag++;
      drain();
    end
    if (enabled) stream_pending[STREAM] = pend.size();
  end

endmodule

// ============================================================================
// Front-end monitor
// ============================================================================
// The model's front-end record holds both readers, laid out as a per-reader
// bus. Each kkp_fe instance compares its own reader's slice, and the two
// instances share the records popped from the model. The front end is valid
// in every cycle, but the model only predicts the cycles from a fragment's
// start marker to its end marker, so only those are compared.
module kkp_tb_fe_mon (
    input wire          clk,
    input wire          rst_n,
    input wire          fe_vld,
    input wire [2047:0] fe_smp,
    input wire [63:0]   fe_era,
    input wire          fe_sof,
    input wire          fe_sof_cmd,
    input wire          fe_eof
);

  import kkp_tb_pkg::*;

  int          reader;
  bit [2047:0] pend [$];
  int          seen_episode;
  bit          in_frag;
  int          frag;

  // Reader index from the instance path: the last bracketed index, or else
  // the digits ending the unit's instance name
  function automatic int reader_of(input string path);
    int index;
    int value;
    int digits;
    index = -1;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") begin
        value = 0;
        for (int j = i + 1; j < path.len() && path[j] >= "0" && path[j] <= "9"; j++)
          value = value * 10 + (path[j] - "0");
        index = value;
      end
    end
    if (index >= 0) return index;
    for (int i = path.len() - 1; i > 0; i--) begin
      if (path[i] == ".") begin
        digits = 0;
        value  = 0;
        for (int j = i - 1; j >= 0 && path[j] >= "0" && path[j] <= "9"; j--) begin
          value = value + (path[j] - "0") * (10 ** digits);
          digits++;
        end
        return digits != 0 ? value : 0;
      end
    end
    return 0;
  endfunction

  initial begin
    stream_seen[STREAM_FE] = 1'b1;
    reader = reader_of($sformatf("%m"));
  end

  function automatic bit [2047:0] slice(input bit [2047:0] expected);
    bit [2047:0] part;
    int          lanes;
    int          readers;
    int          era_lsb;
    lanes   = tb_lanes;
    readers = tb_readers;
    era_lsb = 1 + readers * lanes * 10;
    part    = '0;
    part[0] = expected[0];
    for (int b = 0; b < lanes * 10; b++) part[1+b] = expected[1+reader*lanes*10+b];
    for (int l = 0; l < lanes; l++) part[1+lanes*10+l] = expected[era_lsb+reader*lanes+l];
    for (int m = 0; m < 3; m++) part[1+lanes*11+m] = expected[era_lsb+readers*lanes+m];
    return part;
  endfunction

  function automatic void drain();
    bit [2047:0] expected;
    bit [2047:0] got;
    int          rc;
    while (pend.size() != 0 && !stream_absent[STREAM_FE]) begin
      rc = fe_record(reader, expected);
      if (rc < 0) begin
        stream_absent[STREAM_FE] = 1'b1;
        pend.delete();
        return;
      end
      if (rc == 0) return;
      got      = pend.pop_front();
      expected = slice(expected);
      stream_records[STREAM_FE]++;
      if (got !== expected) begin
        stream_mismatch(STREAM_FE, stream_records[STREAM_FE] - 1);
        if (stream_errors[STREAM_FE] <= 8)
          $error("[fe stream] reader %0d record %0d: expected %h, seen %h", reader,
                 fe_next[reader] - 1, expected[255:0], got[255:0]);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || episode != seen_episode || model == null) begin
      pend.delete();
      seen_episode = episode;
      in_frag      = 1'b0;
      frag         = -1;
      fe_flush();
    end else begin
      if (fe_sof === 1'b1) begin
        in_frag = 1'b1;
        frag++;
      end
      if (in_frag && frag_skip(frag) && reader == 0) stream_skipped[STREAM_FE]++;
      if (in_frag && !frag_skip(frag)) pend.push_back(fe_pack(fe_vld, fe_smp, fe_era, fe_sof, fe_sof_cmd, fe_eof));
      if (fe_eof === 1'b1) in_frag = 1'b0;
      drain();
    end
    if (reader == 0) stream_pending[STREAM_FE] = pend.size();
  end

  function automatic bit [2047:0] fe_pack(input bit vld, input bit [2047:0] smp, input bit [63:0] era,
                                          input bit sof, input bit sof_cmd, input bit eof);
    bit [2047:0] part;
    int          lanes;
    lanes   = tb_lanes;
    part    = '0;
    part[0] = vld;
    for (int b = 0; b < lanes * 10; b++) part[1+b] = smp[b];
    for (int l = 0; l < lanes; l++) part[1+lanes*10+l] = era[l];
    part[1+lanes*11]   = sof;
    part[1+lanes*11+1] = sof_cmd;
    part[1+lanes*11+2] = eof;
    return part;
  endfunction

endmodule

// ============================================================================
// Iterative soft-detector monitor
// ============================================================================
// The order of iterative passes depends on the schedule, so each fragment of
// a pass is collected whole and compared with the next expected pass of every
// unreleased sector, LLR by LLR, and must match one of them. A fragment cut
// short by an abort is compared as far as its LLRs do not depend on the cut.
// An iterative pass may begin at a decoder pass's extrinsic write-out, so a
// cut pass can also follow a decoder pass that then converged.
module kkp_tb_it_mon #(
    parameter integer LANES = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               sd_vld,
    input wire [3:0]         sd_cnt,
    input wire [LANES*6-1:0] sd_llr,
    input wire               sd_sof,
    input wire               sd_eof
);

  import kkp_tb_pkg::*;

  bit      enabled;
  int      seen_episode;
  bit      open;
  int      llr [$];
  longint  fragments;
  time     time_sof;

  initial begin
    enabled = is_iterative_path($sformatf("%m"));
    if (enabled) it_mon_present = 1'b1;
  end

  // First difference against one expected fragment, -1 when it matches
  function automatic int differs(input longint sector, input int pass, input int frag,
                                 input bit whole, output int length, output int expected);
    bit [63:0] rec;
    int        compare;
    length   = kkp_model_it_llr(model, sector, pass, frag, 0, rec);
    expected = 0;
    if (length < 0) return 0;
    if (whole && llr.size() > length) return length;
    if (!whole && llr.size() > length) return length;
    // A fragment closed early by an abort changes the last two windows
    compare = llr.size() < length ? llr.size() - 2 * 32 - LANES : llr.size();
    for (int start = 0; start < compare; start += 8) begin
      void'(kkp_model_it_llr(model, sector, pass, frag, start, rec));
      for (int k = 0; k < 8 && start + k < compare; k++) begin
        expected = int'($signed(rec[6*k+:6]));
        if (llr[start+k] != expected) return start + k;
      end
    end
    return -1;
  endfunction

  function automatic void fragment_end(input bit whole);
    longint sector;
    longint best_sector;
    int     passes;
    int     frags;
    int     pass;
    int     frag;
    int     at;
    int     length;
    int     expected;
    int     best_at;
    int     best_pass;
    int     best_frag;
    int     best_length;
    int     best_expected;
    bit     found;
    found     = 1'b0;
    best_at   = -2;
    best_sector = -1;
    best_pass = 0;
    best_frag = 0;
    best_length = 0;
    best_expected = 0;
    while (it_released.exists(it_low)) it_low++;
    for (sector = it_low; !found && sector < it_low + 64; sector++) begin
      if (it_released.exists(sector)) continue;
      if (kkp_model_it_info(model, sector, passes, frags) != 1) break;
      if (!it_next_pass.exists(sector)) begin
        it_next_pass[sector] = 1;
        it_next_frag[sector] = 0;
      end
      pass = it_next_pass[sector];
      frag = it_next_frag[sector];
      if (pass > passes + 1) continue;
      at = differs(sector, pass, frag, whole, length, expected);

      // The pass after a converged decoder pass may begin and must be cut
      if (at < 0 && pass == passes + 1 && llr.size() >= length) at = length;
      if (at < 0) begin
        found = 1'b1;
        if (whole && llr.size() == length) begin
          it_frags_matched++;
          if (frag + 1 < frags) begin
            it_next_frag[sector] = frag + 1;
          end else begin
            it_next_frag[sector] = 0;
            it_next_pass[sector] = pass + 1;
          end
        end else begin
          it_frags_cut++;
        end
      end else if (at > best_at) begin
        best_at       = at;
        best_sector   = sector;
        best_pass     = pass;
        best_frag     = frag;
        best_length   = length;
        best_expected = expected;
      end
    end
    if (!found) begin
      it_errors++;
      if (it_errors <= 8) begin
        if (best_sector < 0)
          $error("[it stream] fragment of %0d LLRs from %0t matches no expected iterative pass",
                 llr.size(), time_sof);
        else
          $error("[it stream] fragment of %0d LLRs from %0t: nearest is sector %0d pass %0d fragment %0d (%0d LLRs), first difference at baud %0d, expected %0d, seen %0d",
                 llr.size(), time_sof, best_sector, best_pass, best_frag, best_length, best_at,
                 best_expected, best_at < llr.size() ? llr[best_at] : 0);
      end
    end
    llr.delete();
    open = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!enabled) begin
    end else if (rst_n !== 1'b1 || episode != seen_episode || model == null) begin
      llr.delete();
      open         = 1'b0;
      seen_episode = episode;
    end else if (sd_vld === 1'b1) begin
      if (sd_sof) begin
        if (open) fragment_end(1'b0);
        open      = 1'b1;
        time_sof = $time;
      end
      if (open) begin
        if (sd_cnt == 0 || sd_cnt > LANES) begin
          it_errors++;
          $error("[it stream] LLR group with count %0d", sd_cnt);
        end
        for (int k = 0; k < sd_cnt && k < LANES; k++) llr.push_back(int'($signed(sd_llr[6*k+:6])));
        if (sd_eof) begin
          fragment_end(1'b1);
          fragments++;
        end
      end else begin
        it_errors++;
        if (it_errors <= 8) $error("[it stream] LLR group outside a fragment");
      end
    end
  end

endmodule

// ============================================================================
// Binds
// ============================================================================
// One define per stream turns its monitor on, so a unit whose ports change can
// be left out without losing the others. The signal names are those of the
// Kokopu-RDC Microarchitecture.
`ifdef KKP_TB_MON_FE
bind kkp_fe kkp_tb_fe_mon u_tb_fe_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .fe_vld    (fe_vld),
    .fe_smp    (2048'(fe_smp)),
    .fe_era    (64'(fe_era)),
    .fe_sof    (fe_sof),
    .fe_sof_cmd(fe_sof_cmd),
    .fe_eof    (fe_eof)
);
`endif

`ifdef KKP_TB_MON_BD
bind kkp_itr kkp_tb_stream_mon #(
    .STREAM(1)
) u_tb_bd_mon (
    .clk  (clk),
    .rst_n(rst_n),
    .carry(bd_cnt != 0 || bd_sof || bd_sof_cmd || bd_eof),
    .sof  (bd_sof),
    .frag_end(1'b0),
    .rec  (2048'({bd_eof, bd_sof_cmd, bd_sof, bd_era, bd_smp, bd_cnt}))
);
`endif

`ifdef KKP_TB_MON_EQ
bind kkp_eq kkp_tb_stream_mon #(
    .STREAM(2)
) u_tb_eq_mon (
    .clk  (clk),
    .rst_n(rst_n),
    .carry(eq_cnt != 0 || eq_sof || eq_sof_cmd || eq_eof),
    .sof  (eq_sof),
    .frag_end(1'b0),
    .rec  (2048'({eq_tgt, eq_eof, eq_sof_cmd, eq_sof, eq_era, eq_smp, eq_cnt}))
);
`endif

`ifdef KKP_TB_MON_LD
bind kkp_ldet kkp_tb_stream_mon #(
    .STREAM(3)
) u_tb_ld_mon (
    .clk  (clk),
    .rst_n(rst_n),
    .carry(ld_cnt != 0 || ld_sof || ld_sof_cmd || ld_eof),
    .sof  (ld_sof),
    .frag_end(1'b0),
    .rec  (2048'({ld_eof, ld_sof_cmd, ld_sof, ld_era, ld_yg, ld_ideal, ld_dec, ld_smp, ld_cnt}))
);
`endif

`ifdef KKP_TB_MON_PK
bind kkp_gbox kkp_tb_stream_mon #(
    .STREAM(4)
) u_tb_pk_mon (
    .clk  (clk),
    .rst_n(rst_n),
    .carry(pk_vld || pk_sof || pk_sof_cmd || pk_eof),
    .sof  (pk_sof),
    .frag_end(1'b0),
    .rec  (2048'({pk_eof, pk_sof_cmd, pk_sof, pk_era, pk_dec, pk_smp, pk_cnt, pk_vld}))
);
`endif

`ifdef KKP_TB_MON_SM
bind kkp_smd kkp_tb_stream_mon #(
    .STREAM(5)
) u_tb_sm_mon (
    .clk  (clk),
    .rst_n(rst_n),
    .carry(sm_pre || sm_track || sm_align || sm_fail),
    .sof  (1'b0),
    .frag_end(sm_align || sm_fail),
    .rec  (2048'({sm_fail, sm_align_rec, sm_align_idx, sm_align, sm_track, sm_pre}))
);
`endif

`ifdef KKP_TB_MON_SD
bind kkp_sdet kkp_tb_stream_mon #(
    .STREAM(6)
) u_tb_sd_mon (
    .clk  (clk),
    .rst_n(rst_n),
    .carry(sd_vld || sd_sof || sd_eof),
    .sof  (sd_sof),
    .frag_end(1'b0),
    .rec  (2048'({sd_eof, sd_sof, sd_llr, sd_cnt, sd_vld}))
);
`endif

`ifdef KKP_TB_MON_IT
bind kkp_sdet kkp_tb_it_mon #(
    .LANES(LANES)
) u_tb_it_mon (
    .clk   (clk),
    .rst_n (rst_n),
    .sd_vld(sd_vld),
    .sd_cnt(sd_cnt),
    .sd_llr(sd_llr),
    .sd_sof(sd_sof),
    .sd_eof(sd_eof)
);
`endif
