// ============================================================================
// tb_kkp_top_slot.svh : slot account of reads cut short
// ============================================================================

  // ==========================================================================
  // Limits of the stimulus
  // ==========================================================================
  localparam int SA_WHOLE = 0;
  localparam int SA_PRE   = 1;
  localparam int SA_DATA  = 2;

  // Forms of an episode's commands
  localparam int SA_EACH  = 0;  // one a sector, each taken a placed time before its gate
  localparam int SA_ONCE  = 1;  // one a sector, every word sent at once
  localparam int SA_ONE   = 2;  // one command for the whole episode
  localparam int SA_FORMS = 3;

  localparam int SA_DATA_FIRST  = 300;   // data bit at which a data cut falls
  localparam int SA_DATA_LAST   = 3300;
  localparam int SA_RUN_MIN     = 2;
  localparam int SA_RUN_MAX     = 16;
  localparam int SA_CUT_PERCENT = 80;    // chance that a sector of a run is cut
  localparam int SA_QDEPTH      = 8;     // reads that may be outstanding
  localparam int SA_NATURAL     = -2;    // gap of the track, after a whole sector
  localparam int SA_ZONE_KEEP   = 80;    // chance that a command keeps the zone

  // Recorded field positions, in bits from the first preamble bit
  localparam int SA_SM1_END  = 160;
  localparam int SA_PART_A   = 1024;
  localparam int SA_SM2_BITS = 32;
  localparam int SA_FRAME    = 37072;

  // Bands of the gap from a cut sector's fall to a whole sector's rise
  localparam int SA_BANDS = 3;
  localparam int SA_BAND_LOW  [SA_BANDS] = '{4, 16, 64};
  localparam int SA_BAND_HIGH [SA_BANDS] = '{15, 63, 160};

  // A capture this close to the newest sector's age limit is a stimulus
  // error. A whole sector spans 0.996 of its sector time at the fastest
  // disk, well clear of the limit, and a cut one far less.
  localparam int SA_AGE_BAND = 8;

  // Outcomes of the slot account
  localparam int SA_HELD      = 0;
  localparam int SA_OVERRUN   = 1;
  localparam int SA_DISPLACED = 2;
  localparam int SA_UNPLACED  = 3;

  // ==========================================================================
  // Plan and account of every read sector, in command order
  // ==========================================================================
  // The capture of a sector starts a fixed number of cycles after its first
  // gate is sampled high, and its slot is free from a fixed number of cycles
  // before its status word is taken, m_stat_tready being high. The account
  // needs only the sum of the two, the capture delay, which the
  // specification does not give. Every delay in a range is kept as a
  // candidate, each with its own account, and a candidate is dropped when a
  // status word contradicts it. The test fails when none is left.
  bit     sa_on;
  int     sa_kind  [$];
  int     sa_bit   [$];   // preamble or data bit of a cut
  int     sa_gap   [$];   // planned cycles from the last fall, -1 none
  int     sa_zone  [$];
  int     sa_form  [$];
  int     sa_first [$];   // first sector of its episode
  longint sa_rise  [$];   // edge that first sampled its gate high
  longint sa_time  [$];   // its own sector time in cycles
  longint sa_stat  [$];   // edge that took its status word
  int     sa_seen_gap [$];
  bit     sa_live  [int]; // capture delays still possible
  int     sa_delay_min;
  int     sa_delay_max;
  int     sa_reads;
  int     sa_rises;
  longint sa_fall;
  bit     sa_gate_before;

  // Expansion state
  int      sa_gen_zone_low;
  int      sa_gen_zone_top;

  // Cases reached
  int sa_passed;
  int sa_failed;
  int sa_displaced;
  int sa_overrun;
  int sa_displaced_kind [3];
  int sa_whole_after_cut;
  int sa_band_reached [SA_BANDS];
  int sa_ratio_low;
  int sa_ratio_top;
  int sa_form_reached [SA_FORMS];
  int sa_narrowed;
  int sa_band_hits;
  int sa_need;
  bit sa_need_bands;

  initial begin
    if (!$value$plusargs("slot_need=%d", sa_need)) sa_need = 0;
    sa_need_bands = $test$plusargs("slot_bands");
    if (!$value$plusargs("slot_delay_min=%d", sa_delay_min)) sa_delay_min = 1;
    if (!$value$plusargs("slot_delay_max=%d", sa_delay_max)) sa_delay_max = 400;
  end

  function automatic void sa_episode_open();
    sa_on = 1'b0;
    sa_kind.delete();
    sa_bit.delete();
    sa_gap.delete();
    sa_zone.delete();
    sa_form.delete();
    sa_first.delete();
    sa_rise.delete();
    sa_time.delete();
    sa_stat.delete();
    sa_seen_gap.delete();
    sa_live.delete();
    for (int k = sa_delay_min; k <= sa_delay_max; k++) sa_live[k] = 1'b1;
    sa_reads = 0;
  endfunction

  function automatic string sa_kind_text(input int n);
    case (sa_kind[n])
      SA_WHOLE: return "read whole";
      SA_PRE:   return $sformatf("cut at preamble bit %0d", sa_bit[n]);
      default:  return $sformatf("cut at data bit %0d", sa_bit[n]);
    endcase
  endfunction

  function automatic longint sa_lba(input int n);
    return n < cut_role_lba.size() ? cut_role_lba[n] : -1;
  endfunction

  // ==========================================================================
  // Expansion of a reclaim line
  // ==========================================================================
  // Bits from the first preamble bit to data bit n
  function automatic int sa_data_at(input int n);
    return n < SA_PART_A ? SA_SM1_END + n : SA_SM1_END + SA_SM2_BITS + n;
  endfunction

  function automatic string sa_text(input string line, input string key);
    int start;
    int stop;
    for (int i = 0; i + key.len() + 1 < line.len(); i++)
      if (line.substr(i, i + key.len() + 1) == {" ", key, "="}) begin
        start = i + key.len() + 2;
        stop  = start;
        while (stop < line.len() && line[stop] != " ") stop++;
        return line.substr(start, stop - 1);
      end
    return "";
  endfunction

  function automatic void sa_sector(input int kind, input int cut_bit, input int gap, input int zone,
                                    input int form, input int first, input longint lba);
    cut_role.push_back(CUT_SLOT);
    cut_role_lba.push_back(lba);
    cut_planned[CUT_SLOT]++;
    sa_kind.push_back(kind);
    sa_bit.push_back(cut_bit);
    sa_gap.push_back(gap);
    sa_zone.push_back(zone);
    sa_form.push_back(form);
    sa_first.push_back(first);
    sa_rise.push_back(-1);
    sa_time.push_back(0);
    sa_stat.push_back(-1);
    sa_seen_gap.push_back(-1);
  endfunction

  // Bits from the first preamble bit to the cycle with the gate low
  function automatic real sa_fall_at(input int kind, input int cut_bit);
    case (kind)
      SA_WHOLE: return real'(SA_FRAME) + cut_lag;
      SA_PRE:   return real'(cut_bit);
      default:  return real'(sa_data_at(cut_bit));
    endcase
  endfunction

  // The episode as a directed line, so that a failing one can be run alone
  function automatic void sa_show(input int form, input int kinds[$], input int bits[$],
                                  input int gaps[$], input int takes[$], input int zones[$],
                                  input int offset, input longint lba);
    string text;
    string item;
    text = "";
    foreach (kinds[k]) begin
      item = kinds[k] == SA_WHOLE ? "whole" :
             $sformatf("%s%0d", kinds[k] == SA_PRE ? "pre" : "data", bits[k]);
      if (gaps[k] >= 0) item = $sformatf("%s@%0d", item, gaps[k]);
      if (form == SA_EACH && k > 0) item = $sformatf("%s/%0d", item, takes[k]);
      if (zones[k] != zones[0]) item = $sformatf("%s:%0d", item, zones[k]);
      text = k == 0 ? item : {text, ",", item};
    end
    $display("[tb] episode: cut sequence=%s zone=%0d lba=%0d take=%0d offset=%0d plan=%s",
             form == SA_EACH ? "each" : form == SA_ONCE ? "once" : "one", zones[0], lba,
             takes[0], offset, text);
  endfunction

  // Lines of one episode. Each command of a sector ends its play at its
  // gate's fall (stop), so that the next gate is placed from that fall. In
  // the form of one command, each cut moves the next gate up to its gap.
  function automatic void sa_emit(input int form, input int kinds[$], input int bits[$],
                                  input int gaps[$], input int takes[$], input int zones[$],
                                  input int offset, input longint lba);
    int first;
    int count;
    first = cut_role.size();
    count = kinds.size();
    sa_show(form, kinds, bits, gaps, takes, zones, offset, lba);
    cut_channel(offset);
    if (form == SA_ONE) begin
      for (int k = 0; k + 1 < count; k++)
        if (kinds[k] != SA_WHOLE) begin
          cut_port_lines.push_back($sformatf("gate drop sector=%0d at=%0.4f next=%0d", k,
                                             sa_fall_at(kinds[k], bits[k]), gaps[k+1]));
          cut_model_lines.push_back(cut_port_lines[$]);
        end
      cut_port_lines.push_back($sformatf("read zone=%0d count=%0d stop=%0d lba=%0d take=%0d",
                                         zones[0], count, count, lba, takes[0]));
      cut_model_lines.push_back(cut_port_lines[$]);
      cut_gen_drain = 1'b1;
      cut_plan(-1, takes[0], count, CUT_RECLAIM, cut_other_step(zones[0]), 1'b0, 0.0, -1, offset,
               1'b0, lba, zones[0]);
      for (int k = 0; k < count; k++)
        sa_sector(kinds[k], bits[k], k == 0 ? -1 : gaps[k], zones[0], form, first, lba + k);
      cut_gen_zone  = zones[0];
      cut_gen_first = 1'b0;
      cut_gen_drain = 1'b0;
      return;
    end
    for (int k = 0; k < count; k++) begin
      int after;
      int model_take;
      bit other;
      after = k == 0 ? -1 : gaps[k];
      if (k == 0) model_take = takes[k];
      else if (form == SA_ONCE || takes[k] > after + 1) model_take = after + 1;
      else model_take = takes[k];
      if (kinds[k] != SA_WHOLE) begin
        cut_port_lines.push_back($sformatf("gate drop sector=0 at=%0.4f",
                                           sa_fall_at(kinds[k], bits[k])));
        cut_model_lines.push_back(cut_port_lines[$]);
      end
      if (form == SA_ONCE && k > 0)
        cut_port_lines.push_back($sformatf("read zone=%0d count=1 stop=1 lba=%0d", zones[k],
                                           lba + k));
      else
        cut_port_lines.push_back($sformatf("read zone=%0d count=1 stop=1 lba=%0d take=%0d",
                                           zones[k], lba + k, takes[k]));
      cut_model_lines.push_back($sformatf("read zone=%0d count=1 stop=1 lba=%0d take=%0d",
                                          zones[k], lba + k, model_take));
      other = cut_other_step(zones[k]);
      cut_gen_drain = k == 0;
      cut_plan(after, form == SA_ONCE && k > 0 ? -1 : takes[k], 1, CUT_RECLAIM, other, 1'b1,
               sa_fall_at(kinds[k], bits[k]), -1, offset, 1'b0, lba + k, zones[k]);
      cut_free_take[cut_free_take.size()-1] = form == SA_ONCE && k > 0;
      sa_sector(kinds[k], bits[k], after, zones[k], form, first, lba + k);
      cut_gen_zone  = zones[k];
      cut_gen_first = 1'b0;
      cut_gen_drain = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Random episodes
  // --------------------------------------------------------------------------
  function automatic int sa_draw_gap(input bit step_change, input int fixed_band);
    int band;
    int gap;
    band = fixed_band >= 0 ? fixed_band : cut_rnd.below(SA_BANDS);
    gap  = cut_between(SA_BAND_LOW[band], SA_BAND_HIGH[band]);
    if (step_change && gap < CUT_GAP_STEP) gap = cut_between(CUT_GAP_STEP, CUT_GAP_MAX);
    return gap;
  endfunction

  // cut_flags gives, for each sector, whether it is cut. The form, zones,
  // gaps, takes, cut bits and disk speed are drawn, except a fixed form,
  // zone and band of the last gap where given (not negative).
  function automatic void sa_random(input bit cut_flags[$], input longint lba,
                                    input int fixed_form = -1, input int fixed_zone = -1,
                                    input int fixed_band = -1);
    int  kinds[$];
    int  bits[$];
    int  gaps[$];
    int  takes[$];
    int  zones[$];
    int  form;
    int  zone;
    int  offset;
    int  count;
    count = cut_flags.size();
    form  = fixed_form >= 0 ? fixed_form : cut_rnd.below(SA_FORMS);
    if (count > SA_QDEPTH) form = SA_ONE;
    zone   = cut_rnd.below(2) ? sa_gen_zone_top : sa_gen_zone_low;
    if (fixed_zone >= 0) zone = fixed_zone;
    offset = cut_between(-CUT_OFFSET, CUT_OFFSET);
    for (int k = 0; k < count; k++) begin
      bit change;
      if (!cut_flags[k]) begin
        kinds.push_back(SA_WHOLE);
        bits.push_back(0);
      end else if (cut_rnd.below(2)) begin
        kinds.push_back(SA_PRE);
        bits.push_back(cut_between(CUT_BIT_FIRST, CUT_BIT_LAST));
      end else begin
        kinds.push_back(SA_DATA);
        bits.push_back(cut_between(SA_DATA_FIRST, SA_DATA_LAST));
      end
      change = 1'b0;
      if (k > 0 && form != SA_ONE && fixed_zone < 0 && !cut_rnd.chance(SA_ZONE_KEEP)) begin
        zone   = zone == sa_gen_zone_top ? sa_gen_zone_low : sa_gen_zone_top;
        change = cut_ratio[sa_gen_zone_top] != cut_ratio[sa_gen_zone_low];
      end
      zones.push_back(zone);
      if (k == 0) gaps.push_back(-1);
      else if (form == SA_ONE && kinds[k-1] == SA_WHOLE) gaps.push_back(SA_NATURAL);
      else gaps.push_back(sa_draw_gap(change, k + 1 == count ? fixed_band : -1));
      if (k == 0 || form != SA_EACH) takes.push_back(cut_between(CUT_TAKE_MIN, CUT_TAKE_MAX));
      else
        takes.push_back(cut_between(CUT_TAKE_MIN, gaps[k] + CUT_SLACK_CUT < CUT_TAKE_MAX ?
                                    gaps[k] + CUT_SLACK_CUT : CUT_TAKE_MAX));
    end
    sa_emit(form, kinds, bits, gaps, takes, zones, offset, lba);
  endfunction

  // A whole sector, one to SLOTS + 1 cut sectors, then a whole sector. The
  // first six episodes of a line take each form at both ratios, with the last
  // gap in each band, so that every case counted is reached.
  function automatic void sa_episode(input longint lba, input int index);
    bit cut_flags[$];
    int cuts;
    cuts = 1 + cut_rnd.below(SLOTS + 1);
    cut_flags.push_back(1'b0);
    for (int k = 0; k < cuts; k++) cut_flags.push_back(1'b1);
    cut_flags.push_back(1'b0);
    if (index < 2 * SA_FORMS)
      sa_random(cut_flags, lba, index % SA_FORMS, index < SA_FORMS ? sa_gen_zone_top :
                sa_gen_zone_low, (index + index / SA_FORMS) % SA_BANDS);
    else sa_random(cut_flags, lba);
  endfunction

  // A run whose sectors but the last are each cut by chance
  function automatic void sa_run(input longint lba);
    bit cut_flags[$];
    int count;
    count = cut_between(SA_RUN_MIN, SA_RUN_MAX);
    for (int k = 0; k + 1 < count; k++) cut_flags.push_back(cut_rnd.chance(SA_CUT_PERCENT));
    cut_flags.push_back(1'b0);
    sa_random(cut_flags, lba);
  endfunction

  // --------------------------------------------------------------------------
  // Directed episodes
  // --------------------------------------------------------------------------
  // sequence=FORM plan=S,S,... where each S is whole, preB or dataB,
  // then @GAP (cycles from the last fall), /TAKE and :ZONE as needed. take
  // and offset (thousandths of a percent) give the first take and the disk
  // speed.
  function automatic bit sa_sequence(input string line, input int zone, input longint lba);
    string form_text;
    string list;
    string item;
    int    kinds[$];
    int    bits[$];
    int    gaps[$];
    int    takes[$];
    int    zones[$];
    int    form;
    int    offset;
    int    start;
    form_text = sa_text(line, "sequence");
    list      = sa_text(line, "plan");
    offset    = cut_field(line, "offset", 0);
    if (form_text == "each") form = SA_EACH;
    else if (form_text == "once") form = SA_ONCE;
    else if (form_text == "one") form = SA_ONE;
    else return 1'b0;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      int value;
      int cut_bit;
      int gap;
      int take;
      int sector_zone;
      if (i < list.len() && list[i] != ",") continue;
      item        = list.substr(start, i - 1);
      start       = i + 1;
      cut_bit     = 0;
      gap         = gaps.size() == 0 ? -1 : SA_NATURAL;
      take        = gaps.size() == 0 ? cut_field(line, "take", CUT_TAKE_MIN) : CUT_TAKE_MIN;
      sector_zone = zone;
      for (int j = 0; j < item.len(); j++)
        if (item[j] == "@" || item[j] == "/" || item[j] == ":") begin
          if ($sscanf(item.substr(j + 1, item.len() - 1), "%d", value) != 1) return 1'b0;
          if (item[j] == "@") gap = value;
          else if (item[j] == "/") take = value;
          else sector_zone = value;
        end
      if (item.len() >= 5 && item.substr(0, 4) == "whole") kinds.push_back(SA_WHOLE);
      else if (item.len() > 3 && item.substr(0, 2) == "pre") begin
        kinds.push_back(SA_PRE);
        void'($sscanf(item.substr(3, item.len() - 1), "%d", cut_bit));
      end else if (item.len() > 4 && item.substr(0, 3) == "data") begin
        kinds.push_back(SA_DATA);
        void'($sscanf(item.substr(4, item.len() - 1), "%d", cut_bit));
      end else return 1'b0;
      if (!cut_ratio.exists(sector_zone)) return 1'b0;
      bits.push_back(cut_bit);
      gaps.push_back(gap);
      takes.push_back(take);
      zones.push_back(sector_zone);
    end
    if (kinds.size() == 0 || kinds[kinds.size()-1] != SA_WHOLE) return 1'b0;
    for (int k = 1; k < kinds.size(); k++)
      if ((gaps[k] == SA_NATURAL) != (form == SA_ONE && kinds[k-1] == SA_WHOLE)) return 1'b0;
    sa_emit(form, kinds, bits, gaps, takes, zones, offset, lba);
    return 1'b1;
  endfunction

  // reclaim=N: N episodes of a whole sector, cut sectors and a whole sector.
  // runs=N: N runs. Both draw at zone (the top ratio) and other (ratio 0.5).
  // sequence=FORM: one directed episode.
  function automatic bit sa_line(input string line, input int zone, input int other_zone,
                                 input longint lba);
    int count;
    bit taken;
    taken = 1'b0;
    sa_gen_zone_top = zone;
    sa_gen_zone_low = other_zone >= 0 ? other_zone : zone;
    if ((count = cut_field(line, "reclaim", 0)) > 0) begin
      for (int e = 0; e < count; e++) sa_episode(lba + 32 * e, e);
      taken = 1'b1;
    end else if ((count = cut_field(line, "runs", 0)) > 0) begin
      for (int e = 0; e < count; e++) sa_run(lba + 32 * e);
      taken = 1'b1;
    end else if (sa_text(line, "sequence") != "") begin
      taken = sa_sequence(line, zone, lba);
    end
    if (taken) sa_on = 1'b1;
    return taken;
  endfunction

  // ==========================================================================
  // Gates at the ports
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      sa_gate_before = 1'b0;
      sa_rises       = 0;
      sa_fall        = -1000;
    end else if (sa_on) begin
      if (rd_gate === 1'b1 && !sa_gate_before) begin
        int n;
        n = sa_rises++;
        if (n < sa_kind.size()) begin
          sa_rise[n]     = cycle;
          sa_time[n]     = sector_cycles_floor(zone_table[sa_zone[n]][23:0]);
          sa_seen_gap[n] = int'(cycle - sa_fall);
          $display("[tb] %0d: gate of LBA %0d, %s, %0d cycles after the last fall", cycle,
                   sa_lba(n), sa_kind_text(n), sa_seen_gap[n]);
          if (n != sa_first[n]) begin
            if (sa_gap[n] >= 0 && sa_seen_gap[n] != sa_gap[n])
              tb_fail($sformatf("LBA %0d: gate sampled high %0d cycles after the last fall, placed for %0d",
                                sa_lba(n), sa_seen_gap[n], sa_gap[n]));
            if (sa_gap[n] == SA_NATURAL &&
                (sa_seen_gap[n] < CUT_GAP_MIN || sa_seen_gap[n] > CUT_GAP_MAX))
              tb_fail($sformatf("LBA %0d: gate sampled high %0d cycles after the last fall, outside %0d to %0d",
                                sa_lba(n), sa_seen_gap[n], CUT_GAP_MIN, CUT_GAP_MAX));
          end
          sa_age_check(n);
        end
      end
      if (rd_gate !== 1'b1 && sa_gate_before) sa_fall = cycle;
      sa_gate_before = rd_gate === 1'b1;
    end
  end

  // The capture before it in the episode is the newest whenever the age
  // limit is asked for
  function automatic void sa_age_check(input int n);
    longint age;
    longint limit;
    if (n == sa_first[n]) return;
    age   = sa_rise[n] - sa_rise[n-1];
    limit = sa_time[n-1] - sa_time[n-1] / 64;
    if (age > limit - SA_AGE_BAND && age < limit + SA_AGE_BAND) begin
      sa_band_hits++;
      tb_fail($sformatf("LBA %0d: gate %0d cycles after that of LBA %0d, within %0d of the age limit %0d",
                        sa_lba(n), age, sa_lba(n - 1), SA_AGE_BAND, limit));
    end
  endfunction

  // ==========================================================================
  // Slot account
  // ==========================================================================
  // Outcome of sector n under capture delay k, from the gates and status
  // words seen up to this edge, and the rule that decided it. A slot is held
  // from the capture start until the status word enters the status queue,
  // and a slot freed in one cycle takes a capture in the next. With every
  // slot held, the newest holder gives its slot up when it started fewer
  // than T - floor(T/64) cycles before, T being its own sector time, and the
  // new sector is overrun otherwise.
  function automatic int sa_outcome(input int k, input int n, output string why);
    int     holders[$];
    int     outcome[int];
    string  reason[int];
    for (int m = sa_first[n]; m < sa_rise.size(); m++) begin
      longint start;
      if (sa_rise[m] < 0 || sa_rise[m] + k > cycle) break;
      start = sa_rise[m] + k;
      for (int h = holders.size() - 1; h >= 0; h--)
        if (sa_stat[holders[h]] >= 0 && sa_stat[holders[h]] < start) holders.delete(h);
      if (holders.size() < SLOTS) begin
        holders.push_back(m);
        outcome[m] = SA_HELD;
        reason[m]  = $sformatf("found a slot free (%0d held)", holders.size() - 1);
      end else begin
        int     newest;
        longint age;
        longint limit;
        newest = holders[holders.size()-1];
        age    = sa_rise[m] - sa_rise[newest];
        limit  = sa_time[newest] - sa_time[newest] / 64;
        if (age < limit) begin
          outcome[newest] = SA_DISPLACED;
          reason[newest]  = $sformatf("is displaced by LBA %0d, whose first gate rose %0d cycles after its own with every slot held (limit %0d)",
                                      sa_lba(m), age, limit);
          holders[holders.size()-1] = m;
          outcome[m] = SA_HELD;
          reason[m]  = $sformatf("takes the slot of LBA %0d (%s), whose first gate rose %0d cycles before with every slot held (limit %0d)",
                                 sa_lba(newest), sa_kind_text(newest), age, limit);
        end else begin
          outcome[m] = SA_OVERRUN;
          reason[m]  = $sformatf("finds every slot held and the first gate of the newest holder, LBA %0d, %0d cycles before (limit %0d)",
                                 sa_lba(newest), age, limit);
        end
      end
    end
    if (!outcome.exists(n)) begin
      why = "has no capture start before its status word";
      return SA_UNPLACED;
    end
    why = reason[n];
    return outcome[n];
  endfunction

  // Called with every read status word before the scoreboard takes it, so
  // that the model expects an overrun word where the account gives one
  function automatic void sa_status(input bit [63:0] word, input bit [7:0] tuser);
    int    n;
    int    agree[$];
    int    differ[$];
    int    kinds_agree[$];
    string why_agree;
    string why_differ;
    string why;
    bit    seen_over;
    bit    over;
    int    outcome;
    int    low;
    int    high;
    if (!sa_on) return;
    n = sa_reads++;
    if (n >= sa_kind.size()) return;
    sa_stat[n] = cycle;
    seen_over  = word[48+KKP_F_OVERRUN_BIT];
    foreach (sa_live[k]) begin
      outcome = sa_outcome(k, n, why);
      if (outcome == SA_UNPLACED) continue;
      if ((outcome != SA_HELD) == seen_over) begin
        if (agree.size() == 0) why_agree = why;
        agree.push_back(k);
        kinds_agree.push_back(outcome);
      end else begin
        if (differ.size() == 0) why_differ = why;
        differ.push_back(k);
      end
    end
    void'(sa_live.first(low));
    void'(sa_live.last(high));
    if (agree.size() == 0) begin
      over = !seen_over;
      sa_failed++;
      tb_fail($sformatf("LBA %0d %s (gate at %0d, status at %0d): %s, but by the slot account (capture delay %0d to %0d cycles) it %s, so %s",
                        sa_lba(n), sa_kind_text(n), sa_rise[n], cycle, stat_text(word), low, high,
                        differ.size() != 0 ? why_differ : "has no capture start",
                        over ? "an overrun word with zero beats is expected" :
                        sa_kind[n] == SA_WHOLE ? "ok with every user bit is expected" :
                        "its own result is expected"));
    end else begin
      over = seen_over;
      if (differ.size() != 0) begin
        foreach (differ[i]) sa_live.delete(differ[i]);
        void'(sa_live.first(low));
        void'(sa_live.last(high));
        sa_narrowed++;
        $display("[tb] LBA %0d %s (gate at %0d, status at %0d): %s narrows the capture delay to %0d to %0d cycles (ruled out: %s)",
                 sa_lba(n), sa_kind_text(n), sa_rise[n], cycle,
                 seen_over ? "overrun" : "not overrun", low, high, why_differ);
      end
      if (over) begin
        bit displaced;
        displaced = 1'b1;
        foreach (kinds_agree[i]) if (kinds_agree[i] != SA_DISPLACED) displaced = 1'b0;
        if (displaced) begin
          sa_displaced++;
          sa_displaced_kind[sa_kind[n]]++;
        end else begin
          sa_overrun++;
        end
        $display("[tb] LBA %0d %s %s", sa_lba(n), sa_kind_text(n), why_agree);
      end
    end
    if (over && kkp_model_overrun(model, n) < 0)
      tb_fail($sformatf("LBA %0d: the model cannot take it as overrun: %s", sa_lba(n),
                        kkp_model_error(model)));
    sa_expect(n, word, tuser, over, agree.size() != 0);
  endfunction

  // The outcome by the sector's kind, besides the model's own word
  function automatic void sa_expect(input int n, input bit [63:0] word, input bit [7:0] tuser,
                                    input bit over, input bit agreed);
    bit    right;
    string want;
    if (n >= cut_done_set.size() || !agreed) return;
    if (over) begin
      right = !word[59] && word[57:48] == 10'h008 && word[47:32] == 16'h0 && tuser == 8'h0 &&
              cut_done_set[n] == 0;
      want  = "the overrun flag alone, no iteration, unsat 0, m_stat_tuser 0 and zero beats";
    end else if (sa_kind[n] == SA_WHOLE) begin
      right = word[59] && word[57:48] == 10'h0 && cut_done_known[n] && cut_done_wrong[n] == 0;
      want  = "ok with flags 0 and every user bit";
    end else if (sa_kind[n] == SA_PRE) begin
      right = !word[59] && word[48+KKP_F_SYNCFAIL_BIT] && !word[48+KKP_F_OVERRUN_BIT] &&
              word[47:44] == 0 && cut_done_set[n] == 0;
      want  = "sync_fail without a pass and zero beats";
    end else begin
      right = !word[59] && word[48+KKP_F_TRUNCATED] && !word[48+KKP_F_OVERRUN_BIT];
      want  = "failed and truncated";
    end
    if (right) sa_passed++;
    else
      tb_fail($sformatf("LBA %0d %s: %s with %0d beats not zero and %0d user bits wrong, %s expected",
                        sa_lba(n), sa_kind_text(n), stat_text(word), cut_done_set[n],
                        cut_done_wrong[n], want));
    if (right && !over && sa_kind[n] == SA_WHOLE && n != sa_first[n] &&
        sa_kind[n-1] != SA_WHOLE)
      sa_whole_reached(n);
  endfunction

  function automatic void sa_whole_reached(input int n);
    sa_whole_after_cut++;
    for (int b = 0; b < SA_BANDS; b++)
      if (sa_seen_gap[n] >= SA_BAND_LOW[b] && sa_seen_gap[n] <= SA_BAND_HIGH[b])
        sa_band_reached[b]++;
    if (cut_ratio[sa_zone[n]] == CUT_RATIO_LOW) sa_ratio_low++;
    else sa_ratio_top++;
    sa_form_reached[sa_form[n]]++;
  endfunction

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int sa_cases_missed();
    int missed;
    int low;
    int high;
    missed = 0;
    if (!sa_on) begin
      if (sa_need != 0) tb_fail("slot-account cases needed, and no case of the slot account ran");
      return sa_need != 0;
    end
    void'(sa_live.first(low));
    void'(sa_live.last(high));
    $display("[tb] slot account: %0d sectors as the account gives them, %0d not, capture delay %0d to %0d cycles (narrowed %0d times), %0d captures near the age limit",
             sa_passed, sa_failed, low, high, sa_narrowed, sa_band_hits);
    $display("[tb] case reached: %0d displaced sectors (%0d whole, %0d cut in the preamble, %0d cut in the data), %0d overrun with no slot to take",
             sa_displaced, sa_displaced_kind[SA_WHOLE], sa_displaced_kind[SA_PRE],
             sa_displaced_kind[SA_DATA], sa_overrun);
    $display("[tb] case reached: %0d whole sectors ok after a cut sector, %0d at ratio %0.1f and %0d at the top ratio, by form %0d each, %0d at once, %0d in one command",
             sa_whole_after_cut, sa_ratio_low, CUT_RATIO_LOW, sa_ratio_top,
             sa_form_reached[SA_EACH], sa_form_reached[SA_ONCE], sa_form_reached[SA_ONE]);
    for (int b = 0; b < SA_BANDS; b++)
      $display("[tb] case reached: %0d whole sectors ok %0d to %0d cycles after a cut sector fell",
               sa_band_reached[b], SA_BAND_LOW[b], SA_BAND_HIGH[b]);
    if (sa_need != 0 && (sa_displaced < sa_need || sa_whole_after_cut < sa_need)) begin
      tb_fail($sformatf("%0d displaced sectors and %0d whole sectors ok after a cut, the test needs %0d of each",
                        sa_displaced, sa_whole_after_cut, sa_need));
      missed++;
    end
    if (sa_need_bands) begin
      for (int b = 0; b < SA_BANDS; b++)
        if (sa_band_reached[b] == 0) begin
          tb_fail($sformatf("no whole sector ok %0d to %0d cycles after a cut sector fell",
                            SA_BAND_LOW[b], SA_BAND_HIGH[b]));
          missed++;
        end
      if (sa_ratio_low == 0 || sa_ratio_top == 0) begin
        tb_fail($sformatf("whole sectors ok after a cut: %0d at ratio %0.1f and %0d at the top ratio, both needed",
                          sa_ratio_low, CUT_RATIO_LOW, sa_ratio_top));
        missed++;
      end
      for (int f = 0; f < SA_FORMS; f++)
        if (sa_form_reached[f] == 0) begin
          tb_fail($sformatf("no whole sector ok after a cut in command form %0d", f));
          missed++;
        end
    end
    if (sa_failed != 0) missed++;
    return missed;
  endfunction
