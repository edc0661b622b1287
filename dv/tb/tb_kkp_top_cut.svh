// ============================================================================
// tb_kkp_top_cut.svh : reads after a read gate cut in its preamble
// ============================================================================

  import "DPI-C" function real kkp_model_true_pos(input chandle m, input int reader,
                                                  input int lane);

  // ==========================================================================
  // Limits of the stimulus
  // ==========================================================================
  localparam int CUT_BIT_FIRST  = 8;     // preamble bit at which the gate falls
  localparam int CUT_BIT_LAST   = 127;
  localparam int CUT_GAP_MIN    = 4;     // clk cycles from a fall to the next rise
  localparam int CUT_GAP_STEP   = 32;    // the same after a change of the zone step
  localparam int CUT_GAP_MAX    = 160;
  localparam int CUT_TAKE_MIN   = 4;     // clk cycles from the command to its gate
  localparam int CUT_TAKE_MAX   = 10;
  localparam int CUT_OFFSET     = 500;   // disk speed offset, thousandths of a percent
  localparam int CUT_RUN_MIN    = 3;     // fragments in a row that make a run

  // A run that needs more slots than the buffer has holds m_rdata and
  // m_stat from its first command until this many cycles after its last
  // fall. No slot is then freed before every capture of the run has started
  // (the read path's allowance is below 200 cycles). Each capture past the
  // slots takes the slot of the newest sector, which started a few cycles
  // before, so the sectors from the last slot's to the one before the run's
  // last are overrun.
  localparam int CUT_HOLD_AFTER = 1000;

  // Roles of a read sector
  localparam int CUT_CUT   = 0;
  localparam int CUT_OVER  = 1;
  localparam int CUT_NEXT  = 2;
  localparam int CUT_SLOT  = 3;  // outcome decided by the slot account
  localparam int CUT_ROLES = 4;

  // Groups of a case line
  localparam int CUT_PAIRS   = 0;
  localparam int CUT_RUN     = 1;
  localparam int CUT_SHORT   = 2;
  localparam int CUT_SECTORS = 3;
  localparam int CUT_RECLAIM = 4;
  localparam int CUT_GROUPS  = 5;

  // Corners of the pairs
  localparam int CUT_C_FIRST     = 0;
  localparam int CUT_C_LAST      = 1;
  localparam int CUT_C_SAME_MIN  = 2;
  localparam int CUT_C_SAME_MAX  = 3;
  localparam int CUT_C_OTHER_MIN = 4;
  localparam int CUT_C_OTHER_MAX = 5;
  localparam int CUT_C_TAKE_MIN  = 6;
  localparam int CUT_C_TAKE_MAX  = 7;
  localparam int CUT_C_SLOW      = 8;
  localparam int CUT_C_FAST      = 9;
  localparam int CUT_C_EARLY     = 10;
  localparam int CUT_CORNERS     = 11;

  // A read may follow a cut read whose fall the testbench predicts from the
  // model's track, and is then taken up to CUT_SLACK_CUT cycles more before
  // its gate than the gate comes after that fall. After a one-cycle
  // fragment the prediction comes later, and a fall seen only at the ports
  // needs three cycles the other way, because the command's first word
  // leaves two edges before its second is taken.
  localparam int CUT_SLACK_CUT   = 4;
  localparam int CUT_SLACK_SHORT = 0;
  localparam int CUT_SLACK_SEEN  = -3;

  // Pairs placed first, so that every corner is reached: step (0 same, 1
  // other), preamble bit, gap, take and offset
  localparam int CUT_FIXED = 5;
  localparam int CUT_FIXED_OTHER  [CUT_FIXED] = '{0, 1, 0, 1, 0};
  localparam int CUT_FIXED_BIT    [CUT_FIXED] = '{8, 127, 127, 8, 64};
  localparam int CUT_FIXED_GAP    [CUT_FIXED] = '{4, 32, 160, 160, 4};
  localparam int CUT_FIXED_TAKE   [CUT_FIXED] = '{4, 10, 10, 4, 8};
  localparam int CUT_FIXED_OFFSET [CUT_FIXED] = '{500, -500, -500, 500, 0};

  // ==========================================================================
  // Plan of every command of the episode, in command order
  // ==========================================================================
  bit     cut_active;
  int     cut_after    [$];  // cycles from the last fall to the first rise, -1 free
  int     cut_take     [$];  // cycles from the second command word to the first rise
  int     cut_frags    [$];
  int     cut_group    [$];
  bit     cut_other    [$];  // zone step differs from the read before
  bit     cut_cut      [$];  // a single sector cut at cut_drop, its fall predicted
  real    cut_drop     [$];  // bits from the preamble start to the fall
  int     cut_bit      [$];  // preamble bit of the cut read before a next read
  int     cut_offset   [$];
  bit     cut_next     [$];
  longint cut_lba      [$];
  int     cut_zone     [$];
  int     cut_skew     [$];  // SKEW in force, signed
  bit     cut_drain    [$];  // waits until every earlier status was taken
  int     cut_base     [$];  // read sectors planned before the command
  bit     cut_hold_on  [$];  // holds m_rdata and m_stat from its first word
  bit     cut_hold_off [$];  // ends the hold after its fall
  bit     cut_free_take [$]; // taken at once, only its gap is placed
  int     cut_frag_cmd [$];  // command of every fragment in order
  int     cut_role     [$];  // every read sector in order
  longint cut_role_lba [$];
  int     cut_group_size [CUT_GROUPS];
  int     cut_need_after_run;

  // Lines of every expanded case line, model lines by the same index
  string  cut_port_cache  [string][$];
  string  cut_model_cache [string][$];
  string  cut_port_lines  [$];
  string  cut_model_lines [$];

  // Expansion state
  kkp_rand cut_rnd;
  real     cut_ratio [int];
  real     cut_lead;
  real     cut_lag;
  int      cut_plain;
  int      cut_gen_zone;
  int      cut_gen_slack;
  bit      cut_gen_first;
  bit      cut_gen_drain;
  bit      cut_gen_over;
  bit      cut_gen_hold_on;
  bit      cut_gen_hold_off;
  int      cut_gen_skew;
  int      cut_queued;
  bit      cut_queued_second;

  // Timing at the ports and in the model
  longint cut_accept    [$];  // edge that took the command's last word
  longint cut_rise      [$];  // first rise of the command
  longint cut_fall_due  [$];  // last fall as the testbench predicts it
  longint cut_fall_seen [$];
  longint cut_frag_rise;
  longint cut_last_fall;
  int     cut_frags_risen;
  int     cut_frags_fallen;
  bit     cut_gate_before;
  int     cut_cmds_taken;
  bit     cut_take_second;
  longint cut_played;
  longint cut_step_index;
  real    cut_step_position;

  // Driver and output holds
  int     cut_drv_cmd;
  bit     cut_drv_second;
  bit     cut_out_hold;
  longint cut_out_free_at;

  // Outcomes
  int     cut_beats;
  int     cut_beats_set;
  int     cut_bits_wrong;
  int     cut_done_set   [$];
  int     cut_done_wrong [$];
  bit     cut_done_known [$];
  int     cut_reads_seen;
  int     cut_checked   [CUT_ROLES];
  int     cut_planned   [CUT_ROLES];
  int     cut_corner    [CUT_CORNERS];
  int     cut_placed;
  int     cut_misplaced;
  int     cut_run_streak;
  int     cut_run_best;
  int     cut_short_streak;
  int     cut_short_best;
  int     cut_after_run;
  int     cut_multi_frags;
  int     cut_block_seen [string];  // one-block fragments by SKEW and ratio
  int     cut_skew_block;
  int     need_skew_block;

  // One-block fragments that a test needs at SKEW 255 and ratio 0.5, where
  // reader 0's first baud lies furthest into the block
  localparam int  CUT_SKEW_TOP  = 255;
  localparam real CUT_RATIO_LOW = 0.5;

  initial if (!$value$plusargs("need_skew_block=%d", need_skew_block)) need_skew_block = 0;

  function automatic void cut_episode_open();
    cut_active = 1'b0;
    cut_after.delete();
    cut_take.delete();
    cut_frags.delete();
    cut_group.delete();
    cut_other.delete();
    cut_cut.delete();
    cut_drop.delete();
    cut_bit.delete();
    cut_offset.delete();
    cut_next.delete();
    cut_lba.delete();
    cut_drain.delete();
    cut_base.delete();
    cut_hold_on.delete();
    cut_hold_off.delete();
    cut_free_take.delete();
    cut_frag_cmd.delete();
    cut_role.delete();
    cut_zone.delete();
    cut_skew.delete();
    cut_role_lba.delete();
    cut_port_cache.delete();
    cut_model_cache.delete();
    cut_ratio.delete();
    cut_accept.delete();
    cut_rise.delete();
    cut_fall_due.delete();
    cut_fall_seen.delete();
    cut_done_set.delete();
    cut_done_wrong.delete();
    cut_done_known.delete();
    foreach (cut_group_size[g]) cut_group_size[g] = 0;
    foreach (cut_planned[r]) cut_planned[r] = 0;
    cut_need_after_run = 0;
    cut_lead           = 32.0;
    cut_lag            = 8.0;
    cut_plain          = 0;
    cut_gen_zone       = -1;
    cut_gen_slack      = 0;
    cut_gen_first      = 1'b1;
    cut_gen_drain      = 1'b0;
    cut_gen_over       = 1'b0;
    cut_gen_hold_on    = 1'b0;
    cut_gen_hold_off   = 1'b0;
    cut_gen_skew       = 0;
    cut_queued         = 0;
    cut_queued_second  = 1'b0;
    cut_rnd            = new(tb_seed * 11 + 5);
    cut_drv_cmd        = 0;
    cut_drv_second     = 1'b0;
    cut_out_hold       = 1'b0;
    cut_out_free_at    = -1;
    cut_step_index     = -1;
  endfunction

  // ==========================================================================
  // Plain lines of a case
  // ==========================================================================
  // Zone ratios, the gate lead and SKEW are kept for the expansion. A cut
  // case places every command itself, so it may hold no other command.
  function automatic void cut_note(input string line);
    int        zone;
    real       value;
    bit [31:0] address;
    bit [31:0] data;
    string     text;
    if ($sscanf(line, "zone %d ratio=%f", zone, value) == 2) cut_ratio[zone] = value;
    if ($sscanf(line, "reg 0x%h=%s", address, text) == 2 && address == KKP_R_SKEW) begin
      if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
        data = text.substr(2, text.len() - 1).atohex();
      else data = text.atoi();
      cut_gen_skew = $signed(data[8:0]);
    end
    if (line.len() > 8 && line.substr(0, 7) == "channel ")
      for (int i = 0; i + 6 < line.len(); i++)
        if (line.substr(i, i + 5) == " lead=")
          void'($sscanf(line.substr(i + 6, line.len() - 1), "%f", cut_lead));
        else if (line.substr(i, i + 4) == " lag=")
          void'($sscanf(line.substr(i + 5, line.len() - 1), "%f", cut_lag));
    if ((line.len() > 5 && line.substr(0, 4) == "read ") ||
        (line.len() > 6 && line.substr(0, 5) == "write ") ||
        (line.len() > 6 && line.substr(0, 5) == "servo ")) begin
      cut_plain++;
      if (cut_active) tb_fail($sformatf("'%s' in a cut case, which places every command", line));
    end
  endfunction

  function automatic void cut_plan(input int after, input int take, input int frags,
                                   input int group, input bit other, input bit cut,
                                   input real drop, input int bit_before, input int offset,
                                   input bit next, input longint lba, input int zone);
    for (int k = 0; k < frags; k++) cut_frag_cmd.push_back(cut_after.size());
    cut_after.push_back(after);
    cut_take.push_back(take);
    cut_frags.push_back(frags);
    cut_group.push_back(group);
    cut_other.push_back(other);
    cut_cut.push_back(cut);
    cut_drop.push_back(drop);
    cut_bit.push_back(bit_before);
    cut_offset.push_back(offset);
    cut_next.push_back(next);
    cut_lba.push_back(lba);
    cut_zone.push_back(zone);
    cut_skew.push_back(cut_gen_skew);
    cut_drain.push_back(cut_gen_drain);
    cut_base.push_back(cut_role.size());
    cut_hold_on.push_back(cut_gen_hold_on);
    cut_hold_off.push_back(cut_gen_hold_off);
    cut_free_take.push_back(1'b0);
    cut_accept.push_back(-1);
    cut_rise.push_back(-1);
    cut_fall_due.push_back(-1);
    cut_fall_seen.push_back(-1);
  endfunction

  // ==========================================================================
  // Expansion of a cut line
  // ==========================================================================
  function automatic bit cut_line(input string line);
    return line.len() > 4 && line.substr(0, 3) == "cut ";
  endfunction

  function automatic int cut_between(input int low, input int high);
    return high <= low ? low : low + cut_rnd.below(high - low + 1);
  endfunction

  function automatic bit cut_other_step(input int zone);
    if (cut_gen_zone < 0) return 1'b0;
    return cut_ratio[zone] != cut_ratio[cut_gen_zone];
  endfunction

  // Gap and take of the next read, drawn within the interface rules and
  // within what the testbench can place. A read after a drain is placed by
  // its take alone.
  function automatic void cut_spacing(input int zone, output int after, output int take);
    int low;
    int high;
    if (cut_gen_first || cut_gen_drain) begin
      after = -1;
      take  = cut_between(CUT_TAKE_MIN, CUT_TAKE_MAX);
      return;
    end
    low = cut_other_step(zone) ? CUT_GAP_STEP : CUT_GAP_MIN;
    if (low < CUT_TAKE_MIN - cut_gen_slack) low = CUT_TAKE_MIN - cut_gen_slack;
    after = cut_between(low, CUT_GAP_MAX);
    high  = after + cut_gen_slack < CUT_TAKE_MAX ? after + cut_gen_slack : CUT_TAKE_MAX;
    take  = cut_between(CUT_TAKE_MIN, high);
  endfunction

  // One read command, with the drain, overrun and hold flags set for it. The
  // port line keeps the take at the ports. A read taken before the gate of
  // the read ahead falls starts to play in the model in the cycle after that
  // read's last high cycle, so the model's take is then counted from there.
  function automatic void cut_read(input int zone, input int count, input real drops[$],
                                   input int after, input int take, input int group,
                                   input bit next, input int bit_before, input int offset,
                                   input longint lba, input int slack);
    int model_take;
    int role;
    model_take = after >= 0 && take > after + 1 ? after + 1 : take;
    if (cut_gen_over) begin
      cut_port_lines.push_back("overrun sector=0");
      cut_model_lines.push_back(cut_port_lines[$]);
    end
    foreach (drops[k]) begin
      cut_port_lines.push_back($sformatf("gate drop sector=%0d at=%0.4f", k, drops[k]));
      cut_model_lines.push_back(cut_port_lines[$]);
    end
    cut_port_lines.push_back($sformatf("read zone=%0d count=%0d stop=%0d lba=%0d take=%0d", zone,
                                       count, count, lba, take));
    cut_model_lines.push_back($sformatf("read zone=%0d count=%0d stop=%0d lba=%0d take=%0d",
                                        zone, count, count, lba, model_take));
    cut_plan(after, take, count, group, cut_other_step(zone), count == 1 && drops.size() == 1,
             drops.size() != 0 ? drops[drops.size()-1] : 0.0, bit_before, offset, next, lba,
             zone);
    for (int k = 0; k < count; k++) begin
      role = cut_gen_over ? CUT_OVER : k < drops.size() ? CUT_CUT : CUT_NEXT;
      cut_role.push_back(role);
      cut_role_lba.push_back(lba + k);
      cut_planned[role]++;
    end
    cut_gen_zone     = zone;
    cut_gen_slack    = slack;
    cut_gen_first    = 1'b0;
    cut_gen_drain    = 1'b0;
    cut_gen_over     = 1'b0;
    cut_gen_hold_on  = 1'b0;
    cut_gen_hold_off = 1'b0;
  endfunction

  function automatic void cut_channel(input int offset);
    cut_port_lines.push_back($sformatf("channel offset=%0.3f%%", real'(offset) / 1000.0));
    cut_model_lines.push_back(cut_port_lines[$]);
  endfunction

  function automatic int cut_field(input string line, input string key, input int fallback);
    int value;
    for (int i = 0; i + key.len() + 1 < line.len(); i++)
      if (line.substr(i, i + key.len() + 1) == {" ", key, "="})
        if ($sscanf(line.substr(i + key.len() + 2, line.len() - 1), "%d", value) == 1)
          return value;
    return fallback;
  endfunction

  // Pairs: a read cut in its preamble, then a read at the same or at another
  // step. Each pair starts with every earlier status taken, so that both
  // sectors find a slot in the small build too.
  function automatic void cut_pairs(input int pairs, input int zone, input int other_zone,
                                    input longint lba);
    real drops[$];
    int  other;
    int  at;
    int  after;
    int  take;
    int  offset;
    for (int p = 0; p < pairs; p++) begin
      if (p < CUT_FIXED) begin
        other  = CUT_FIXED_OTHER[p];
        at     = CUT_FIXED_BIT[p];
        offset = CUT_FIXED_OFFSET[p];
      end else begin
        other  = cut_rnd.below(2);
        at     = cut_between(CUT_BIT_FIRST, CUT_BIT_LAST);
        offset = cut_between(-CUT_OFFSET, CUT_OFFSET);
      end
      cut_channel(offset);
      cut_gen_drain = 1'b1;
      cut_spacing(zone, after, take);
      drops = '{real'(at)};
      cut_read(zone, 1, drops, after, take, CUT_PAIRS, 1'b0, -1, offset, lba + 2 * p,
               CUT_SLACK_CUT);
      if (p < CUT_FIXED) begin
        after = CUT_FIXED_GAP[p];
        take  = CUT_FIXED_TAKE[p];
      end else begin
        cut_spacing(other ? other_zone : zone, after, take);
      end
      drops.delete();
      cut_read(other ? other_zone : zone, 1, drops, after, take, CUT_PAIRS, 1'b1, at, offset,
               lba + 2 * p + 1, CUT_SLACK_SEEN);
    end
  endfunction

  // Reads of one zone cut in their preambles (at preamble bit at_bit, or at
  // a drawn bit when it is negative), or with gates high for exactly one
  // cycle (short), each gate four cycles after the last fell. A run that
  // leaves a slot free is followed by a read of next_zone at the least gap
  // the rules allow, four cycles after its last fall at the same step and 32
  // at another. A longer run is held at the outputs and the read follows it
  // after every status was taken. A one-cycle gate falls one cycle's advance
  // of the track after it rose, which the nominal disk speed keeps exact.
  function automatic void cut_run(input int reads, input bit short, input int zone,
                                  input int next_zone, input int at_bit, input longint lba);
    real drops[$];
    int  after;
    int  take;
    int  offset;
    int  group;
    bit  held;
    group  = short ? CUT_SHORT : CUT_RUN;
    held   = reads + 1 > SLOTS;
    offset = short ? 0 : cut_between(-CUT_OFFSET, CUT_OFFSET);
    cut_channel(offset);
    for (int k = 0; k < reads; k++) begin
      if (k == 0) begin
        cut_gen_drain = 1'b1;
        cut_spacing(zone, after, take);
      end else begin
        after = CUT_GAP_MIN;
        take  = short ? CUT_TAKE_MIN : cut_between(CUT_TAKE_MIN, CUT_GAP_MIN + CUT_SLACK_CUT);
      end
      if (short) drops = '{real'(LANES) * cut_ratio[zone] - cut_lead};
      else if (at_bit >= 0) drops = '{real'(at_bit)};
      else drops = '{real'(cut_between(CUT_BIT_FIRST, CUT_BIT_LAST))};
      cut_gen_over     = held && k >= SLOTS - 1 && k < reads - 1;
      cut_gen_hold_on  = held && k == 0;
      cut_gen_hold_off = held && k == reads - 1;
      cut_read(zone, 1, drops, after, take, group, 1'b0, -1, offset, lba + k,
               short ? CUT_SLACK_SHORT : CUT_SLACK_CUT);
    end
    drops.delete();
    if (held) begin
      cut_gen_drain = 1'b1;
      cut_spacing(next_zone, after, take);
    end else begin
      after = cut_other_step(next_zone) ? CUT_GAP_STEP : CUT_GAP_MIN;
      take  = CUT_TAKE_MIN;
      if (reads >= CUT_RUN_MIN && after == CUT_GAP_MIN) cut_need_after_run++;
    end
    cut_read(next_zone, 1, drops, after, take, group, 1'b1, -1, offset, lba + reads,
             CUT_SLACK_SEEN);
  endfunction

  // One read of several sectors, each cut in its preamble, then a read at
  // another step
  function automatic void cut_sectors(input int sectors, input int zone, input int other_zone,
                                      input longint lba);
    real drops[$];
    int  after;
    int  take;
    int  offset;
    offset = cut_between(-CUT_OFFSET, CUT_OFFSET);
    cut_channel(offset);
    cut_gen_drain = 1'b1;
    cut_spacing(zone, after, take);
    for (int k = 0; k < sectors; k++)
      drops.push_back(real'(cut_between(CUT_BIT_FIRST, CUT_BIT_LAST)));
    cut_read(zone, sectors, drops, after, take, CUT_SECTORS, 1'b0, -1, offset, lba,
             CUT_SLACK_SEEN);
    drops.delete();
    cut_spacing(other_zone, after, take);
    cut_read(other_zone, 1, drops, after, take, CUT_SECTORS, 1'b1, -1, offset, lba + sectors,
             CUT_SLACK_SEEN);
  endfunction

  // Fills cut_port_lines and cut_model_lines. The model copy draws and
  // plans, and the writer copy takes the same lines.
  task automatic cut_expand(input string path, input int number, input string line,
                            input bit writer);
    string  key;
    int     zone;
    int     other_zone;
    int     next_zone;
    int     at_bit;
    int     count;
    longint lba;
    key = $sformatf("%s:%0d", path, number);
    cut_port_lines.delete();
    cut_model_lines.delete();
    if (writer) begin
      if (!cut_port_cache.exists(key)) begin
        tb_fail($sformatf("%s:%0d: the writer copy met a cut line the model never took", path,
                          number));
        return;
      end
      cut_port_lines  = cut_port_cache[key];
      cut_model_lines = cut_model_cache[key];
      return;
    end
    cut_active = 1'b1;
    if (cut_plain != 0)
      tb_fail($sformatf("%s:%0d: a cut case places every command, %0d were given before",
                        path, number, cut_plain));
    zone       = cut_field(line, "zone", -1);
    other_zone = cut_field(line, "other", -1);
    next_zone  = cut_field(line, "next", zone);
    at_bit     = cut_field(line, "bit", -1);
    lba        = cut_field(line, "lba", -1);
    if (zone < 0 || lba < 0 || !cut_ratio.exists(zone) || !cut_ratio.exists(next_zone) ||
        (other_zone >= 0 && !cut_ratio.exists(other_zone))) begin
      tb_fail($sformatf("%s:%0d: '%s' needs zone, lba and loaded zones", path, number, line));
      return;
    end
    if (at_bit >= 0 && (at_bit < CUT_BIT_FIRST || at_bit > CUT_BIT_LAST)) begin
      tb_fail($sformatf("%s:%0d: a cut falls at preamble bit %0d to %0d", path, number,
                        CUT_BIT_FIRST, CUT_BIT_LAST));
      return;
    end
    if ((count = cut_field(line, "pairs", 0)) > 0 && other_zone >= 0) begin
      cut_pairs(count, zone, other_zone, lba);
      cut_group_size[CUT_PAIRS] += count;
    end else if ((count = cut_field(line, "run", 0)) > 0) begin
      cut_run(count, 1'b0, zone, next_zone, at_bit, lba);
      if (count > cut_group_size[CUT_RUN]) cut_group_size[CUT_RUN] = count;
    end else if ((count = cut_field(line, "short", 0)) > 0) begin
      cut_run(count, 1'b1, zone, next_zone, -1, lba);
      if (count > cut_group_size[CUT_SHORT]) cut_group_size[CUT_SHORT] = count;
    end else if ((count = cut_field(line, "sectors", 0)) > 1 && other_zone >= 0) begin
      cut_sectors(count, zone, other_zone, lba);
      cut_group_size[CUT_SECTORS] += count;
    end else if (sa_line(line, zone, other_zone, lba)) begin
      cut_group_size[CUT_RECLAIM]++;
    end else begin
      tb_fail($sformatf("%s:%0d: cannot expand '%s'", path, number, line));
      return;
    end
    cut_port_cache[key]  = cut_port_lines;
    cut_model_cache[key] = cut_model_lines;
  endtask

  // ==========================================================================
  // Fall of a cut read, from the model's track
  // ==========================================================================
  // The read gate is high while the track position of reader 0, lane 0 lies
  // before the cut, and rd_gate follows the model's step by one edge. From
  // two steps of the read's play the last high step is known, and the gate
  // is first sampled low two edges after it.
  function automatic void cut_model_step();
    real    position;
    real    advance;
    longint index;
    if (!cut_active) return;
    index    = cut_played;
    position = kkp_model_true_pos(model, 0, 0);
    if (position < -1.0e8 || index >= cut_after.size()) begin
      cut_step_index = -1;
      return;
    end
    if (index == cut_step_index && cut_cut[index] && cut_fall_due[index] < 0 &&
        position < cut_drop[index]) begin
      advance = position - cut_step_position;
      if (advance > 0.0)
        cut_fall_due[index] = cycle + longint'($ceil((cut_drop[index] - position) / advance)) + 1;
    end
    cut_step_index    = index;
    cut_step_position = position;
  endfunction

  // ==========================================================================
  // Command driver hold
  // ==========================================================================
  // Every word of a cut case is queued at once, so that a command's second
  // word waits behind its first. The driver asks before each word leaves.
  // A read with a gap is held until its first word leaves two edges before
  // the one that must take its second word, the take before its first rise.
  // A read after a drain waits until every earlier read status was taken.
  function automatic void cut_queue(input bit [63:0] word);
    cmd_q.push_back({32'd0, word});
    cmd_pushed++;
    if (cut_queued_second || cmd_words(word) != 2) cut_queued++;
    cut_queued_second = !cut_queued_second && cmd_words(word) == 2;
  endfunction

  // A register write of a cut case waits until every read queued before it
  // has reported, so that SKEW changes only between fragments
  task automatic cut_reg_wait();
    int reads;
    if (!cut_active) return;
    reads = cut_queued < cut_base.size() ? cut_base[cut_queued] : cut_role.size();
    activity = $sformatf("a register write waits for the status of read sector %0d", reads - 1);
    while (cut_drv_cmd < cut_queued || cut_reads_seen < reads) @(posedge clk);
  endtask

  function automatic bit cut_hold(input bit [63:0] word);
    longint fall;
    int     index;
    if (!cut_active) return 1'b0;
    if (cut_drv_second) begin
      cut_drv_second = 1'b0;
      return 1'b0;
    end
    index = cut_drv_cmd;
    if (index < cut_after.size()) begin
      if (cut_drain[index] && cut_reads_seen < cut_base[index]) return 1'b1;

      // An overrun sector can report before its gate falls, so a drained
      // read also waits for that fall and the gap of a step change
      if (cut_drain[index] && cut_group[index] == CUT_RECLAIM && index > 0 &&
          (cut_fall_seen[index-1] < 0 || cycle < cut_fall_seen[index-1] + CUT_GAP_STEP))
        return 1'b1;
      if (index > 0 && cut_after[index] >= 0 && !cut_free_take[index]) begin
        fall = cut_fall_due[index-1] >= 0 ? cut_fall_due[index-1] : cut_fall_seen[index-1];
        if (fall < 0 || cycle < fall + cut_after[index] - cut_take[index] - 2) return 1'b1;
      end
      if (cut_hold_on[index]) begin
        cut_out_hold    = 1'b1;
        cut_out_free_at = -1;
        $display("[tb] %0d: m_rdata and m_stat held from the first read of a run (LBA %0d)", cycle,
                 cut_lba[index]);
      end
    end
    cut_drv_second = cmd_words(word) == 2;
    cut_drv_cmd++;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Placement at the ports
  // ==========================================================================
  function automatic void cut_count_corners(input int index);
    int g;
    int t;
    if (!cut_next[index] || cut_group[index] != CUT_PAIRS) return;
    g = cut_after[index];
    t = cut_take[index];
    if (cut_bit[index] == CUT_BIT_FIRST) cut_corner[CUT_C_FIRST]++;
    if (cut_bit[index] == CUT_BIT_LAST) cut_corner[CUT_C_LAST]++;
    if (!cut_other[index] && g == CUT_GAP_MIN) cut_corner[CUT_C_SAME_MIN]++;
    if (!cut_other[index] && g == CUT_GAP_MAX) cut_corner[CUT_C_SAME_MAX]++;
    if (cut_other[index] && g == CUT_GAP_STEP) cut_corner[CUT_C_OTHER_MIN]++;
    if (cut_other[index] && g == CUT_GAP_MAX) cut_corner[CUT_C_OTHER_MAX]++;
    if (t == CUT_TAKE_MIN) cut_corner[CUT_C_TAKE_MIN]++;
    if (t == CUT_TAKE_MAX) cut_corner[CUT_C_TAKE_MAX]++;
    if (cut_offset[index] == -CUT_OFFSET) cut_corner[CUT_C_SLOW]++;
    if (cut_offset[index] == CUT_OFFSET) cut_corner[CUT_C_FAST]++;
    if (t > g) cut_corner[CUT_C_EARLY]++;
  endfunction

  function automatic void cut_first_rise(input int index);
    longint gap;
    longint take;
    bit     placed;
    gap  = cycle - cut_last_fall;
    take = cycle - cut_accept[index];
    cut_rise[index] = cycle;
    if (cut_group[index] == CUT_RUN && !cut_next[index]) begin
      if (index > 0 && cut_group[index-1] == CUT_RUN && !cut_next[index-1] &&
          gap == CUT_GAP_MIN)
        cut_run_streak++;
      else cut_run_streak = 1;
      if (cut_run_streak > cut_run_best) cut_run_best = cut_run_streak;
    end
    if (cut_after[index] < 0) return;
    placed = gap == cut_after[index] && (take == cut_take[index] || cut_free_take[index]);
    if (!placed) begin
      cut_misplaced++;
      tb_fail($sformatf("LBA %0d: gate sampled high %0d cycles after the last fall and %0d after the command, placed for %0d and %0d",
                        cut_lba[index], gap, take, cut_after[index], cut_take[index]));
      return;
    end
    if ((take < CUT_TAKE_MIN && !cut_free_take[index]) || gap < CUT_GAP_MIN ||
        (cut_other[index] && gap < CUT_GAP_STEP))
      tb_fail($sformatf("LBA %0d: gate %0d cycles after the fall and %0d after the command breaks the rules",
                        cut_lba[index], gap, take));
    cut_placed++;
    cut_count_corners(index);
    if (cut_next[index] && (cut_group[index] == CUT_RUN || cut_group[index] == CUT_SHORT) &&
        gap == CUT_GAP_MIN && index >= CUT_RUN_MIN) begin
      bit run;
      run = 1'b1;
      for (int k = 1; k <= CUT_RUN_MIN; k++)
        if (cut_next[index-k] || cut_group[index-k] != cut_group[index] ||
            (k < CUT_RUN_MIN && cut_rise[index-k] - cut_fall_seen[index-k-1] != CUT_GAP_MIN))
          run = 1'b0;
      if (run) cut_after_run++;
    end
  endfunction

  function automatic void cut_last_fall_of(input int index, input longint high);
    cut_fall_seen[index] = cycle;
    if (cut_hold_off[index]) cut_out_free_at = cycle + CUT_HOLD_AFTER;
    if (cut_fall_due[index] >= 0 && cut_fall_due[index] != cycle)
      tb_fail($sformatf("LBA %0d: gate first sampled low at %0d, predicted at %0d", cut_lba[index],
                        cycle, cut_fall_due[index]));
    if (cut_group[index] == CUT_SECTORS && !cut_next[index]) cut_multi_frags += cut_frags[index];
    if (cut_group[index] == CUT_SHORT && !cut_next[index] && high == 1) begin
      cut_block_seen[$sformatf("SKEW %0d at ratio %0.4f", cut_skew[index],
                               cut_ratio[cut_zone[index]])]++;
      if (cut_skew[index] == CUT_SKEW_TOP && cut_ratio[cut_zone[index]] == CUT_RATIO_LOW)
        cut_skew_block++;
    end
    if (cut_group[index] == CUT_SHORT && !cut_next[index]) begin
      if (high == 1 && index > 0 && cut_group[index-1] == CUT_SHORT && !cut_next[index-1] &&
          cut_rise[index] - cut_fall_seen[index-1] == CUT_GAP_MIN)
        cut_short_streak++;
      else cut_short_streak = high == 1 ? 1 : 0;
      if (cut_short_streak > cut_short_best) cut_short_best = cut_short_streak;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cut_gate_before  = 1'b0;
      cut_frags_risen  = 0;
      cut_frags_fallen = 0;
      cut_cmds_taken   = 0;
      cut_take_second  = 1'b0;
      cut_last_fall    = -1000;
      cut_beats        = 0;
      cut_drv_cmd      = 0;
      cut_drv_second   = 1'b0;
    end else if (cut_active) begin

      // End of an output hold
      if (cut_out_hold && cut_out_free_at >= 0 && cycle >= cut_out_free_at) begin
        cut_out_hold    = 1'b0;
        cut_out_free_at = -1;
        $display("[tb] %0d: m_rdata and m_stat released", cycle);
      end

      // Gate edges
      if (rd_gate === 1'b1 && !cut_gate_before) begin
        cut_frag_rise = cycle;
        if (cut_frags_risen < cut_frag_cmd.size()) begin
          int index;
          index = cut_frag_cmd[cut_frags_risen];
          if (cut_frags_risen == 0 || cut_frag_cmd[cut_frags_risen-1] != index)
            cut_first_rise(index);
        end else begin
          tb_fail("a read gate rose that no planned fragment explains");
        end
        cut_frags_risen++;
      end
      if (rd_gate !== 1'b1 && cut_gate_before) begin
        if (cut_frags_fallen < cut_frag_cmd.size()) begin
          int index;
          index = cut_frag_cmd[cut_frags_fallen];
          if (cut_frags_fallen + 1 == cut_frag_cmd.size() ||
              cut_frag_cmd[cut_frags_fallen+1] != index)
            cut_last_fall_of(index, cycle - cut_frag_rise);
        end
        cut_frags_fallen++;
        cut_last_fall = cycle;
      end
      cut_gate_before = rd_gate === 1'b1;

      // Command words
      if (s_cmd_tvalid === 1'b1 && s_cmd_tready === 1'b1) begin
        if (cut_take_second) begin
          cut_take_second = 1'b0;
          if (cut_cmds_taken < cut_accept.size()) cut_accept[cut_cmds_taken] = cycle;
          cut_cmds_taken++;
        end else if (cmd_words(s_cmd_tdata) == 2) begin
          cut_take_second = 1'b1;
        end else begin
          if (cut_cmds_taken < cut_accept.size()) cut_accept[cut_cmds_taken] = cycle;
          cut_cmds_taken++;
        end
      end

      // Data beats of each read sector, against zero and the written data
      if (m_rdata_tvalid === 1'b1 && m_rdata_tready === 1'b1) begin
        longint lba;
        int     sector;
        sector = cut_done_set.size();
        lba    = sector < cut_role_lba.size() ? cut_role_lba[sector] : -1;
        if (cut_beats == 0) begin
          cut_beats_set  = 0;
          cut_bits_wrong = 0;
        end
        if (m_rdata_tdata !== 64'h0) cut_beats_set++;
        if (lba >= 0 && written_data.exists(lba[31:0]) && cut_beats < written_data[lba[31:0]].size())
          cut_bits_wrong += $countones(m_rdata_tdata ^ written_data[lba[31:0]][cut_beats]);
        cut_beats++;
        if (m_rdata_tlast === 1'b1) begin
          if (cut_beats != KKP_BEATS_N)
            tb_fail($sformatf("read sector %0d ended after %0d beats", sector, cut_beats));
          cut_done_set.push_back(cut_beats_set);
          cut_done_wrong.push_back(cut_bits_wrong);
          cut_done_known.push_back(lba >= 0 && written_data.exists(lba[31:0]));
          cut_beats = 0;
        end
      end

      // Status of each read sector by its role
      if (m_stat_tvalid === 1'b1 && m_stat_tready === 1'b1 && m_stat_tdata[63:60] == 4'h1)
        cut_status(m_stat_tdata);
    end
  end

  // A cut sector reports sync_fail, and a sector that found no slot reports
  // the overrun flag, each without a decoder pass and with zero data. The
  // next read returns every user bit.
  function automatic void cut_status(input bit [63:0] word);
    int     sector;
    int     flag;
    longint lba;
    sector = cut_reads_seen;
    cut_reads_seen++;
    if (sector >= cut_role.size()) begin
      tb_fail($sformatf("read status beyond the planned sectors: %s", stat_text(word)));
      return;
    end
    lba = cut_role_lba[sector];
    if (word[31:0] !== lba[31:0])
      tb_fail($sformatf("read sector %0d reports LBA %0d, planned %0d", sector, word[31:0], lba));
    if (sector >= cut_done_set.size()) begin
      tb_fail($sformatf("LBA %0d: status before its last data beat", lba));
      return;
    end
    if (cut_role[sector] == CUT_SLOT) begin
      return;
    end else if (cut_role[sector] == CUT_NEXT) begin
      if (!word[59] || word[57:48] != 10'h0 || !cut_done_known[sector] ||
          cut_done_wrong[sector] != 0)
        tb_fail($sformatf("LBA %0d after a cut: %s with %0d of %0d user bits wrong%s, ok with flags 0 and every bit expected",
                          lba, stat_text(word), cut_done_wrong[sector], KKP_BEATS_N * 64,
                          cut_done_known[sector] ? "" : " (written data not known)"));
      else cut_checked[CUT_NEXT]++;
    end else begin
      flag = cut_role[sector] == CUT_CUT ? KKP_F_SYNCFAIL_BIT : KKP_F_OVERRUN_BIT;
      if (word[59] || !word[48+flag] || word[47:44] != 0 || cut_done_set[sector] != 0)
        tb_fail($sformatf("LBA %0d %s: %s with %0d beats not zero, %s without a pass and zero beats expected",
                          lba, cut_role[sector] == CUT_CUT ? "cut in its preamble" : "with no slot",
                          stat_text(word), cut_done_set[sector],
                          cut_role[sector] == CUT_CUT ? "sync_fail" : "overrun"));
      else cut_checked[cut_role[sector]]++;
    end
  endfunction

  // ==========================================================================
  // Cases reached
  // ==========================================================================
  function automatic int cut_cases_missed();
    string names [CUT_CORNERS];
    int    missed;
    if (!cut_active) begin
      if (need_skew_block != 0) tb_fail("one-block fragments needed, and no cut case ran");
      return need_skew_block != 0;
    end
    names[CUT_C_FIRST]     = "cut at preamble bit 8";
    names[CUT_C_LAST]      = "cut at preamble bit 127";
    names[CUT_C_SAME_MIN]  = "same step, gate 4 cycles after the fall";
    names[CUT_C_SAME_MAX]  = "same step, gate 160 cycles after the fall";
    names[CUT_C_OTHER_MIN] = "other step, gate 32 cycles after the fall";
    names[CUT_C_OTHER_MAX] = "other step, gate 160 cycles after the fall";
    names[CUT_C_TAKE_MIN]  = "taken 4 cycles before its gate";
    names[CUT_C_TAKE_MAX]  = "taken 10 cycles before its gate";
    names[CUT_C_SLOW]      = "disk 0.5% slow";
    names[CUT_C_FAST]      = "disk 0.5% fast";
    names[CUT_C_EARLY]     = "taken before the cut gate fell";
    missed = 0;
    cut_checked[CUT_SLOT] = sa_passed;
    $display("[tb] cut reads: %0d of %0d cut sectors, %0d of %0d overrun sectors, %0d of %0d next sectors and %0d of %0d sectors of the slot account as specified, %0d reads placed, %0d misplaced",
             cut_checked[CUT_CUT], cut_planned[CUT_CUT], cut_checked[CUT_OVER],
             cut_planned[CUT_OVER], cut_checked[CUT_NEXT], cut_planned[CUT_NEXT],
             cut_checked[CUT_SLOT], cut_planned[CUT_SLOT], cut_placed, cut_misplaced);
    foreach (cut_checked[r])
      if (cut_checked[r] != cut_planned[r]) begin
        tb_fail($sformatf("%0d of %0d sectors of role %0d as specified", cut_checked[r],
                          cut_planned[r], r));
        missed++;
      end
    if (cut_group_size[CUT_PAIRS] != 0) begin
      for (int c = 0; c < CUT_CORNERS; c++) begin
        $display("[tb] case reached: %0d pairs %s", cut_corner[c], names[c]);
        if (cut_corner[c] == 0) begin
          tb_fail($sformatf("no pair %s", names[c]));
          missed++;
        end
      end
    end
    if (cut_group_size[CUT_RUN] != 0) begin
      $display("[tb] case reached: %0d reads cut in their preambles in a row, 4 cycles apart, the test needs %0d",
               cut_run_best, cut_group_size[CUT_RUN]);
      if (cut_run_best < cut_group_size[CUT_RUN]) begin
        tb_fail($sformatf("%0d preamble cuts in a row, the test needs %0d", cut_run_best,
                          cut_group_size[CUT_RUN]));
        missed++;
      end
    end
    if (cut_group_size[CUT_SHORT] != 0) begin
      $display("[tb] case reached: %0d one-cycle fragments in a row, 5 cycles apart, the test needs %0d",
               cut_short_best, cut_group_size[CUT_SHORT]);
      if (cut_short_best < cut_group_size[CUT_SHORT]) begin
        tb_fail($sformatf("%0d one-cycle fragments in a row, the test needs %0d", cut_short_best,
                          cut_group_size[CUT_SHORT]));
        missed++;
      end
    end
    if (cut_need_after_run != 0) begin
      $display("[tb] case reached: %0d reads 4 cycles after a run of %0d, the test needs %0d",
               cut_after_run, CUT_RUN_MIN, cut_need_after_run);
      if (cut_after_run < cut_need_after_run) begin
        tb_fail($sformatf("%0d reads 4 cycles after a run, the test needs %0d", cut_after_run,
                          cut_need_after_run));
        missed++;
      end
    end
    foreach (cut_block_seen[key])
      $display("[tb] case reached: %0d one-block fragments at %s", cut_block_seen[key], key);
    if (need_skew_block != 0) begin
      $display("[tb] case reached: %0d one-block fragments at SKEW %0d and ratio %0.1f, the test needs %0d",
               cut_skew_block, CUT_SKEW_TOP, CUT_RATIO_LOW, need_skew_block);
      if (cut_skew_block < need_skew_block) begin
        tb_fail($sformatf("%0d one-block fragments at SKEW %0d and ratio %0.1f, the test needs %0d",
                          cut_skew_block, CUT_SKEW_TOP, CUT_RATIO_LOW, need_skew_block));
        missed++;
      end
    end
    if (cut_group_size[CUT_SECTORS] != 0) begin
      $display("[tb] case reached: %0d fragments of commands with every sector cut, the test needs %0d",
               cut_multi_frags, cut_group_size[CUT_SECTORS]);
      if (cut_multi_frags < cut_group_size[CUT_SECTORS]) begin
        tb_fail($sformatf("%0d fragments of commands with every sector cut, the test needs %0d",
                          cut_multi_frags, cut_group_size[CUT_SECTORS]));
        missed++;
      end
    end
    return missed;
  endfunction
