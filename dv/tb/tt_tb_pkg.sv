package tt_tb_pkg;

  import tt_model_pkg::*;

  typedef enum int {
    STROBE_ACCEPT,
    STROBE_REJECT,
    STROBE_SKIP,
    STROBE_NONE
  } tt_strobe_e;

  typedef enum int {
    FATE_WAIT_L1,
    FATE_WAIT_L2,
    FATE_REJECTED,
    FATE_LOST,
    FATE_READOUT
  } tt_fate_e;

  typedef struct {
    logic [31:0] data;
    logic parity;
    int gap;
    int event_index;
    int pin;  // sent exactly this many cycles after the pretrigger, 0 for no pin
  } tt_link_item_t;

  // Beat of an exchange lane, with its cycle or its offset from the pretrigger
  typedef struct {
    logic [31:0] data;
    logic half;
    logic parity;
    longint cycle;
  } tt_lane_beat_t;

  typedef struct {
    int unsigned addr;
    logic [31:0] data;
  } tt_apb_write_t;

  localparam int APB_REGISTER_WAITS = 1;  // wait states of a direct register access

  function automatic int unsigned name_hash(string name);
    int unsigned h = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ int'(name[i])) * 32'h0100_0193;
    return h;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + $urandom % (high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // EVENT RECORD
  class tt_tb_event;
    int index;
    int unsigned evnum;

    // plan
    tt_link_item_t plan[MAX_LINKS][$];
    bit force_pretrigger;  // ignore busy for this event
    tt_strobe_e l1_plan;
    tt_strobe_e l2_plan;
    int l1_delay;
    int l2_delay;
    int truth_tracks;

    // seen at the ports
    bit pretriggered;
    bit discarded;
    longint pre_cycle;
    logic busy_seen;  // busy_o in the pretrigger cycle
    bit expect_processed;
    bit expect_slotted;
    int timeout_value;
    int limit_value;
    logic [31:0] words[MAX_LINKS][$];
    logic parity[MAX_LINKS][$];
    bit closed[MAX_LINKS];
    bit timer_close[MAX_LINKS];
    longint close_cycle[MAX_LINKS];
    longint word_cycles[MAX_LINKS][$];
    tt_fate_e fate;
    longint l1_cycle;

    // exchange
    tt_lane_beat_t xplan[2][MAX_LAYERS][$];  // neighbour beats, offsets from the pretrigger
    bit xplanned[2];
    int neighbour_last[2];  // offset of the last link word of a neighbour, -1 when unknown
    bit xdelayed;  // a neighbour beat waited behind an earlier exchange event
    bit left_out[MAX_LINKS][int];
    bit [6:0] xstatus[2];
    longint ring_last;  // last link word of the event here or in a neighbour
    tt_lane_beat_t xsent[2][MAX_LAYERS][$];  // beats of the outputs, as the monitor paired them

    bit contrib_seen;
    logic [63:0] contrib;
    longint contrib_cycle;
    int latency;
    tt_event_result result;
    bit merger_done;
    logic [63:0] merger_records[$];
    bit daq_done;
    logic [63:0] daq_trailer;

    function new(int index, int unsigned evnum);
      this.index = index;
      this.evnum = evnum;
      l1_plan = STROBE_ACCEPT;
      l2_plan = STROBE_ACCEPT;
      l1_delay = 20;
      l2_delay = 20;
      fate = FATE_WAIT_L1;
      neighbour_last = '{-1, -1};
    endfunction

    function int planned_segments();
      int most = 0;
      foreach (plan[j]) begin
        int n = 0;
        foreach (plan[j][k]) if (!is_marker(plan[j][k].data)) n++;
        if (n > most) most = n;
      end
      return most;
    endfunction
  endclass

  // TEST KNOBS
  class tt_tb_knobs;
    int events = 20;
    int max_segments = 8;
    int min_segments = 0;
    int tracks_max = 2;
    int word_gap_percent = 20;
    int word_gap_max = 3;
    int pretrigger_gap_min = 4;
    int pretrigger_gap_max = 40;
    bit honour_busy = 1;
    int ignore_busy_percent = 0;
    int merger_ready_percent = 100;
    int daq_ready_percent = 100;
    int l1_accept_percent = 100;
    int l1_skip_percent = 0;
    int l2_accept_percent = 100;
    int l2_skip_percent = 0;
    int stray_percent = 0;
    int strobe_delay_min = 5;
    int strobe_delay_max = 60;
    int parity_error_percent = 0;
    int framing_error_percent = 0;
    int missing_marker_percent = 0;
    int stop_percent = 0;
    int babble_percent = 0;
    int rewrites = 0;
    int commit_on_pretrigger_percent = 30;
    bit saturate_pt = 0;
  endclass

  // STIMULUS GENERATOR
  class tt_tb_generator;
    int layers;
    int links;
    int segs_per_link;
    int lanes[$];
    int track_padrows[$];  // pad rows whose segments join channel 0 on every layer

    function new(int layers, int segs_per_link);
      this.layers = layers;
      this.links = 2 * layers;
      this.segs_per_link = segs_per_link;
      reference_layers(layers, lanes);
    endfunction

    // A physics-like configuration as APB writes (without COMMIT).
    function void make_config(ref tt_apb_write_t writes[$], input int cfg_id,
                              input int unsigned link_enable, input bit saturate_pt);
      tt_apb_write_t w;
      writes.delete();
      track_padrows.delete();
      add(writes, ADDR_CFG_ID, cfg_id);
      add(writes, ADDR_LINK_ENABLE, link_enable);
      for (int i = 0; i < layers; i++) begin
        int yc = int'(urange(0, 400)) - 200;
        int ac = int'(urange(0, 200)) - 100;
        add(writes, ADDR_PROJ + 4 * i, {4'd0, ac[11:0], 4'd0, yc[11:0]});
        add(writes, ADDR_WINDOW + 4 * i, {4'd0, 12'(urange(4, 24)), 4'd0, 12'(urange(2, 60))});
      end
      add_zsel(writes);
      for (int i = 0; i < layers; i++)
      for (int p = 0; p < PADROWS; p++)
      add(writes, ADDR_TILT + 64 * i + 4 * p, 32'(int'(urange(0, 40)) - 20) & 32'hFFFF);
      add_fit(writes, saturate_pt);
      add_conditions(writes);
    endfunction

    function void add(ref tt_apb_write_t writes[$], input int unsigned addr,
                      input logic [31:0] data);
      tt_apb_write_t w;
      w.addr = addr;
      w.data = data;
      writes.push_back(w);
    endfunction

    function void add_zsel(ref tt_apb_write_t writes[$]);
      logic [11:0] row[PADROWS];
      track_padrows.delete();
      for (int p = 0; p < PADROWS; p++) begin
        row[p] = '0;
        if (p < 8) begin
          row[p][3:0] = {1'b1, 3'(p % 2)};
          track_padrows.push_back(p);
        end
        if (p >= 4 && p < 12) row[p][7:4] = {1'b1, 3'(p % 3)};
        if (p >= 10) row[p][11:8] = {1'b1, 3'(p % 4)};
        if (p == 15) row[p] = '0;
      end
      for (int i = 0; i < layers; i++)
      for (int p = 0; p < PADROWS; p++) add(writes, ADDR_ZSEL + 64 * i + 4 * p, 32'(row[p]));
    endfunction

    // Saturating tables use a large intercept term and small slope terms, so t1 follows a.
    function void add_fit(ref tt_apb_write_t writes[$], input bit saturate_pt);
      int a_range = saturate_pt ? 16000 : 2000;
      int b_range = saturate_pt ? 100 : 4000;
      for (int m = 0; m < (1 << layers); m++) begin
        int k = saturate_pt ? 32767 : int'(urange(0, 30000)) - 15000;
        int c2 = int'(urange(0, 2 * b_range)) - b_range;
        int sign = chance(50) ? -1 : 1;
        if (popcount(m) < 4) continue;
        for (int j = 0; j < 8; j++) begin
          int spread = int'(urange(0, 2 * a_range)) - a_range;
          int a = saturate_pt ? sign * a_range : spread;
          int b = int'(urange(0, 2 * b_range)) - b_range;
          if (!m[j]) continue;
          add(writes, ADDR_FIT + 128 * m + 4 * j, 32'(a) & 32'hFFFF);
          add(writes, ADDR_FIT + 128 * m + 4 * (8 + j), 32'(b) & 32'hFFFF);
        end
        add(writes, ADDR_FIT + 128 * m + 4 * FIT_K, 32'(k) & 32'hFFFF);
        add(writes, ADDR_FIT + 128 * m + 4 * FIT_C2, 32'(c2) & 32'hFFFF);
      end
    endfunction

    function void add_conditions(ref tt_apb_write_t writes[$]);
      for (int k = 0; k < CONDITIONS; k++) begin
        logic [31:0] c = '0;
        c[31] = k < 6;
        c[30] = k == 4;
        c[29:28] = 2'(k % 4);
        c[15:8] = k == 3 ? 8'(urange(0, 120)) : 8'd0;
        c[7:0] = 8'(urange(0, 2));
        add(writes, ADDR_COND + 16 * k, c);
        add(writes, ADDR_COND + 16 * k + 4, k == 1 ? 32'hFFFF : 32'(urange(0, 20000)));
        add(writes, ADDR_COND + 16 * k + 8, 32'(urange(0, 4)));
      end
    endfunction

    // A segment word that is never a marker.
    function logic [31:0] random_segment();
      int y;
      do y = int'(urange(0, 8191)) - 4096; while (y == -4096);
      return make_segment(int'(urange(0, 255)), int'(urange(0, 15)), int'(urange(0, 127)) - 64, y);
    endfunction

    // One straight track: every layer gets a segment whose projection lands on yproj and alpha.
    function void add_track(tt_config cfg, ref logic [31:0] data[MAX_LINKS][$], input int crossed,
                            input int spread, input int half = -1, input int at = 9999);
      int yproj = at != 9999 ? at : int'(urange(0, 6000)) - 3000;
      int alpha = int'(urange(0, 60)) - 30;
      int padrow = track_padrows.size() > 0 ? track_padrows[urange(0, track_padrows.size()-1)] : 0;
      int first = int'(urange(0, layers - crossed));
      for (int i = first; i < first + crossed; i++) begin
        int best_defl = 0;
        int best_y = yproj;
        longint best_error = 1 << 20;
        for (int defl = alpha - 12; defl <= alpha + 12; defl++) begin
          longint y, a;
          if (defl < -64 || defl > 63) continue;
          y = longint'(yproj) - ((cfg.yproj_c(i) * defl + 32) >>> 6);
          if (y <= -4096 || y > 4095) continue;
          a = sat12(defl + ((cfg.alpha_c(i) * y + 2048) >>> 12));
          if (abs64(a - alpha) < best_error) begin
            best_error = abs64(a - alpha);
            best_defl = defl;
            best_y = int'(y);
          end
        end
        if (best_error > 4) continue;
        begin
          int link = 2 * i + (half < 0 ? int'(urange(0, 1)) : half);
          int y = best_y + (spread > 0 ? int'(urange(0, 2 * spread)) - spread : 0);
          if (y <= -4096 || y > 4095) y = best_y;
          if (data[link].size() < segs_per_link)
            data[link].push_back(make_segment(int'(urange(20, 200)), padrow, best_defl, y));
        end
      end
    endfunction

    // Fills one event plan: data words, markers and the corruptions the knobs ask for.
    function void make_event(tt_tb_event ev, tt_config cfg, tt_tb_knobs knobs);
      logic [31:0] data[MAX_LINKS][$];
      int tracks = int'(urange(0, knobs.tracks_max));
      int noise = int'(urange(knobs.min_segments, knobs.max_segments));
      for (int t = 0; t < tracks; t++) add_track(cfg, data, int'(urange(4, layers)), 0);
      ev.truth_tracks = tracks;
      for (int j = 0; j < links; j++) begin
        int n = int'(urange(knobs.min_segments, noise));
        while (data[j].size() < n) data[j].insert(urange(0, data[j].size()), random_segment());
      end
      plan_links(ev, data, knobs);
    endfunction

    function void plan_links(tt_tb_event ev, ref logic [31:0] data[MAX_LINKS][$],
                             input tt_tb_knobs knobs);
      for (int j = 0; j < links; j++) begin
        int count;
        bit marker = 1;
        int sent = data[j].size();
        ev.plan[j].delete();
        if (chance(knobs.stop_percent)) begin
          sent   = sent / 2;
          marker = 0;
        end else if (chance(knobs.missing_marker_percent)) marker = 0;
        for (int k = 0; k < sent; k++) begin
          tt_link_item_t it;
          it.data   = data[j][k];
          it.parity = ~^data[j][k];
          if (chance(knobs.parity_error_percent)) it.parity = ~it.parity;
          it.gap = chance(knobs.word_gap_percent) ? int'(urange(1, knobs.word_gap_max)) : 0;
          it.event_index = ev.index;
          ev.plan[j].push_back(it);
        end
        if (chance(knobs.babble_percent)) begin
          // Keeps the inactivity timer alive until the event limit closes the link.
          for (int k = 0; k < 3 * segs_per_link / 2; k++) begin
            tt_link_item_t it;
            it.data = random_segment();
            it.parity = ~^it.data;
            it.gap = 6;
            it.event_index = ev.index;
            ev.plan[j].push_back(it);
          end
          marker = 0;
        end
        if (marker) begin
          tt_link_item_t it;
          count = ev.plan[j].size();
          if (chance(knobs.framing_error_percent)) count = count + 1;
          it.data = make_marker(count);
          it.parity = ~^it.data;
          it.gap = chance(knobs.word_gap_percent) ? int'(urange(1, knobs.word_gap_max)) : 0;
          it.event_index = ev.index;
          ev.plan[j].push_back(it);
        end
      end
    endfunction
  endclass

  // CASE FILE READER
  class tt_tb_case_event;
    int unsigned evnum;
    logic [31:0] words[MAX_LINKS][$];
    logic parity[MAX_LINKS][$];
    string truth[$];
    string hits[$];
  endclass

  class tt_tb_case;
    int layers;
    int segs_per_link;
    int events;
    tt_apb_write_t writes[$];
    tt_tb_case_event items[$];

    function bit load(string path);
      int fd = $fopen(path, "r");
      string line;
      tt_tb_case_event current;
      if (fd == 0) begin
        $display("ERROR: cannot open case file %s", path);
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        string key;
        int unsigned a, b, c;
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "%s", key) != 1) continue;
        if (key == "build") begin
          void'($sscanf(line, "build %d %d %d", layers, segs_per_link, events));
        end else if (key == "apb") begin
          tt_apb_write_t w;
          void'($sscanf(line, "apb %h %h", a, b));
          w.addr = a;
          w.data = b;
          writes.push_back(w);
        end else if (key == "event") begin
          void'($sscanf(line, "event %d", a));
          current = new();
          current.evnum = a;
          items.push_back(current);
        end else if (key == "w") begin
          if ($sscanf(line, "w %d %h %d", a, b, c) != 3 || current == null || a >= MAX_LINKS) begin
            $display("ERROR: bad case line: %s", line);
            return 0;
          end
          current.words[a].push_back(b);
          current.parity[a].push_back(c[0]);
        end else if (key == "truth") begin
          if (current != null) current.truth.push_back(line);
        end else if (key == "hit") begin
          if (current != null) current.hits.push_back(line);
        end else if (key == "end") begin
          current = null;
        end else begin
          $display("ERROR: unknown case line: %s", line);
          return 0;
        end
      end
      $fclose(fd);
      return 1;
    endfunction
  endclass

  typedef struct {
    int event_index;
    tt_strobe_e kind;
    longint earliest;
  } tt_strobe_item_t;

  // COMMITTED CONFIGURATION
  class tt_tb_commit;
    tt_config cfg;
    longint done;
    longint settled;
    bit settled_known;
    bit scheduled;  // COMMIT_AT, in force from its ready pretrigger
    int request;  // index in the shadow lock models
  endclass

  // PRETRIGGER PINNED TO A COMMIT
  typedef struct {
    longint cycle;
    longint done;
    int old_id;
    int new_id;
  } tt_tb_pin;

  // APB TRANSFER
  typedef struct {
    bit write;
    int unsigned addr;
    logic [31:0] data;
  } tt_apb_item_t;

  // OUTPUT PACKET
  class tt_tb_packet;
    logic [63:0] beats[$];
    longint first_cycle;
    longint last_cycle;
    int ready_cycles;  // TREADY high, first beat to TLAST
  endclass

  // Compares a packet whose middle section (the track records) may come in any order.
  function automatic string compare_packet(
      const ref logic [63:0] got[$], const ref logic [63:0] prefix[$],
      input logic [63:0] records[$], const ref logic [63:0] suffix[$]);
    logic [63:0] got_records[$];
    int expected = prefix.size() + records.size() + suffix.size();
    if (got.size() != expected)
      return $sformatf("packet has %0d beats, expected %0d", got.size(), expected);
    foreach (prefix[n])
    if (got[n] !== prefix[n])
      return $sformatf("beat %0d is %016h, expected %016h", n, got[n], prefix[n]);
    for (int n = 0; n < records.size(); n++) got_records.push_back(got[prefix.size()+n]);
    got_records.sort();
    records.sort();
    for (int n = 1; n < got_records.size(); n++)
    if (got_records[n] === got_records[n-1])
      return $sformatf("track record %016h sent twice", got_records[n]);
    foreach (records[n])
    if (got_records[n] !== records[n])
      return $sformatf(
          "track records differ: got %016h where the model has %016h", got_records[n], records[n]
      );
    foreach (suffix[n])
    if (got[prefix.size()+records.size()+n] !== suffix[n])
      return $sformatf(
          "beat %0d is %016h, expected %016h",
          prefix.size() + records.size() + n,
          got[prefix.size()+records.size()+n],
          suffix[n]
      );
    return "";
  endfunction

endpackage
