// ============================================================================
// tb_kkp_wr.sv : write path testbench against the reference model
// ============================================================================

module tb_kkp_wr;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle kkp_model_new(
    input int readers,
    input int lanes,
    input int slots
  );
  import "DPI-C" function void kkp_model_free(input chandle m);
  import "DPI-C" function int kkp_model_line(
    input chandle m,
    input string  line
  );
  import "DPI-C" function string kkp_model_error(input chandle m);
  import "DPI-C" function int kkp_model_wdata(
    input chandle m,
    output longint beat,
    output int last
  );
  import "DPI-C" function int kkp_model_exp_nrz(
    input chandle m,
    output int data,
    output int pcomp
  );
  import "DPI-C" function int kkp_model_exp_stat(
    input  chandle m,
    output longint word,
    output longint mask
  );

  // ---------------------------------------------------------------------------
  // Sector kinds
  // ---------------------------------------------------------------------------
  typedef enum int {
    K_NORMAL,   // every fragment written
    K_ILLEGAL,  // command illegal, gates come, no NRZ
    K_ABORT,    // aborted before its first gate, no gate at all
    K_ABORT2,   // split, first fragment written, second aborted
    K_FAULT,    // write gate falls early in fragment fault_frag
    K_UNDER,    // data withheld until the fragment runs dry
    K_LATE,     // gate rises while the framer still waits on dropped sectors
    K_LEAD,     // first beat taken at the latest lead after the gate
    K_LEAD_OUT  // first beat taken one cycle after the latest lead
  } kind_t;

  typedef struct {
    kind_t  kind;
    longint lba;
    int     split;       // split bytes, 0 when not split
    int     fault_frag;
    int     fault_word;  // words taken before the gate falls
    int     codes_word;  // precompensation table, code 0 in bits 1:0
    bit     hold;        // the formatter holds its beats until released
    int     desc_wait;   // gate cycles before the descriptor is offered
    longint status;
  } sector_t;

  typedef struct {
    int sector;
    bit second;
    int split;
    bit gate;    // a gate comes
    bit framed;  // NRZ expected
    int words;   // NRZ words of a full fragment
    bit last;    // closes its sector
  } frag_t;

  localparam int SECT_BYTES = 4608;

  // Latest first beat after the edge at which the gate rises, and the words
  // a fragment then writes when its first beat is one cycle later
  localparam int LEAD_LIMIT = 17;
  localparam int LEAD_OUT_WORDS = 19;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        ctl_wr_gate = 1'b0;
  logic        ctl_wd_vld = 1'b0;
  logic [63:0] ctl_wd_data = '0;
  wire         ctl_wd_rdy;
  wire         wr_stat_vld;
  logic        wr_stat_rdy = 1'b0;
  wire  [63:0] wr_stat_data;
  logic [31:0] cfg_pcomp = 32'h0000_0090;
  logic        s_wdata_tvalid = 1'b0;
  wire         s_wdata_tready;
  logic [63:0] s_wdata_tdata = '0;
  logic        s_wdata_tlast = 1'b0;
  wire         m_nrz_valid;
  wire         m_nrz_ready;
  logic        ready_draw = 1'b0;
  logic        ctl_wd_taken = 1'b0;
  wire  [ 7:0] m_nrz_data;
  wire  [15:0] m_nrz_pcomp;

  kkp_wr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_wr_gate     (ctl_wr_gate),
      .ctl_wr_cmd_first(1'b0),
      .ctl_wd_vld      (ctl_wd_vld),
      .ctl_wd_rdy      (ctl_wd_rdy),
      .ctl_wd_data     (ctl_wd_data),
      .wr_stat_vld     (wr_stat_vld),
      .wr_stat_rdy     (wr_stat_rdy),
      .wr_stat_data    (wr_stat_data),
      .cfg_pcomp       (cfg_pcomp),
      .s_wdata_tvalid  (s_wdata_tvalid),
      .s_wdata_tready  (s_wdata_tready),
      .s_wdata_tdata   (s_wdata_tdata),
      .s_wdata_tlast   (s_wdata_tlast),
      .m_nrz_valid     (m_nrz_valid),
      .m_nrz_ready     (m_nrz_ready),
      .m_nrz_data      (m_nrz_data),
      .m_nrz_pcomp     (m_nrz_pcomp)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  chandle mdl;
  string mode;
  int errors;
  longint cycle;
  longint max_cycles;
  int ready_pct;
  int gap_pct;
  int epoch;

  sector_t sect[$];
  frag_t frag[$];
  logic [23:0] exp_word[$][$];  // per fragment: {pcomp, data}
  logic [63:0] beats[$];
  logic beat_last[$];
  longint beat_sector_start[$];  // index of the first beat of each sector

  // progress shared between the processes
  int nrz_frag;  // fragment whose gate is open and framed, -1 none
  int nrz_count;  // words taken in that fragment
  int nrz_full;  // serializer asks every cycle
  int release_sector;
  longint beats_taken;
  int stats_seen;
  int frags_done;
  logic [63:0] wd_queue[$];
  longint wd_offer_at;  // first cycle in which a queued descriptor is offered
  longint checked_words;

  // held first beat of a lead sector
  int lead_sector;
  longint lead_gate;  // edge at which the gate rose
  longint lead_edge;  // edge at which the beat is to be taken
  longint lead_taken;  // edge at which it was taken
  longint desc_taken;  // edge at which the sector's descriptor was taken
  int lead_checked;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // ---------------------------------------------------------------------------
  // Model lines
  // ---------------------------------------------------------------------------
  task automatic model_line(string line);
    if (kkp_model_line(mdl, line) != 0) begin
      $fatal(1, "reference model rejected '%s': %s", line, kkp_model_error(mdl));
    end
  endtask

  task automatic model_open();
    mdl = kkp_model_new(2, 8, 4);
    if (mdl == null) $fatal(1, "reference model cannot be created (code table missing or bad)");
    model_line("zone 1 ratio=0.9375 target=gpr3 budget=3");
  endtask

  // Words of one fragment from the model's NRZ queue
  task automatic take_words(int count, bit keep);
    logic [23:0] words[$];
    int data, pcomp;
    for (int k = 0; k < count; k++) begin
      if (kkp_model_exp_nrz(mdl, data, pcomp) != 1) begin
        $fatal(1, "reference model has fewer NRZ words than the sector format gives");
      end
      words.push_back({pcomp[15:0], data[7:0]});
    end
    if (!keep) words.delete();
    exp_word.push_back(words);
  endtask

  // One write command: count sectors from lba, a split, the kind of each sector
  task automatic add_command(int count, longint lba, int split_sector, int split_bytes,
                             kind_t kinds[$], int fault_frag[$], bit illegal);
    string line;
    int codes_word, codes[4];
    longint beat, word, mask;
    int last;

    for (int k = 0; k < 4; k++) codes[k] = rnd(0, 3);
    codes_word = codes[0] | (codes[1] << 2) | (codes[2] << 4) | (codes[3] << 6);
    model_line($sformatf("precomp table=%0d,%0d,%0d,%0d", codes[0], codes[1], codes[2], codes[3]));
    line = $sformatf("write zone=%0d count=%0d lba=%0d", illegal ? 9 : 1, count, lba);
    if (split_bytes > 0) line = {line, $sformatf(" split=%0d@%0d", split_sector, split_bytes)};
    model_line(line);

    for (int s = 0; s < count; s++) begin
      sector_t st;
      int split = (split_bytes > 0 && s == split_sector) ? split_bytes : 0;
      int nfrag = (split > 0) ? 2 : 1;

      st.kind = kinds[s];
      st.lba = (lba + longint'(s)) & 64'hFFFF_FFFF;
      st.split = split;
      st.fault_frag = fault_frag[s];
      st.fault_word = 0;
      st.hold = (st.kind == K_UNDER);
      st.desc_wait = 0;
      st.codes_word = codes_word;
      if (kkp_model_exp_stat(mdl, word, mask) != 1) $fatal(1, "reference model gave no status");
      case (st.kind)
        K_ABORT, K_ABORT2:        st.status = {4'h2, 1'b0, 1'b0, 10'h080, 16'd0, st.lba[31:0]};
        K_FAULT, K_UNDER, K_LATE: st.status = {4'h2, 1'b0, 1'b0, 10'h100, 16'd0, st.lba[31:0]};
        K_LEAD_OUT:               st.status = {4'h2, 1'b0, 1'b0, 10'h100, 16'd0, st.lba[31:0]};
        default:                  st.status = word;
      endcase
      beat_sector_start.push_back(longint'(beats.size()));
      for (int b = 0; b < 512; b++) begin
        if (kkp_model_wdata(mdl, beat, last) != 1) $fatal(1, "reference model gave no write data");
        beats.push_back(beat);
        beat_last.push_back(last[0]);
      end

      for (int f = 0; f < nfrag; f++) begin
        frag_t fr;
        int bytes = (split == 0) ? SECT_BYTES : (f == 0 ? split : SECT_BYTES - split);
        fr.sector = sect.size();
        fr.second = (f != 0);
        fr.split = split;
        fr.words = 26 + bytes;
        fr.last = (f == nfrag - 1);
        fr.gate = !(st.kind == K_ABORT || (st.kind == K_ABORT2 && f == 1));
        fr.framed = (st.kind inside {K_NORMAL, K_LEAD, K_LEAD_OUT}) ||
            (st.kind == K_ABORT2 && f == 0) ||
            ((st.kind == K_FAULT || st.kind == K_UNDER) && f <= st.fault_frag);
        if (st.kind == K_FAULT && f == st.fault_frag) st.fault_word = rnd(1, fr.words - 2);
        frag.push_back(fr);
        if (illegal) take_words(0, 1'b0);
        else take_words(fr.words, fr.framed);
      end
      sect.push_back(st);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Descriptors, as the control unit forms them
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] descriptor(int f);
    frag_t fr = frag[f];
    sector_t st = sect[fr.sector];
    logic [63:0] d = '0;
    d[31:0]  = st.lba[31:0];
    d[44:32] = 13'(fr.split);
    d[45]    = (fr.split != 0);
    d[46]    = fr.second;
    d[47]    = (st.kind == K_ILLEGAL);
    d[48]    = !fr.gate;
    d[49]    = (st.kind == K_ILLEGAL);
    d[50]    = !fr.gate;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Formatter
  // ---------------------------------------------------------------------------
  task automatic formatter(int my_epoch);
    longint mark;
    for (int b = 0; b < beats.size(); b++) begin
      int s = b / 512;
      if (b % 512 == 0 && sect[s].kind inside {K_LEAD, K_LEAD_OUT}) begin
        // offered in the cycle before the edge the case asks for
        s_wdata_tvalid <= 1'b0;
        while (lead_sector != s && epoch == my_epoch) @(negedge clk);
        if (cycle >= lead_edge) fail($sformatf("sector %0d: gate rose too late for its lead", s));
        while (cycle < lead_edge - 1 && epoch == my_epoch) @(negedge clk);
      end else if (b % 512 == 0 && sect[s].hold && release_sector < s) begin
        s_wdata_tvalid <= 1'b0;
        while (release_sector < s && epoch == my_epoch) @(negedge clk);
      end
      if (!(sect[s].kind inside {K_LEAD, K_LEAD_OUT}) && rnd(1, 100) <= gap_pct) begin
        s_wdata_tvalid <= 1'b0;
        repeat (rnd(1, 4)) @(negedge clk);
      end
      if (epoch != my_epoch) return;
      s_wdata_tvalid <= 1'b1;
      s_wdata_tdata  <= beats[b];
      s_wdata_tlast  <= beat_last[b];
      mark = beats_taken;
      do @(negedge clk); while (beats_taken == mark && epoch == my_epoch);
      if (epoch != my_epoch) return;
    end
    s_wdata_tvalid <= 1'b0;
  endtask

  // Transfers are counted at the clock edge; the formatter waits on the count.
  // The cycle count moves at the same edge, so it still holds the one before.
  always @(posedge clk) begin
    if (rst_n && s_wdata_tvalid && s_wdata_tready) begin
      if (lead_sector >= 0 && beats_taken == beat_sector_start[lead_sector]) lead_taken = cycle + 1;
      beats_taken++;
    end
    if (rst_n && ctl_wd_vld && ctl_wd_rdy && lead_sector >= 0) desc_taken = cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Gates and descriptors
  // ---------------------------------------------------------------------------
  task automatic push_descriptor(int f);
    wd_queue.push_back(descriptor(f));
  endtask

  task automatic gater(int my_epoch);
    for (int f = 0; f < frag.size(); f++) begin
      frag_t   fr = frag[f];
      sector_t st = sect[fr.sector];
      bit      lead = (st.kind inside {K_LEAD, K_LEAD_OUT});

      if (!fr.gate) begin
        push_descriptor(f);
        @(negedge clk);
        frags_done++;
        continue;
      end

      // Data of an aborted or starved sector may still be on its way, and the
      // framer takes the next gate only once it has dropped them.
      if (!fr.second && fr.sector > 0 && st.kind != K_LATE &&
          sect[fr.sector-1].kind inside {K_ILLEGAL, K_ABORT, K_ABORT2, K_LATE, K_LEAD_OUT}) begin
        while (stats_seen < fr.sector && epoch == my_epoch) @(negedge clk);
      end
      // The formatter has the first beats of a sector in before its gate
      if (!fr.second && !(st.kind inside {K_UNDER, K_LATE}) && !lead) begin
        while (beats_taken < beat_sector_start[fr.sector] + 64 && epoch == my_epoch) begin
          @(negedge clk);
        end
      end
      // A lead sector's gate waits until the encoder has finished the sectors before
      if (lead) begin
        while (beats_taken < beat_sector_start[fr.sector] && epoch == my_epoch) @(negedge clk);
        repeat (200) @(negedge clk);
      end
      repeat (rnd(4, fr.second ? 120 : 30)) @(negedge clk);
      if (epoch != my_epoch) return;
      cfg_pcomp <= {24'd0, 8'(st.codes_word)};

      // A lead sector's descriptor is queued a cycle ahead, so that it is
      // offered exactly desc_wait cycles after the gate rises.
      if (lead) begin
        wd_offer_at = cycle + 1 + longint'(st.desc_wait);
        push_descriptor(f);
        nrz_full = 1;
      end
      @(negedge clk);
      if (epoch != my_epoch) return;
      nrz_frag  = fr.framed ? f : -1;
      nrz_count = 0;
      nrz_full  = (st.kind inside {K_UNDER, K_LEAD, K_LEAD_OUT});
      ctl_wr_gate <= 1'b1;
      if (lead) begin
        // The gate stands for the register of kkp_ctrl set at the edge just past
        lead_gate   = cycle;
        lead_edge   = cycle + ((st.kind == K_LEAD) ? LEAD_LIMIT : LEAD_LIMIT + 1);
        lead_taken  = -1;
        desc_taken  = -1;
        lead_sector = fr.sector;
      end else begin
        push_descriptor(f);
      end

      if (st.kind == K_LEAD_OUT) begin
        // the fragment faults after its first words and the rest are dropped
        repeat (LEAD_LIMIT + 200) @(negedge clk);
      end else if (st.kind == K_UNDER && fr.framed) begin
        // the data come while the gate is still high, too late to be written
        repeat (rnd(60, 200)) @(negedge clk);
        release_sector = fr.sector;
        repeat (200) @(negedge clk);
      end else if (st.kind == K_FAULT && fr.second == st.fault_frag) begin
        while (nrz_count < st.fault_word && epoch == my_epoch) @(negedge clk);
      end else if (fr.framed) begin
        while (nrz_count < fr.words && epoch == my_epoch) @(negedge clk);
        repeat (rnd(0, 4)) @(negedge clk);
      end else if (st.kind == K_LATE) begin
        // the withheld data of the sectors before come only after this gate
        repeat (rnd(60, 150)) @(negedge clk);
        release_sector = fr.sector;
        repeat (1200) @(negedge clk);
      end else begin
        repeat (rnd(20, 100)) @(negedge clk);
      end
      if (epoch != my_epoch) return;

      ctl_wr_gate <= 1'b0;
      nrz_full = 0;
      if (fr.framed) begin
        if (st.kind inside {K_NORMAL, K_LEAD} || (st.kind == K_ABORT2 && fr.second == 0)) begin
          if (nrz_count != fr.words)
            fail($sformatf("fragment %0d: %0d NRZ words of %0d", f, nrz_count, fr.words));
        end else if (st.kind == K_FAULT && nrz_count != st.fault_word) begin
          fail(
              $sformatf(
              "fragment %0d: %0d NRZ words before the gate fell at %0d", f, nrz_count, st.fault_word
              ));
        end else if (st.kind == K_UNDER && nrz_count > 20) begin
          fail($sformatf(
               "fragment %0d: %0d words written although its data were withheld", f, nrz_count));
        end else if (st.kind == K_LEAD_OUT && nrz_count != LEAD_OUT_WORDS) begin
          fail($sformatf(
               "fragment %0d: %0d NRZ words with a late first beat, %0d expected",
               f,
               nrz_count,
               LEAD_OUT_WORDS
               ));
        end
      end
      if (lead) begin
        if (lead_taken != lead_edge) begin
          fail($sformatf(
               "sector %0d: first beat taken %0d cycles after the gate, the case asks for %0d",
               fr.sector,
               lead_taken - lead_gate,
               lead_edge - lead_gate
               ));
        end
        if (desc_taken != lead_gate + 1 + longint'(st.desc_wait)) begin
          fail($sformatf(
               "sector %0d: descriptor taken %0d cycles after the gate, offered after %0d",
               fr.sector,
               desc_taken - lead_gate,
               1 + st.desc_wait
               ));
        end
        lead_sector = -1;
        lead_checked++;
      end
      @(negedge clk);
      if (epoch != my_epoch) return;
      nrz_frag = -1;
      frags_done++;
    end
  endtask

  // Descriptor port of the control unit's queue
  always @(negedge clk) begin
    if (!rst_n) begin
      ctl_wd_vld <= 1'b0;
    end else if (!ctl_wd_vld || ctl_wd_taken) begin
      if (wd_queue.size() > 0 && cycle >= wd_offer_at) begin
        ctl_wd_vld  <= 1'b1;
        ctl_wd_data <= wd_queue.pop_front();
      end else begin
        ctl_wd_vld <= 1'b0;
      end
    end
  end

  always @(posedge clk) ctl_wd_taken <= ctl_wd_vld && ctl_wd_rdy;

  // ---------------------------------------------------------------------------
  // Serializer
  // ---------------------------------------------------------------------------
  // The serializer asks only while the write gate is high
  always @(negedge clk) ready_draw <= (nrz_full != 0) || (rnd(1, 100) <= ready_pct);
  assign m_nrz_ready = ctl_wr_gate && ready_draw;

  always @(posedge clk) begin
    if (rst_n && m_nrz_valid && m_nrz_ready) begin
      if (nrz_frag < 0) begin
        fail($sformatf("NRZ word 0x%02h with no framed fragment open", m_nrz_data));
      end else if (nrz_count >= exp_word[nrz_frag].size()) begin
        fail($sformatf("fragment %0d: NRZ word %0d beyond the fragment", nrz_frag, nrz_count));
      end else begin
        logic [23:0] want;
        want = exp_word[nrz_frag][nrz_count];
        checked_words++;
        if ({m_nrz_pcomp, m_nrz_data} !== want) begin
          fail($sformatf(
               "fragment %0d word %0d: data 0x%02h pcomp 0x%04h, model 0x%02h 0x%04h",
               nrz_frag,
               nrz_count,
               m_nrz_data,
               m_nrz_pcomp,
               want[7:0],
               want[23:8]
               ));
        end
      end
      nrz_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always @(negedge clk) wr_stat_rdy <= (rnd(1, 100) <= 70);

  always @(posedge clk) begin
    if (rst_n && wr_stat_vld && wr_stat_rdy) begin
      if (stats_seen >= sect.size()) begin
        fail($sformatf("status 0x%016h beyond the last sector", wr_stat_data));
      end else begin
        if (wr_stat_data !== sect[stats_seen].status) begin
          fail($sformatf(
               "sector %0d status 0x%016h, expected 0x%016h",
               stats_seen,
               wr_stat_data,
               sect[stats_seen].status
               ));
        end
        if (beats_taken < beat_sector_start[stats_seen] + 512) begin
          fail($sformatf("sector %0d status before its 512 beats were taken", stats_seen));
        end
      end
      stats_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  function automatic longint random_lba();
    return {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
  endfunction

  task automatic normal_command(int count, int split_sector, int split_bytes);
    kind_t kinds[$];
    int none[$];
    for (int s = 0; s < count; s++) begin
      kinds.push_back(K_NORMAL);
      none.push_back(0);
    end
    add_command(count, random_lba(), split_sector, split_bytes, kinds, none, 1'b0);
  endtask

  task automatic build_basic();
    normal_command(2, 1, 256);
    normal_command(2, 0, 1874);
    normal_command(2, 1, 4352);
    normal_command(1, 0, rnd(256, 4352));
    normal_command(1, 0, 0);
  endtask

  task automatic build_errors();
    kind_t kinds[$];
    int frags[$];

    // illegal command, its split sector takes two gates
    kinds = '{K_ILLEGAL, K_ILLEGAL};
    frags = '{0, 0};
    add_command(2, random_lba(), 0, 300, kinds, frags, 1'b1);

    // abort: sector 0 written, split sector 1 loses its second part, sector 2 never starts
    kinds = '{K_NORMAL, K_ABORT2, K_ABORT};
    frags = '{0, 0, 0};
    add_command(3, random_lba(), 1, 1874, kinds, frags, 1'b0);

    // gate falls early in an unsplit sector and in the first part of a split one
    kinds = '{K_FAULT, K_NORMAL, K_FAULT};
    frags = '{0, 0, 0};
    add_command(3, random_lba(), 2, 256, kinds, frags, 1'b0);

    // data arrive too late for the serializer
    kinds = '{K_UNDER, K_NORMAL};
    frags = '{0, 0};
    add_command(2, random_lba(), 0, 0, kinds, frags, 1'b0);

    // two aborted sectors whose data are late keep the framer busy at a gate
    kinds = '{K_ABORT, K_ABORT};
    frags = '{0, 0};
    add_command(2, random_lba(), 0, 0, kinds, frags, 1'b0);
    sect[sect.size()-2].hold = 1'b1;
    kinds = '{K_LATE, K_NORMAL};
    add_command(2, random_lba(), 0, 0, kinds, frags, 1'b0);
  endtask

  // First beats at the latest lead and one cycle later, each with its
  // descriptor offered in the first and in the second cycle of the gate
  task automatic build_lead();
    kind_t kinds[$];
    int frags[$];
    int first;
    kinds = '{K_LEAD, K_LEAD_OUT, K_LEAD, K_LEAD_OUT, K_NORMAL};
    frags = '{0, 0, 0, 0, 0};
    first = sect.size();
    add_command(5, random_lba(), 0, 0, kinds, frags, 1'b0);
    sect[first+2].desc_wait = 1;
    sect[first+3].desc_wait = 1;
  endtask

  task automatic clear_run();
    sect.delete();
    frag.delete();
    exp_word.delete();
    beats.delete();
    beat_last.delete();
    beat_sector_start.delete();
    wd_queue.delete();
    wd_offer_at = 0;
    lead_sector = -1;
    lead_checked = 0;
    nrz_frag = -1;
    nrz_count = 0;
    nrz_full = 0;
    release_sector = -1;
    beats_taken = 0;
    stats_seen = 0;
    frags_done = 0;
  endtask

  task automatic run_all(int my_epoch);
    fork
      formatter(my_epoch);
      gater(my_epoch);
    join
  endtask

  task automatic wait_done();
    while (stats_seen < sect.size() && cycle < max_cycles) @(negedge clk);
    repeat (50) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles without the end of the test", cycle);
  end

  initial begin
    int reset_at;
    int reps;
    errors = 0;
    cycle = 0;
    epoch = 0;
    checked_words = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 30;

    rst_n <= 1'b0;
    model_open();
    clear_run();
    if (!$value$plusargs("reps=%d", reps)) reps = 1;
    for (int rep = 0; rep < reps; rep++) begin
      if (mode == "errors") build_errors();
      else if (mode == "lead") build_lead();
      else build_basic();
    end

    repeat (5) @(negedge clk);
    rst_n <= 1'b1;

    if (mode == "reset") begin
      // Reset in the middle of the second sector, then traffic from the first cycle after
      reset_at = rnd(6000, 9000);
      fork
        run_all(0);
        begin
          repeat (reset_at) @(negedge clk);
        end
      join_any
      epoch = 1;
      rst_n <= 1'b0;
      ctl_wr_gate <= 1'b0;
      s_wdata_tvalid <= 1'b0;
      repeat (3) @(negedge clk);
      kkp_model_free(mdl);
      model_open();
      clear_run();
      normal_command(1, 0, 0);
      normal_command(1, 0, 1874);
      // descriptor, gate and data are all offered in the first cycle after reset
      nrz_frag  = 0;
      nrz_count = 0;
      rst_n <= 1'b1;
      ctl_wr_gate <= 1'b1;
      cfg_pcomp <= {24'd0, 8'(sect[0].codes_word)};
      wd_queue.push_back(descriptor(0));
      fork
        formatter(1);
        begin
          while (nrz_count < frag[0].words) @(negedge clk);
          repeat (2) @(negedge clk);
          ctl_wr_gate <= 1'b0;
          @(negedge clk);
          nrz_frag = -1;
          frag.delete(0);
          exp_word.delete(0);
          // the second command's fragments use indices from 0 again
          for (int f = 0; f < frag.size(); f++) begin
            frag_t fr;
            fr = frag[f];
            nrz_frag = -1;
            repeat (rnd(4, 40)) @(negedge clk);
            cfg_pcomp <= {24'd0, 8'(sect[fr.sector].codes_word)};
            @(negedge clk);
            nrz_frag  = f;
            nrz_count = 0;
            ctl_wr_gate <= 1'b1;
            push_descriptor(f);
            while (nrz_count < fr.words) @(negedge clk);
            repeat (2) @(negedge clk);
            ctl_wr_gate <= 1'b0;
            if (nrz_count != fr.words) fail("NRZ word count after reset");
            @(negedge clk);
          end
          nrz_frag = -1;
        end
      join
      wait_done();
    end else begin
      run_all(0);
      wait_done();
    end

    if (stats_seen != sect.size()) begin
      fail($sformatf("%0d status words of %0d", stats_seen, sect.size()));
    end
    if (checked_words == 0) fail("no NRZ word was compared");
    if (mode == "lead" && lead_checked != 4 * reps) begin
      fail($sformatf("%0d lead sectors reached of %0d", lead_checked, 4 * reps));
    end
    $display("tb_kkp_wr: mode %s, %0d sectors, %0d NRZ words compared, %0d cycles", mode,
             sect.size(), checked_words, cycle);
    kkp_model_free(mdl);
    errors += int'(dut.u_kkp_wr_chk.chk_errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
