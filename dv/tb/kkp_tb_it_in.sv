// ============================================================================
// kkp_tb_it_in.sv : iterative detector input against the model
// ============================================================================

`timescale 1ps / 1ps

package kkp_tb_it_in_pkg;

  import "DPI-C" function int kkp_model_it_in(input chandle m, input longint sector, input int pass,
                                              input int frag, input int start,
                                              output bit [127:0] rec);
  import "DPI-C" function int kkp_model_it_tgt(input chandle m, input longint sector);

  bit     in_present;
  longint in_frags_matched;
  longint in_frags_cut;
  longint in_errors;

endpackage

// ============================================================================
// Monitor
// ============================================================================
// Each fragment that the sector buffer presents to the iterative instance is
// collected whole, baud by baud (sample, erasure flag and prior), and must
// match the next expected pass of one unreleased sector, as the LLR monitor
// matches the output. A pass cut by it_abort ends with a closing group of one
// zero baud, so a cut fragment is a prefix of its pass followed by that baud.
module kkp_tb_it_in_mon #(
    parameter integer LANES = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               pk_vld,
    input wire [3:0]         pk_cnt,
    input wire [LANES*8-1:0] pk_smp,
    input wire [LANES-1:0]   pk_era,
    input wire               pk_sof,
    input wire               pk_eof,
    input wire [23:0]        eq_tgt,
    input wire [LANES*6-1:0] sd_prior
);

  import kkp_tb_pkg::*;
  import kkp_tb_it_in_pkg::*;

  bit         enabled;
  int         seen_episode;
  bit         open;
  bit [14:0]  baud [$];
  bit [23:0]  tgt_first;
  bit         tgt_steady;
  time        time_sof;
  int         next_pass [longint];
  int         next_frag [longint];

  initial begin
    enabled = is_iterative_path($sformatf("%m"));
    if (enabled) in_present = 1'b1;
  end

  function automatic void fail(input string text);
    in_errors++;
    if (in_errors <= 8) $error("[it_in stream] %s", text);
  endfunction

  // First baud that differs from one expected fragment, -1 when it matches.
  // A cut fragment is compared up to its closing baud.
  function automatic int differs(input longint sector, input int pass, input int frag,
                                 input bit cut, output int length, output bit [14:0] expected);
    bit [127:0] rec;
    int         compare;
    length   = kkp_model_it_in(model, sector, pass, frag, 0, rec);
    expected = '0;
    if (length < 0) return 0;
    if (!cut && baud.size() != length) return baud.size() < length ? baud.size() : length;
    if (cut && baud.size() > length) return length;
    compare = cut ? baud.size() - 1 : baud.size();
    for (int start = 0; start < compare; start += 8) begin
      void'(kkp_model_it_in(model, sector, pass, frag, start, rec));
      for (int k = 0; k < 8 && start + k < compare; k++) begin
        expected = rec[16*k+:15];
        if (baud[start+k] !== expected) return start + k;
      end
    end
    if (kkp_model_it_tgt(model, sector) != int'(tgt_first)) return -2;
    return -1;
  endfunction

  function automatic void fragment_end(input bit closed);
    longint    low;
    longint    sector;
    longint    best_sector;
    int        passes;
    int        frags;
    int        pass;
    int        frag;
    int        at;
    int        length;
    int        best_at;
    int        best_pass;
    int        best_frag;
    bit        cut;
    bit        found;
    bit [14:0] expected;
    bit [14:0] best_expected;

    // A fragment shorter than whole groups plus a closing baud of zero is cut
    cut = closed && baud.size() % LANES == 1 && baud[baud.size()-1] == '0;
    if (!closed) fail($sformatf("fragment from %0t restarted by pk_sof before its pk_eof", time_sof));
    if (!tgt_steady) fail($sformatf("fragment from %0t: eq_tgt changed within the fragment", time_sof));

    found       = 1'b0;
    best_at     = -3;
    best_sector = -1;
    best_pass   = 0;
    best_frag   = 0;
    low         = 0;
    while (it_released.exists(low)) low++;
    for (sector = low; !found && sector < low + 64; sector++) begin
      if (it_released.exists(sector)) continue;
      if (kkp_model_it_info(model, sector, passes, frags) != 1) break;
      if (!next_pass.exists(sector)) begin
        next_pass[sector] = 1;
        next_frag[sector] = 0;
      end
      pass = next_pass[sector];
      frag = next_frag[sector];
      if (pass > passes + 1) continue;

      // The pass after a converged decoder pass may begin but must be cut
      at = differs(sector, pass, frag, 1'b0, length, expected);
      if (at == -1 && pass == passes + 1) at = length;
      if (at == -1) begin
        found = 1'b1;
        in_frags_matched++;
        if (frag + 1 < frags) begin
          next_frag[sector] = frag + 1;
        end else begin
          next_frag[sector] = 0;
          next_pass[sector] = pass + 1;
        end
      end else if (cut && differs(sector, pass, frag, 1'b1, length, expected) == -1) begin
        found = 1'b1;
        in_frags_cut++;
      end else if (at > best_at) begin
        best_at       = at;
        best_sector   = sector;
        best_pass     = pass;
        best_frag     = frag;
        best_expected = expected;
      end
    end
    if (!found) begin
      if (best_sector < 0)
        fail($sformatf("fragment of %0d bauds from %0t matches no expected iterative pass",
                       baud.size(), time_sof));
      else if (best_at == -2)
        fail($sformatf("fragment of %0d bauds from %0t: sector %0d pass %0d fragment %0d, target 0x%06h, seen 0x%06h",
                       baud.size(), time_sof, best_sector, best_pass, best_frag,
                       kkp_model_it_tgt(model, best_sector), tgt_first));
      else
        fail($sformatf("fragment of %0d bauds from %0t: nearest is sector %0d pass %0d fragment %0d, first difference at baud %0d, expected prior/era/sample %h, seen %h",
                       baud.size(), time_sof, best_sector, best_pass, best_frag, best_at,
                       best_expected, best_at < baud.size() ? baud[best_at] : 15'h0));
    end
    baud.delete();
    open = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!enabled) begin
    end else if (rst_n !== 1'b1 || episode != seen_episode || model == null) begin
      baud.delete();
      open         = 1'b0;
      seen_episode = episode;
      next_pass.delete();
      next_frag.delete();
    end else if (pk_vld === 1'b1) begin
      if (pk_sof) begin
        if (open) fragment_end(1'b0);
        open       = 1'b1;
        time_sof   = $time;
        tgt_first  = eq_tgt;
        tgt_steady = 1'b1;
      end
      if (!open) begin
        fail("group outside a fragment");
      end else begin
        if (eq_tgt !== tgt_first) tgt_steady = 1'b0;
        if (pk_cnt == 0 || pk_cnt > LANES || (!pk_eof && pk_cnt != LANES))
          fail($sformatf("group with count %0d%s", pk_cnt, pk_eof ? " at the fragment end" : ""));
        for (int k = 0; k < LANES; k++) begin
          if (k < pk_cnt) begin
            baud.push_back({sd_prior[6*k+:6], pk_era[k], pk_smp[8*k+:8]});
          end else if (pk_smp[8*k+:8] !== 8'h0 || pk_era[k] !== 1'b0 || sd_prior[6*k+:6] !== 6'h0) begin
            fail($sformatf("lane %0d above the count %0d carries a sample, erasure or prior", k,
                           pk_cnt));
          end
        end
        if (pk_eof) fragment_end(1'b1);
      end
    end
  end

endmodule

`ifdef KKP_TB_MON_IT_IN
bind kkp_sdet kkp_tb_it_in_mon #(
    .LANES(LANES)
) u_tb_it_in_mon (
    .clk     (clk),
    .rst_n   (rst_n),
    .pk_vld  (pk_vld),
    .pk_cnt  (pk_cnt),
    .pk_smp  (pk_smp),
    .pk_era  (pk_era),
    .pk_sof  (pk_sof),
    .pk_eof  (pk_eof),
    .eq_tgt  (eq_tgt),
    .sd_prior(sd_prior)
);
`endif
