module tb_ring;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
  import tt_track_xchg_model_pkg::*;
  import tt_tb_pkg::*;

  localparam int LAYERS = 4;
  localparam int SEGS_PER_LINK = 16;
  localparam int EVENTS = 4;
  localparam int LINKS = 2 * LAYERS;
  localparam int SECTORS = 3;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int LOCK_SLACK = 16;
  localparam int RING_BOUND = 192;
  localparam int SPACING = 400;
  localparam int L1_DELAY = 30;
  localparam int L2_DELAY = 30;  // after the L1 accept
  localparam int HOLD_MARKER = 140;  // link markers of the lock holder, after the pretrigger
  localparam int FILLER_GAP = 4;  // filler pretrigger after the holder's
  localparam int BAND_STEP = 100;  // y steps each band narrows by in the first commit
  localparam int TILT_STEP = 3;
  localparam int TILT_LAYER = 1;
  localparam int TRACK_LAYERS = 4;
  localparam int SHARED_MIN = 3;  // a found track holds a truth track with three of its hits
  localparam int FOREIGN_MAX = 1;
  localparam int MAX_ERRORS = 40;
  localparam int COMMIT_LEAD = 3;  // events pretriggered while the scheduled commit is written
  localparam int PRETRIGGER_GAP = 6;  // least cycles between pretriggers in flight
  localparam int PRETRIGGER_JITTER = 8;
  localparam int OUTER_HEADER_DELAY = 2;
  localparam int OUTER_BEAT_DELAY = 5;  // most cycles from a word of an outer neighbour to its beat
  localparam real EFFICIENCY_PT_MIN = 3.0;
  localparam int EFFICIENCY_LAYERS_MIN = 5;

  // DUT SIGNALS
  logic                   clk_i;
  logic                   rst_ni;
  logic [LINKS-1:0]       link_valid      [SECTORS];
  logic [LINKS-1:0][31:0] link_data       [SECTORS];
  logic [LINKS-1:0]       link_parity     [SECTORS];
  logic                   pretrigger;
  logic [     23:0]       pretrigger_evnum;
  logic                   l1a;
  logic                   l1r;
  logic [     23:0]       l1_evnum;
  logic                   l2a;
  logic                   l2r;
  logic [     23:0]       l2_evnum;
  logic                   busy            [SECTORS];
  logic                   contrib_valid   [SECTORS];
  logic [     63:0]       contrib_data    [SECTORS];
  logic                   merger_tvalid   [SECTORS];
  logic                   merger_tready;
  logic [     63:0]       merger_tdata    [SECTORS];
  logic                   merger_tlast    [SECTORS];
  logic                   daq_tvalid      [SECTORS];
  logic                   daq_tready;
  logic [     63:0]       daq_tdata       [SECTORS];
  logic                   daq_tlast       [SECTORS];
  logic                   psel            [SECTORS];
  logic                   penable         [SECTORS];
  logic                   pwrite          [SECTORS];
  logic [     15:0]       paddr           [SECTORS];
  logic [     31:0]       pwdata          [SECTORS];
  logic [     31:0]       prdata          [SECTORS];
  logic                   pready          [SECTORS];
  logic                   pslverr         [SECTORS];
  // Lanes by sector, [0] lower and [1] upper side
  logic [1:0][LAYERS-1:0]       xout_valid  [SECTORS];
  logic [1:0][LAYERS-1:0][31:0] xout_data   [SECTORS];
  logic [1:0][LAYERS-1:0]       xout_half   [SECTORS];
  logic [1:0][LAYERS-1:0]       xout_parity [SECTORS];
  logic [1:0][LAYERS-1:0]       xin_valid   [SECTORS];
  logic [1:0][LAYERS-1:0][31:0] xin_data    [SECTORS];
  logic [1:0][LAYERS-1:0]       xin_half    [SECTORS];
  logic [1:0][LAYERS-1:0]       xin_parity  [SECTORS];
  // Outer inputs, [0] the lower input of sector 0 and [1] the upper input of the last sector
  logic [LAYERS-1:0]            outer_valid [2];
  logic [LAYERS-1:0][31:0]      outer_data  [2];
  logic [LAYERS-1:0]            outer_half  [2];
  logic [LAYERS-1:0]            outer_parity[2];

  // RING
  for (genvar s = 0; s < SECTORS; s++) begin : sector
    if (s == 0) begin : lower_edge
      assign xin_valid[s][0]  = outer_valid[0];
      assign xin_data[s][0]   = outer_data[0];
      assign xin_half[s][0]   = outer_half[0];
      assign xin_parity[s][0] = outer_parity[0];
    end else begin : lower_neighbour
      assign xin_valid[s][0]  = xout_valid[s-1][1];
      assign xin_data[s][0]   = xout_data[s-1][1];
      assign xin_half[s][0]   = xout_half[s-1][1];
      assign xin_parity[s][0] = xout_parity[s-1][1];
    end
    if (s == SECTORS - 1) begin : upper_edge
      assign xin_valid[s][1]  = outer_valid[1];
      assign xin_data[s][1]   = outer_data[1];
      assign xin_half[s][1]   = outer_half[1];
      assign xin_parity[s][1] = outer_parity[1];
    end else begin : upper_neighbour
      assign xin_valid[s][1]  = xout_valid[s+1][0];
      assign xin_data[s][1]   = xout_data[s+1][0];
      assign xin_half[s][1]   = xout_half[s+1][0];
      assign xin_parity[s][1] = xout_parity[s+1][0];
    end

    tt_top #(
        .LAYERS(LAYERS),
        .SEGS_PER_LINK(SEGS_PER_LINK),
        .EVENTS(EVENTS)
    ) dut (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .link_valid_i(link_valid[s]),
        .link_data_i(link_data[s]),
        .link_parity_i(link_parity[s]),
        .xout_lo_valid_o(xout_valid[s][0]),
        .xout_lo_data_o(xout_data[s][0]),
        .xout_lo_half_o(xout_half[s][0]),
        .xout_lo_parity_o(xout_parity[s][0]),
        .xout_hi_valid_o(xout_valid[s][1]),
        .xout_hi_data_o(xout_data[s][1]),
        .xout_hi_half_o(xout_half[s][1]),
        .xout_hi_parity_o(xout_parity[s][1]),
        .xin_lo_valid_i(xin_valid[s][0]),
        .xin_lo_data_i(xin_data[s][0]),
        .xin_lo_half_i(xin_half[s][0]),
        .xin_lo_parity_i(xin_parity[s][0]),
        .xin_hi_valid_i(xin_valid[s][1]),
        .xin_hi_data_i(xin_data[s][1]),
        .xin_hi_half_i(xin_half[s][1]),
        .xin_hi_parity_i(xin_parity[s][1]),
        .pretrigger_i(pretrigger),
        .pretrigger_evnum_i(pretrigger_evnum),
        .l1a_i(l1a),
        .l1r_i(l1r),
        .l1_evnum_i(l1_evnum),
        .l2a_i(l2a),
        .l2r_i(l2r),
        .l2_evnum_i(l2_evnum),
        .busy_o(busy[s]),
        .contrib_valid_o(contrib_valid[s]),
        .contrib_data_o(contrib_data[s]),
        .merger_tvalid_o(merger_tvalid[s]),
        .merger_tready_i(merger_tready),
        .merger_tdata_o(merger_tdata[s]),
        .merger_tlast_o(merger_tlast[s]),
        .daq_tvalid_o(daq_tvalid[s]),
        .daq_tready_i(daq_tready),
        .daq_tdata_o(daq_tdata[s]),
        .daq_tlast_o(daq_tlast[s]),
        .psel_i(psel[s]),
        .penable_i(penable[s]),
        .pwrite_i(pwrite[s]),
        .paddr_i(paddr[s]),
        .pwdata_i(pwdata[s]),
        .pstrb_i(4'hF),
        .pprot_i(3'd0),
        .prdata_o(prdata[s]),
        .pready_o(pready[s]),
        .pslverr_o(pslverr[s])
    );
  end

  always #1 clk_i = ~clk_i;

  // CASE CONTENTS
  typedef struct {
    int link;
    longint offset;  // cycles after the pretrigger
    logic [31:0] data;
    logic parity;
  } ring_word_t;

  typedef struct {
    int tid;
    int sector;
    int link;
    int index;
  } ring_hit_t;

  class ring_event;
    int index;
    int case_index;  // -1 for a filler, which sends only markers
    int unsigned case_evnum;
    int unsigned evnum;
    longint pre_cycle;
    bit pretriggered;
    bit hold;  // markers at HOLD_MARKER
    ring_word_t words[SECTORS][$];
    int tids[$];
    real pts[$];
    int layers[$];  // layers with a hit in the three sectors
    ring_hit_t hits[$];

    // Outer neighbours, [0] below sector 0 and [1] above the last sector
    bit outer_case;
    ring_word_t outer_words[2][$];
    tt_xchg_output outer_out[2];
    longint outer_closed[2];
  endclass

  // BLOCK STATE
  class ring_block_event;
    tt_tb_event port;  // words as the links attributed them, and the contribution word
    tt_xchg_config cfg;
    tt_xchg_output out[2];
    tt_xchg_result result;
    tt_xchg_import_t received[2][MAX_LAYERS][$];
    bit expect_processed;
    bit merger_checked;
    bit merger_ok;  // the packet matched the model
    longint last_input;
  endclass

  string seed_name;
  string case_path;
  bit verbose;
  int errors;
  longint cycle;
  bit in_reset;

  tt_apb_write_t common_writes[$];
  tt_apb_write_t sector_writes[SECTORS][$];
  ring_event case_events[$];
  ring_event events[$];
  ring_block_event blocks[SECTORS][$];

  // link side
  tt_lane_beat_t link_queue[SECTORS][MAX_LINKS][$];
  longint link_last_planned[SECTORS][MAX_LINKS];
  int open_events[SECTORS][MAX_LINKS][$];
  longint became[SECTORS][MAX_LINKS];
  longint last_word[SECTORS][MAX_LINKS];
  int busy_low_run[SECTORS];

  // trigger side
  int l1_queue[$];
  longint l1_due[$];
  int l2_queue[$];
  longint l2_due[$];

  // outer neighbour models
  tt_xchg_config outer_cfg;
  tt_lane_beat_t outer_queue[2][MAX_LAYERS][$];
  longint outer_last_planned[2][MAX_LAYERS];
  bit neighbours;  // the case holds both outer neighbours
  tt_apb_write_t neighbour_writes[2][$];
  tt_xchg_config neighbour_cfg[2][2];  // by side, before and after the scheduled commit
  longint outer_marker_planned[2][MAX_LAYERS][int];
  bit outer_data_planned[2][MAX_LAYERS][int];
  int outer_beats;

  // collector policy of the models
  int collector;
  bit count_seen;
  longint need_limit[MAX_LAYERS];

  // models
  tt_track_xchg_model models[SECTORS];
  tt_xchg_config shadow[SECTORS];
  tt_xchg_config request_cfg[SECTORS][$];  // settings of each commit request, in lock model order
  tt_shadow_lock lock_early[SECTORS];
  tt_shadow_lock lock_late[SECTORS];
  int lock_open[SECTORS][$];

  // exchange lanes
  tt_xchg_lane xlanes[SECTORS][2][MAX_LAYERS];
  tt_lane_beat_t xin_seen[SECTORS][2][MAX_LAYERS][$];
  longint xin_stepped[SECTORS];
  tt_lane_beat_t xout_seen[SECTORS][2][MAX_LAYERS][$];
  tt_xchg_beat_t xout_expected[SECTORS][2][MAX_LAYERS][$];
  int xout_expected_event[SECTORS][2][MAX_LAYERS][$];
  longint xout_marker_cycle[SECTORS][2][MAX_LAYERS][int];
  int xout_extra[SECTORS][2][MAX_LAYERS];
  longint xout_header_cycle[SECTORS][2][MAX_LAYERS];
  longint xout_previous_marker[SECTORS][2][MAX_LAYERS];
  int unsigned xsend_counts[SECTORS][2][3];
  int xout_compared;
  int xout_queued;  // headers that found an earlier exchange event queued on their lane

  // outputs
  int contrib_next[SECTORS];
  tt_tb_packet merger_current[SECTORS];
  tt_tb_packet merger_packets[SECTORS][$];
  int merger_next[SECTORS];
  tt_tb_packet daq_current[SECTORS];
  tt_tb_packet daq_packets[SECTORS][$];
  int daq_next[SECTORS];
  int count_expected[SECTORS][EXCHANGE_EVENT_COUNTERS];
  int unsigned link_counts[SECTORS][MAX_LINKS][LINK_COUNTERS];
  int xchg_error_open;
  int records_checked;

  // APB
  tt_apb_write_t queued_writes[SECTORS][$];
  int apb_seen[SECTORS];
  logic [31:0] apb_rdata[SECTORS];
  bit apb_slverr[SECTORS];
  longint apb_cycle[SECTORS];

  // schedule
  int unsigned commit_lander[$];  // event numbers named by COMMIT_AT
  int landing[3];  // events of the on-time commit, the filler and the late commit
  int landing_id[3];
  int late_expected[SECTORS];
  bit in_flight;  // pretriggers as soon as every block allows, with the commit of the case
  tt_apb_write_t commit_writes[$];
  int commit_event;  // case event at which the commit of the case lands, -1 for none
  bit commit_written;
  int commit_index;
  int overlapped;  // events pretriggered before the previous one's last contribution word

  // REPORTING
  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    $fflush();
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic string event_name(int s, int e);
    return $sformatf("sector %0d event %0d (%0d)", s, events[e].evnum, e);
  endfunction

  function automatic tt_xchg_config config_copy(tt_xchg_config from);
    tt_xchg_config c = new(LAYERS);
    c.regs = from.regs;
    c.set_collector(from.collector);
    c.need_limit = from.need_limit;
    c.count_seen = from.count_seen;
    return c;
  endfunction

  // Collector and ownership rule that the models apply (+collector, +need, +count_seen)
  function automatic tt_xchg_config policy_config();
    tt_xchg_config c = new(LAYERS);
    c.set_collector(collector);
    foreach (need_limit[i]) c.need_limit[i] = need_limit[i];
    c.count_seen = count_seen;
    return c;
  endfunction

  function automatic void read_policy();
    string name;
    string text;
    string rule;
    bit given;
    collector = COLLECT_ARRIVAL;
    if ($value$plusargs("collector=%s", name))
      case (name)
        "arrival": collector = COLLECT_ARRIVAL;
        "all": collector = COLLECT_ALL;
        "nearest": collector = COLLECT_NEAREST;
        "cut": collector = COLLECT_CUT;
        default: $fatal(1, "unknown collector %s", name);
      endcase
    count_seen = $test$plusargs("count_seen");
    foreach (need_limit[i]) need_limit[i] = 64'd1 << 14;
    given = $value$plusargs("need=%s", text);
    if (given && text != "none") begin
      int layer = 0;
      int start = 0;
      for (int n = 0; n <= text.len(); n++) begin
        if (n < text.len() && text[n] != ",") continue;
        if (layer >= LAYERS || n == start) $fatal(1, "+need=%s does not give one value per layer", text);
        need_limit[layer] = text.substr(start, n - 1).atoi();
        layer++;
        start = n + 1;
      end
      if (layer != LAYERS) $fatal(1, "+need=%s gives %0d values for %0d layers", text, layer, LAYERS);
    end else if (!given && collector == COLLECT_CUT)
      $fatal(1, "the cut collector needs +need=<|y| per layer> or +need=none");
    if (name.len() == 0) name = "arrival";
    rule = "of the specification";
    if (count_seen) rule = "by the hits the neighbour sees";
    $display("collector %s of the models, EDGE_SEGS %0d, ownership %s", name,
             collector == COLLECT_ALL ? UNBOUNDED_EDGE : edge_segs(LAYERS), rule);
  endfunction

  // CASE READER
  function automatic bit load(string path);
    int fd = $fopen(path, "r");
    string line;
    int sector = -1;
    int outer = -1;
    int config_sector = -1;
    int neighbour = -1;
    bit in_commit = 0;
    bit in_lane = 0;
    ring_event item;
    if (fd == 0) begin
      $display("ERROR: cannot open case file %s", path);
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      string key;
      int a, b, c, d;
      longint at;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "lane") in_lane = 1;
      if (in_lane) begin
        if (key == "endlane") in_lane = 0;
        continue;
      end
      case (key)
        "build": begin
          void'($sscanf(line, "build %d %d %d", a, b, c));
          if (a != LAYERS || b != SEGS_PER_LINK || c != EVENTS) begin
            $display("ERROR: the case is for build %0d %0d %0d", a, b, c);
            return 0;
          end
        end
        "sectors": begin
          void'($sscanf(line, "sectors %d", a));
          if (a != SECTORS) begin
            $display("ERROR: the case has %0d sectors", a);
            return 0;
          end
        end
        "config": begin
          void'($sscanf(line, "config %d", config_sector));
          neighbour = -1;
        end
        "neighbour": begin
          void'($sscanf(line, "neighbour %d", neighbour));
          neighbours = 1;
        end
        "commit": begin
          void'($sscanf(line, "commit %d", commit_event));
          in_commit = 1;
        end
        "apb": begin
          tt_apb_write_t w;
          void'($sscanf(line, "apb %h %h", a, b));
          w.addr = a;
          w.data = b;
          if (in_commit) commit_writes.push_back(w);
          else if (neighbour >= 0) neighbour_writes[neighbour].push_back(w);
          else if (config_sector < 0) common_writes.push_back(w);
          else sector_writes[config_sector].push_back(w);
        end
        "event": begin
          item = new();
          void'($sscanf(line, "event %d %d", item.case_evnum, at));
          item.case_index = case_events.size();
          item.pre_cycle = at;
          case_events.push_back(item);
          in_commit = 0;
        end
        "sector": begin
          void'($sscanf(line, "sector %d", sector));
          outer = -1;
        end
        "outer": begin
          void'($sscanf(line, "outer %d", outer));
          item.outer_case = 1;
        end
        "w": begin
          ring_word_t word;
          void'($sscanf(line, "w %d %h %d %d", word.link, word.data, a, at));
          word.parity = a[0];
          word.offset = at - item.pre_cycle;
          if (outer >= 0) item.outer_words[outer].push_back(word);
          else item.words[sector].push_back(word);
        end
        "truth": begin
          string charge;
          string phi;
          real pt;
          void'($sscanf(line, "truth %d %s %f %s %d", a, charge, pt, phi, b));
          item.tids.push_back(a);
          item.pts.push_back(pt);
          item.layers.push_back(b);
        end
        "hit": begin
          ring_hit_t hit;
          void'($sscanf(line, "hit %d %d %d %d", hit.tid, hit.sector, hit.link, hit.index));
          item.hits.push_back(hit);
        end
        "x", "cut", "import", "close", "status", "counters": ;
        "end": outer = -1;
        default: begin
          $display("ERROR: unknown case line: %s", line);
          return 0;
        end
      endcase
    end
    $fclose(fd);
    return case_events.size() > 0;
  endfunction

  // SCHEDULE OF THE RUN
  // Event numbers count up from the case's first one, with a filler event after the lock holder.
  function automatic ring_event add_event(ring_event from);
    ring_event ev = from;
    if (ev == null) begin
      ev = new();
      ev.case_index = -1;
    end
    ev.index = events.size();
    ev.evnum = (case_events[0].case_evnum + events.size()) & 24'hFF_FFFF;
    events.push_back(ev);
    for (int s = 0; s < SECTORS; s++) begin
      ring_block_event b = new();
      b.port = new(ev.index, ev.evnum);
      for (int j = 0; j < MAX_LINKS; j++) begin
        b.port.closed[j] = 0;
        b.port.timer_close[j] = 0;
      end
      blocks[s].push_back(b);
    end
    return ev;
  endfunction

  // LOCK MODELS
  // Events end at the ports when their contribution word has left and every link has closed them
  function automatic void update_lock_releases(int s);
    int still_open[$];
    foreach (lock_open[s][n]) begin
      tt_tb_event ev = blocks[s][lock_open[s][n]].port;
      longint last = ev.contrib_cycle;
      bit done = ev.contrib_seen;
      for (int j = 0; j < LINKS && done; j++) begin
        if (!ev.closed[j]) done = 0;
        else if (ev.close_cycle[j] > last) last = ev.close_cycle[j];
      end
      if (done) begin
        lock_early[s].release_event(lock_open[s][n], last);
        lock_late[s].release_event(lock_open[s][n], last);
      end else still_open.push_back(lock_open[s][n]);
    end
    lock_open[s] = still_open;
  endfunction

  // Settings of the latest swap at or before the pretrigger, which the event takes
  function automatic int bank_request(tt_shadow_lock lock, longint pre_cycle);
    int found = -1;
    lock.schedule(cycle);
    foreach (lock.requests[k])
    if (!lock.cancelled[k] && lock.swap_at[k] < LOCK_NEVER && lock.swap_at[k] <= pre_cycle) found = k;
    return found;
  endfunction

  function automatic tt_xchg_config event_config(int s, int e);
    int early;
    int late;
    update_lock_releases(s);
    early = bank_request(lock_early[s], events[e].pre_cycle);
    late  = bank_request(lock_late[s], events[e].pre_cycle);
    if (early != late)
      fail($sformatf("%s: the lock bounds leave the bank open (request %0d or %0d)", event_name(s, e),
                     early, late));
    if (early < 0) begin
      fail($sformatf("%s: pretriggered before the first commit", event_name(s, e)));
      return shadow[s];
    end
    return request_cfg[s][early];
  endfunction

  // LINK ATTRIBUTION
  function automatic void close_link(int s, int j, longint at, bit by_timer);
    tt_tb_event ev = blocks[s][open_events[s][j][0]].port;
    ev.closed[j] = 1;
    ev.close_cycle[j] = at;
    ev.timer_close[j] = by_timer;
    if (by_timer) link_counts[s][j][5]++;
    void'(open_events[s][j].pop_front());
    became[s][j] = cycle;
    last_word[s][j] = cycle;
  endfunction

  function automatic longint link_expiry(int s, int j);
    tt_tb_event ev;
    longint e = NEVER;
    if (open_events[s][j].size() == 0) return NEVER;
    ev = blocks[s][open_events[s][j][0]].port;
    if (ev.timeout_value != 0)
      e = (became[s][j] > last_word[s][j] ? became[s][j] : last_word[s][j]) + ev.timeout_value;
    if (ev.limit_value != 0 && became[s][j] + ev.limit_value < e) e = became[s][j] + ev.limit_value;
    return e;
  endfunction

  // LANE MONITORS
  function automatic string side_name(int side);
    return side == SIDE_LOWER ? "lower" : "upper";
  endfunction

  // Each earlier exchange event still queued on the lane at the pretrigger may add two cycles, and
  // one earlier processed event with the output enabled its data beats as well.
  function automatic int queued_ahead(int s, int side, int layer, int e);
    int extra = 0;
    bit data_ahead = 0;
    foreach (xout_marker_cycle[s][side][layer][k])
    if (k < e && xout_marker_cycle[s][side][layer][k] >= events[e].pre_cycle) begin
      extra += 2;
      if (blocks[s][k].out[side] != null && blocks[s][k].out[side].sent > 0) data_ahead = 1;
    end
    return extra + (data_ahead ? edge_segs(LAYERS) : 0);
  endfunction

  function automatic void compare_xout(int s);
    for (int side = 0; side < 2; side++)
    for (int i = 0; i < LAYERS; i++)
    while (xout_seen[s][side][i].size() > 0 && xout_expected[s][side][i].size() > 0) begin
      tt_lane_beat_t seen = xout_seen[s][side][i].pop_front();
      tt_xchg_beat_t want = xout_expected[s][side][i].pop_front();
      int e = xout_expected_event[s][side][i].pop_front();
      string kind = want.link >= 0 ? "data beat" : want.data[31] ? "marker" : "header";
      string where = $sformatf("%s: %s output lane %0d, %s", event_name(s, e), side_name(side), i,
                               kind);
      longint bound;
      if (want.link < 0 && !want.data[31]) begin
        xout_extra[s][side][i] = queued_ahead(s, side, i, e);
        xout_queued += int'(xout_extra[s][side][i] > 0);
      end
      bound = want.latest + xout_extra[s][side][i];
      // A header can follow the marker of an event still open on the lane, and a marker without
      // data follows its header
      if (want.link < 0 && !want.data[31] && xout_previous_marker[s][side][i] + 3 > bound)
        bound = xout_previous_marker[s][side][i] + 3;
      if (want.link < 0 && want.data[31] && want.data[7:0] == 0 &&
          xout_header_cycle[s][side][i] + 2 > bound)
        bound = xout_header_cycle[s][side][i] + 2;
      if ({seen.data, seen.half, seen.parity} !== {want.data, want.half, want.parity})
        fail($sformatf(
             "%s: word %08h half %0d parity %0d in cycle %0d, expected %08h half %0d parity %0d",
             where,
             seen.data,
             seen.half,
             seen.parity,
             seen.cycle,
             want.data,
             want.half,
             want.parity
             ));
      if (seen.cycle > bound)
        fail($sformatf("%s: sent in cycle %0d, bound %0d", where, seen.cycle, bound));
      if (want.link >= 0 && seen.cycle <= blocks[s][e].port.word_cycles[want.link][want.index])
        fail($sformatf("%s: sent in cycle %0d, before its word left link %0d", where, seen.cycle,
                       want.link));
      xout_compared++;
      if (want.link < 0 && !want.data[31]) xout_header_cycle[s][side][i] = seen.cycle;
      if (want.link < 0 && want.data[31]) begin
        xout_marker_cycle[s][side][i][e] = seen.cycle;
        xout_previous_marker[s][side][i] = seen.cycle;
      end
    end
  endfunction

  // Steps the receiver lanes of one block up to limit, or until every awaited event has closed
  function automatic void step_lanes(int s, longint limit, bit until_closed);
    while (xin_stepped[s] < limit) begin
      if (until_closed) begin
        bit open = 0;
        for (int side = 0; side < 2; side++)
        for (int i = 0; i < LAYERS; i++)
        if (xlanes[s][side][i].awaiting || xlanes[s][side][i].upcoming.size() > 0) open = 1;
        if (!open) break;
      end
      xin_stepped[s]++;
      for (int side = 0; side < 2; side++)
      for (int i = 0; i < LAYERS; i++) begin
        tt_xchg_beat_t beat;
        bit valid = xin_seen[s][side][i].size() > 0 &&
            xin_seen[s][side][i][0].cycle == xin_stepped[s];
        beat.link = -1;
        beat.index = -1;
        beat.latest = xin_stepped[s];
        beat.data = '0;
        beat.half = 0;
        beat.parity = 0;
        if (valid) begin
          tt_lane_beat_t seen = xin_seen[s][side][i].pop_front();
          beat.data = seen.data;
          beat.half = seen.half;
          beat.parity = seen.parity;
        end
        xlanes[s][side][i].step(xin_stepped[s], valid, beat);
      end
    end
  endfunction

  // CONTRIBUTION CHECK
  // The beats both outputs must send, the words they leave out of tracking here, the closes of the
  // receiver lanes, and the event through the tracking model.
  function automatic void block_result(int s, int e, logic [63:0] word);
    ring_block_event b = blocks[s][e];
    tt_tb_event ev = b.port;
    tt_xchg_config cfg = b.cfg;
    bit processed = !word[53];
    tt_xchg_port_t port[$];
    tt_xchg_event xev = new();
    tt_event_input input_data = new();
    longint closed = ev.pre_cycle;
    longint last_input = 0;

    for (int j = 0; j < LINKS; j++) begin
      foreach (ev.words[j][n]) port.push_back('{j, ev.word_cycles[j][n], ev.words[j][n], ev.parity[j][n]});
      if (cfg.link_enabled(j) && ev.closed[j]) begin
        if (ev.close_cycle[j] + ev.timer_close[j] > closed)
          closed = ev.close_cycle[j] + longint'(ev.timer_close[j]);
        if (ev.close_cycle[j] > last_input) last_input = ev.close_cycle[j];
      end else if (cfg.link_enabled(j))
        fail($sformatf("%s: contribution before link %0d closed the event", event_name(s, e), j));
    end

    // Outputs
    for (int side = 0; side < 2; side++) begin
      b.out[side] = send(cfg, SEGS_PER_LINK, side, ev.evnum, processed, ev.pre_cycle, closed, port);
      for (int i = 0; i < LAYERS; i++)
      foreach (b.out[side].lanes[i][k]) begin
        xout_expected[s][side][i].push_back(b.out[side].lanes[i][k]);
        xout_expected_event[s][side][i].push_back(e);
      end
      xsend_counts[s][side][0] += b.out[side].sent;
      xsend_counts[s][side][1] += b.out[side].left_truncated;
      xsend_counts[s][side][2] += b.out[side].left_deadline;
      xev.out[side] = b.out[side];
    end

    // Inputs
    if (processed) begin
      for (int side = 0; side < 2; side++)
      if (cfg.input_enabled(side))
        for (int i = 0; i < LAYERS; i++) begin
          xlanes[s][side][i].cfg = cfg;
          xlanes[s][side][i].await_event(ev.evnum, ev.pre_cycle, EVENTS, cfg.cfg_id());
        end
      step_lanes(s, cycle, 1);
    end
    for (int side = 0; side < 2; side++) begin
      if (!processed || !cfg.input_enabled(side)) continue;
      for (int i = 0; i < LAYERS; i++) begin
        tt_xchg_lane lane = xlanes[s][side][i];
        tt_xchg_closed_t last;
        if (lane.awaiting || lane.upcoming.size() > 0 || lane.closed.size() == 0) begin
          fail($sformatf("%s: contribution before %s input lane %0d closed the event",
                         event_name(s, e), side_name(side), i));
          lane.upcoming.delete();
          lane.awaiting = 0;
          continue;
        end
        last = lane.closed[lane.closed.size()-1];
        xev.closes[side].push_back(last);
        if (last.cycle > last_input) last_input = last.cycle;
        foreach (lane.imports[n])
        if (lane.imports[n].evnum == ev.evnum) xev.imports[side][i].push_back(lane.imports[n]);
      end
    end
    b.last_input = last_input;
    b.received = xev.imports;

    // Tracking model
    input_data.evnum = ev.evnum;
    input_data.cfg = cfg;
    input_data.processed = processed;
    input_data.slotted = !word[52];
    for (int j = 0; j < LINKS; j++) begin
      input_data.words[j] = ev.words[j];
      input_data.parity[j] = ev.parity[j];
      input_data.timer_close[j] = ev.timer_close[j];
    end
    begin
      int written = lock_late[s].write_flag(ev.pre_cycle, ev.evnum, cycle);
      bit surely = lock_early[s].late_window(ev.pre_cycle) || written == 1;
      bit maybe = lock_late[s].late_window(ev.pre_cycle) || written == 2;
      input_data.late_commit = surely;
      if (processed && maybe != surely) begin
        fail($sformatf("%s: the lock bounds leave the late-commit flag open", event_name(s, e)));
        xchg_error_open++;
      end
    end
    b.result = models[s].run_exchange(input_data, xev);
  endfunction

  function automatic void check_contribution(int s, logic [63:0] word);
    int e = contrib_next[s];
    ring_block_event b;
    tt_tb_event ev;
    logic [63:0] mask = ~(64'd1 << 49);
    int latency;
    if (e >= events.size() || !events[e].pretriggered) begin
      fail($sformatf("sector %0d: contribution %016h without an open event", s, word));
      return;
    end
    contrib_next[s]++;
    b  = blocks[s][e];
    ev = b.port;
    if (word[23:0] != ev.evnum[23:0])
      fail($sformatf("%s: contribution out of order, evnum %0d", event_name(s, e), word[23:0]));
    ev.contrib_seen = 1;
    ev.contrib = word;
    ev.contrib_cycle = cycle;
    if (verbose) $display("[%0d] sector %0d contribution %016h", cycle, s, word);

    b.cfg = event_config(s, e);
    if (b.expect_processed == word[53])
      fail($sformatf("%s: not_processed %0d, expected %0d", event_name(s, e), word[53],
                     !b.expect_processed));
    if (word[52]) fail($sformatf("%s: no buffer slot", event_name(s, e)));
    block_result(s, e, word);

    if ((word & mask) !== (b.result.contrib & mask))
      fail($sformatf("%s: contribution %016h, model %016h (late bit ignored)", event_name(s, e), word,
                     b.result.contrib));
    latency = int'(cycle - b.last_input);
    if (word[49] != (latency > int'(b.cfg.budget())))
      fail($sformatf("%s: late flag %0d with latency %0d and budget %0d", event_name(s, e), word[49],
                     latency, b.cfg.budget()));

    count_expected[s][1] += int'(word[53]);
    count_expected[s][2] += int'(word[52]);
    count_expected[s][7] += int'(word[49]);
    count_expected[s][8] += int'(word[48]);
    count_expected[s][12] += b.result.ceded;
    count_expected[s][14] += int'(word[CONTRIB_XCHG_ERROR]);
  endfunction

  // DAQ CHECK
  // Every event is accepted at both levels, so each one is read out in event order
  function automatic void check_daq(int s);
    while (daq_packets[s].size() > 0 && daq_next[s] < events.size() &&
           blocks[s][daq_next[s]].result != null) begin
      tt_tb_packet packet = daq_packets[s].pop_front();
      ring_block_event b = blocks[s][daq_next[s]];
      logic [63:0] suffix[$] = '{b.result.daq_trailer};
      string problem = compare_packet(packet.beats, b.result.daq_prefix, b.result.records, suffix);
      if (problem != "") fail($sformatf("%s: DAQ packet: %s", event_name(s, daq_next[s]), problem));
      daq_next[s]++;
      count_expected[s][10]++;
    end
  endfunction

  // MERGER CHECK
  function automatic void check_merger(int s);
    while (merger_packets[s].size() > 0 && merger_next[s] < events.size() &&
           blocks[s][merger_next[s]].result != null) begin
      tt_tb_packet packet = merger_packets[s].pop_front();
      ring_block_event b = blocks[s][merger_next[s]];
      logic [63:0] prefix[$] = '{b.result.merger_header};
      logic [63:0] suffix[$] = '{b.port.contrib, b.result.merger_summary};
      string problem = compare_packet(packet.beats, prefix, b.result.records, suffix);
      if (problem != "") fail($sformatf("%s: merger packet: %s", event_name(s, merger_next[s]), problem));
      else b.merger_ok = 1;
      b.merger_checked = 1;
      records_checked += b.result.records.size();
      merger_next[s]++;
    end
  endfunction

  // MONITOR
  always @(posedge clk_i) begin
    cycle++;
    if (!in_reset) for (int s = 0; s < SECTORS; s++) monitor_block(s);
  end

  function automatic void monitor_block(int s);
    busy_low_run[s] = busy[s] ? 0 : busy_low_run[s] + 1;

    // pretrigger first, then APB
    if (pretrigger) begin
      int e = -1;
      foreach (events[n]) if (events[n].evnum == int'(pretrigger_evnum) && events[n].pretriggered) e = n;
      if (e < 0) fail($sformatf("sector %0d: pretrigger %0d of no event", s, pretrigger_evnum));
      else begin
        tt_tb_event ev = blocks[s][e].port;
        ev.pre_cycle = cycle;
        blocks[s][e].expect_processed = busy_low_run[s] >= 3;
        ev.timeout_value = int'(shadow[s].timeout());
        ev.limit_value = int'(shadow[s].event_limit());
        for (int j = 0; j < LINKS; j++) begin
          open_events[s][j].push_back(e);
          if (open_events[s][j].size() == 1) begin
            became[s][j] = cycle;
            last_word[s][j] = cycle;
          end
        end
        lock_early[s].add_pretrigger(cycle, pretrigger_evnum);
        lock_late[s].add_pretrigger(cycle, pretrigger_evnum);
        lock_open[s].push_back(lock_early[s].add_event(cycle + 1));
        void'(lock_late[s].add_event(cycle + 1));
        count_expected[s][0]++;
      end
    end
    monitor_apb(s);

    // links
    for (int j = 0; j < LINKS; j++) begin
      if (link_valid[s][j]) begin
        bit marker = is_marker(link_data[s][j]);
        if (!marker) link_counts[s][j][0]++;
        if (!odd_parity(link_data[s][j], link_parity[s][j])) link_counts[s][j][1]++;
        if (open_events[s][j].size() == 0) fail($sformatf("sector %0d: stray word on link %0d", s, j));
        else begin
          tt_tb_event ev = blocks[s][open_events[s][j][0]].port;
          ev.words[j].push_back(link_data[s][j]);
          ev.parity[j].push_back(link_parity[s][j]);
          ev.word_cycles[j].push_back(cycle);
          last_word[s][j] = cycle;
          if (marker) close_link(s, j, cycle, 0);
        end
      end
      while (open_events[s][j].size() > 0 && link_expiry(s, j) <= cycle)
      close_link(s, j, link_expiry(s, j), 1);
    end

    // lanes
    if (xin_stepped[s] < 0) xin_stepped[s] = cycle - 1;
    for (int side = 0; side < 2; side++)
    for (int i = 0; i < LAYERS; i++) begin
      if (xin_valid[s][side][i])
        xin_seen[s][side][i].push_back(
            '{xin_data[s][side][i], xin_half[s][side][i], xin_parity[s][side][i], cycle});
      if (xout_valid[s][side][i])
        xout_seen[s][side][i].push_back(
            '{xout_data[s][side][i], xout_half[s][side][i], xout_parity[s][side][i], cycle});
    end
    compare_xout(s);

    // outputs
    if (contrib_valid[s]) check_contribution(s, contrib_data[s]);
    if (daq_tvalid[s] && daq_tready) begin
      if (daq_current[s] == null) daq_current[s] = new();
      daq_current[s].beats.push_back(daq_tdata[s]);
      if (daq_tlast[s]) begin
        daq_packets[s].push_back(daq_current[s]);
        daq_current[s] = null;
      end
    end
    check_daq(s);
    if (merger_tvalid[s] && merger_tready) begin
      if (merger_current[s] == null) begin
        merger_current[s] = new();
        merger_current[s].first_cycle = cycle;
      end
      merger_current[s].beats.push_back(merger_tdata[s]);
      if (merger_tlast[s]) begin
        merger_current[s].last_cycle = cycle;
        merger_packets[s].push_back(merger_current[s]);
        merger_current[s] = null;
      end
    end
    check_merger(s);
  endfunction

  // APB MONITOR
  // Banked writes land in the shadow image, and commit requests enter the lock models.
  function automatic void monitor_apb(int s);
    if (!(psel[s] && penable[s] && pready[s])) return;
    apb_rdata[s] = prdata[s];
    apb_slverr[s] = pslverr[s];
    apb_cycle[s] = cycle;
    apb_seen[s]++;
    if (!pwrite[s] || pslverr[s]) return;
    if (access_held(paddr[s], 1, 1)) shadow[s].write(paddr[s], pwdata[s]);
    else if ((paddr[s] == ADDR_COMMIT && pwdata[s][0]) || paddr[s] == ADDR_COMMIT_AT) begin
      if (paddr[s] == ADDR_COMMIT) begin
        lock_early[s].add_commit(cycle);
        lock_late[s].add_commit(cycle);
      end else begin
        lock_early[s].add_scheduled(cycle, pwdata[s][23:0]);
        lock_late[s].add_scheduled(cycle, pwdata[s][23:0]);
      end
      request_cfg[s].push_back(config_copy(shadow[s]));
    end
  endfunction

  // DRIVERS
  always @(negedge clk_i) begin
    drive_links();
    drive_strobes();
  end

  function automatic void drive_links();
    for (int s = 0; s < SECTORS; s++)
    for (int j = 0; j < LINKS; j++) begin
      link_valid[s][j]  = 1'b0;
      link_data[s][j]   = $urandom;
      link_parity[s][j] = 1'($urandom);
      if (in_reset || link_queue[s][j].size() == 0 || link_queue[s][j][0].cycle > cycle + 1) continue;
      begin
        tt_lane_beat_t item = link_queue[s][j].pop_front();
        link_valid[s][j]  = 1'b1;
        link_data[s][j]   = item.data;
        link_parity[s][j] = item.parity;
      end
    end
  endfunction

  function automatic void drive_strobes();
    l1a = 0;
    l1r = 0;
    l2a = 0;
    l2r = 0;
    l1_evnum = 24'($urandom);
    l2_evnum = 24'($urandom);
    if (in_reset) return;
    if (l1_queue.size() > 0 && l1_due[0] <= cycle + 1) begin
      int e = l1_queue.pop_front();
      void'(l1_due.pop_front());
      l1_evnum = events[e].evnum[23:0];
      l1a = 1;
      l2_queue.push_back(e);
      l2_due.push_back(cycle + 1 + L2_DELAY);
    end
    if (l2_queue.size() > 0 && l2_due[0] <= cycle + 1) begin
      l2_evnum = events[l2_queue.pop_front()].evnum[23:0];
      void'(l2_due.pop_front());
      l2a = 1;
    end
  endfunction

  // Beats of the outer neighbours, a little after the falling edge so that a beat planned at
  // the pretrigger is already queued
  always @(negedge clk_i) begin
    #0.25;
    for (int side = 0; side < 2; side++)
    for (int i = 0; i < LAYERS; i++) begin
      outer_valid[side][i]  = 1'b0;
      outer_data[side][i]   = $urandom;
      outer_half[side][i]   = 1'($urandom);
      outer_parity[side][i] = 1'($urandom);
      if (outer_queue[side][i].size() > 0 && outer_queue[side][i][0].cycle <= cycle + 1) begin
        automatic tt_lane_beat_t beat = outer_queue[side][i].pop_front();
        outer_valid[side][i]  = 1'b1;
        outer_data[side][i]   = beat.data;
        outer_half[side][i]   = beat.half;
        outer_parity[side][i] = beat.parity;
      end
    end
  end

  // APB MASTER
  task automatic apb_access(int s, bit write, int unsigned addr, logic [31:0] data,
                            output logic [31:0] rdata, output bit slverr);
    int seen;
    @(negedge clk_i);
    psel[s] = 1;
    penable[s] = 0;
    pwrite[s] = write;
    paddr[s] = 16'(addr);
    pwdata[s] = data;
    seen = apb_seen[s];
    @(negedge clk_i);
    penable[s] = 1;
    do @(negedge clk_i); while (apb_seen[s] == seen);
    rdata = apb_rdata[s];
    slverr = apb_slverr[s];
    psel[s] = 0;
    penable[s] = 0;
    pwrite[s] = 0;
    paddr[s] = 16'($urandom);
    pwdata[s] = $urandom;
  endtask

  task automatic apb_write(int s, int unsigned addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    apb_access(s, 1, addr, data, rdata, slverr);
    if (slverr) fail($sformatf("sector %0d: PSLVERR on a write to %04h", s, addr));
  endtask

  task automatic apb_read(int s, int unsigned addr, output logic [31:0] rdata);
    bit slverr;
    apb_access(s, 0, addr, 0, rdata, slverr);
    if (slverr) fail($sformatf("sector %0d: PSLVERR on a read of %04h", s, addr));
  endtask

  // The writes queued for each block, to every block at once
  task automatic sector_writes_run(int s);
    while (queued_writes[s].size() > 0) begin
      tt_apb_write_t w = queued_writes[s].pop_front();
      apb_write(s, w.addr, w.data);
    end
  endtask

  task automatic ring_writes();
    for (int s = 0; s < SECTORS; s++) begin
      automatic int k = s;
      fork
        sector_writes_run(k);
      join_none
    end
    wait fork;
  endtask

  task automatic ring_write(int unsigned addr, logic [31:0] data);
    for (int s = 0; s < SECTORS; s++) queued_writes[s].push_back('{addr, data});
    ring_writes();
  endtask

  task automatic ring_read(int unsigned addr, output logic [31:0] value[SECTORS]);
    logic [31:0] got[SECTORS];
    for (int s = 0; s < SECTORS; s++) begin
      automatic int k = s;
      fork
        apb_read(k, addr, got[k]);
      join_none
    end
    wait fork;
    value = got;
  endtask

  // EVENT ISSUE
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk_i);
  endtask

  function automatic bit ring_idle();
    for (int s = 0; s < SECTORS; s++) if (busy_low_run[s] < 3) return 0;
    return 1;
  endfunction

  // The pretrigger is sampled at the next rising edge. Words keep their offsets from the case,
  // each link after the words it already holds.
  task automatic pretrigger_event(ring_event ev, longint earliest, bit honour_busy);
    longint pre;
    bit idle;
    do @(negedge clk_i); while (cycle + 1 < earliest || (honour_busy && !ring_idle()));
    pre = cycle + 1;
    idle = ring_idle();
    ev.pre_cycle = pre;
    ev.pretriggered = 1;
    pretrigger = 1;
    pretrigger_evnum = ev.evnum[23:0];
    for (int s = 0; s < SECTORS; s++) begin
      if (ev.case_index < 0)
        for (int j = 0; j < LINKS; j++) plan_word(s, j, pre + 1, make_marker(0), ~^make_marker(0));
      else
        foreach (ev.words[s][n]) begin
          ring_word_t word = ev.words[s][n];
          longint at = pre + word.offset;
          if (ev.hold && is_marker(word.data)) begin
            if (word.offset >= HOLD_MARKER) fail($sformatf("event %0d ends after the holder's markers", ev.evnum));
            at = pre + HOLD_MARKER;
          end
          plan_word(s, word.link, at, word.data, word.parity);
        end
    end
    plan_outer(ev, pre, idle);
    l1_queue.push_back(ev.index);
    l1_due.push_back(pre + L1_DELAY);
    @(negedge clk_i);
    pretrigger = 0;
    pretrigger_evnum = 24'($urandom);
    if (verbose) $display("[%0d] pretrigger %0d", pre, ev.evnum);
  endtask

  function automatic void plan_word(int s, int j, longint at, logic [31:0] data, logic parity);
    if (at <= link_last_planned[s][j]) at = link_last_planned[s][j] + 1;
    link_last_planned[s][j] = at;
    link_queue[s][j].push_back('{data, 1'b0, parity, at});
  endfunction

  // OUTER NEIGHBOURS
  // Without neighbours in the case, each sends one exchange event per pretrigger on every lane,
  // from an output disabled in its configuration.
  function automatic void plan_outer(ring_event ev, longint pre, bit processed);
    tt_xchg_port_t none[$];
    if (neighbours && ev.outer_case) begin
      for (int side = 0; side < 2; side++) plan_neighbour(ev, side, pre, processed);
      return;
    end
    for (int side = 0; side < 2; side++) begin
      tt_xchg_output out = send(outer_cfg, SEGS_PER_LINK, 1 - side, ev.evnum, 1, pre, pre, none);
      for (int i = 0; i < LAYERS; i++)
      foreach (out.lanes[i][k]) begin
        longint at = pre + 2 + k;
        if (at <= outer_last_planned[side][i]) at = outer_last_planned[side][i] + 1;
        outer_last_planned[side][i] = at;
        outer_queue[side][i].push_back('{out.lanes[i][k].data, out.lanes[i][k].half,
                                         out.lanes[i][k].parity, at});
      end
    end
  endfunction

  // Settings of an outer neighbour for an event, which takes the scheduled commit of the case at
  // the same event as the ring
  function automatic tt_xchg_config neighbour_config(int side, ring_event ev);
    return neighbour_cfg[side][commit_event >= 0 && ev.case_index >= commit_event];
  endfunction

  // Beats of an outer neighbour from its words in the case, on the side that faces the ring. A data
  // beat or marker leaves one to OUTER_BEAT_DELAY cycles after its word or close and the header
  // two cycles after the pretrigger, and a beat planned past its bound fails the test.
  function automatic void plan_neighbour(ring_event ev, int side, longint pre, bit processed);
    tt_xchg_config cfg = neighbour_config(side, ev);
    int facing = side == 0 ? SIDE_UPPER : SIDE_LOWER;
    tt_xchg_port_t port[$];
    longint word_cycle[MAX_LINKS][$];
    tt_xchg_output out;

    foreach (ev.outer_words[side][n]) begin
      ring_word_t word = ev.outer_words[side][n];
      port.push_back('{word.link, pre + word.offset, word.data, word.parity});
      if (!is_marker(word.data)) word_cycle[word.link].push_back(pre + word.offset);
    end
    ev.outer_closed[side] = last_close(cfg, port);
    out = send(cfg, SEGS_PER_LINK, facing, ev.evnum, processed, pre, ev.outer_closed[side], port);
    ev.outer_out[side] = out;

    for (int i = 0; i < LAYERS; i++) begin
      longint previous = -1;
      int extra = 0;
      bit data_ahead = 0;
      bit data = 0;

      // Earlier exchange events still queued on the lane at the pretrigger
      foreach (outer_marker_planned[side][i][k])
      if (outer_marker_planned[side][i][k] >= pre) begin
        extra += 2;
        if (outer_data_planned[side][i][k]) data_ahead = 1;
      end
      if (data_ahead) extra += edge_segs(LAYERS);

      foreach (out.lanes[i][k]) begin
        tt_xchg_beat_t beat = out.lanes[i][k];
        bit marker = beat.link < 0 && beat.data[31];
        longint at;
        if (beat.link >= 0) begin
          at = word_cycle[beat.link][beat.index] + $urandom_range(1, OUTER_BEAT_DELAY);
          data = 1;
        end else if (!marker) at = pre + OUTER_HEADER_DELAY;
        else if (beat.data[7:0] == 0 && (!processed || !cfg.output_enabled(facing))) at = previous + 1;
        else begin
          longint deadline = pre + cfg.deadline();
          at = (ev.outer_closed[side] < deadline ? ev.outer_closed[side] : deadline) +
              $urandom_range(1, OUTER_BEAT_DELAY);
        end
        if (at <= previous) at = previous + 1;
        if (at <= outer_last_planned[side][i]) at = outer_last_planned[side][i] + 1;
        if (at > beat.latest + extra)
          fail($sformatf("event %0d: the outer neighbour %0d plans a beat of lane %0d in cycle %0d, past its bound %0d",
                         ev.evnum, side, i, at, beat.latest + extra));
        previous = at;
        outer_last_planned[side][i] = at;
        outer_queue[side][i].push_back('{beat.data, beat.half, beat.parity, at});
        outer_beats++;
        if (marker) begin
          outer_marker_planned[side][i][ev.index] = at;
          outer_data_planned[side][i][ev.index] = data;
        end
      end
    end
  endfunction

  task automatic wait_decided(int e, int limit = 4000);
    longint start = cycle;
    forever begin
      bit done = 1;
      for (int s = 0; s < SECTORS; s++) if (contrib_next[s] <= e) done = 0;
      if (done) return;
      if (cycle - start > limit) begin
        fail($sformatf("event %0d: no contribution word after %0d cycles", events[e].evnum, limit));
        return;
      end
      @(negedge clk_i);
    end
  endtask

  // COMMITS
  // A new configuration ID and settings, the same in every block, then COMMIT_AT for the lander.
  task automatic schedule_commit(int cfg_id, int band_change, int tilt_change, int unsigned lander);
    for (int s = 0; s < SECTORS; s++) begin
      queued_writes[s].push_back('{ADDR_CFG_ID, cfg_id});
      for (int i = 0; i < LAYERS && band_change != 0; i++) begin
        longint low = shadow[s].edge_lo(i) - band_change;
        longint high = shadow[s].edge_hi(i) + band_change;
        queued_writes[s].push_back('{ADDR_EDGE + 4 * i, (32'(high) & 32'h3FFF) << 16 | (32'(low) & 32'h3FFF)});
      end
      for (int p = 0; p < PADROWS && tilt_change != 0; p++)
      queued_writes[s].push_back('{ADDR_TILT + 64 * TILT_LAYER + 4 * p,
                            32'(shadow[s].tilt(TILT_LAYER, p) + tilt_change) & 32'hFFFF});
      queued_writes[s].push_back('{ADDR_COMMIT_AT, lander});
    end
    ring_writes();
    commit_lander.push_back(lander);
  endtask

  task automatic expect_late_status(string where);
    logic [31:0] status[SECTORS];
    ring_read(ADDR_STATUS, status);
    for (int s = 0; s < SECTORS; s++) begin
      int early = lock_early[s].status_late(apb_cycle[s]);
      int late = lock_late[s].status_late(apb_cycle[s]);
      if (early != late || early == 2)
        fail($sformatf("sector %0d %s: the lock bounds leave STATUS[5] open", s, where));
      else if (status[s][STATUS_LATE] != early[0])
        fail($sformatf("sector %0d %s: STATUS %08h, late commit expected %0d", s, where, status[s], early));
    end
  endtask

  task automatic run_events();
    ring_event holder;
    ring_event filler;
    int first_commit = case_events.size() - 4;
    longint next = 200;
    foreach (case_events[n]) begin
      ring_event ev;
      if (n == first_commit) begin
        // On time, new bands and a tilt table
        wait_decided(events.size() - 1);
        wait_cycles(LOCK_SLACK + 8);
        schedule_commit(8'h61, BAND_STEP, TILT_STEP, (case_events[0].case_evnum + events.size()) & 24'hFF_FFFF);
        landing[0] = events.size();
        landing_id[0] = 8'h61;
      end
      if (n == first_commit + 1) begin
        // The filler lands the next commit on time while the holder is in flight. Its own
        // contribution waits for the holder's.
        wait_decided(events.size() - 1);
        wait_cycles(LOCK_SLACK + 8);
        schedule_commit(8'h62, -BAND_STEP, -TILT_STEP, (case_events[0].case_evnum + events.size() + 1) & 24'hFF_FFFF);
        ev = add_event(case_events[n]);
        ev.hold = 1;
        holder = ev;
        pretrigger_event(ev, next, 1);
        filler = add_event(null);
        landing[1] = filler.index;
        landing_id[1] = 8'h62;
        pretrigger_event(filler, holder.pre_cycle + FILLER_GAP, 0);
        ring_write(ADDR_COMMIT_AT, (filler.evnum + 1) & 24'hFF_FFFF);
        commit_lander.push_back((filler.evnum + 1) & 24'hFF_FFFF);
        next = holder.pre_cycle + SPACING;
        continue;
      end
      ev = add_event(case_events[n]);
      if (n == first_commit + 2) begin
        landing[2] = ev.index;
        landing_id[2] = 8'h62;
        // The shadow is still locked by the holder, so this commit is late and the event is
        // pretriggered as soon as every front end is free.
        pretrigger_event(ev, holder.pre_cycle + FILLER_GAP + 2, 1);
        next = ev.pre_cycle + SPACING;
        wait_decided(ev.index);
        wait_cycles(LOCK_SLACK + 8);
        expect_late_status("after the commit held by the lock");
        continue;
      end
      pretrigger_event(ev, next, 1);
      next = ev.pre_cycle + SPACING;
    end
  endtask

  // EVENTS IN FLIGHT
  // Each event is pretriggered as soon as every block has had busy_o low for three cycles, so the
  // front end of one event runs beside the back end of the one before. The commit of the case is
  // written to all three blocks while the events ahead of its lander run, and the lander waits for
  // the COMMIT_AT writes.
  task automatic run_in_flight();
    longint next = 200;
    foreach (case_events[n]) begin
      ring_event ev = add_event(case_events[n]);
      if (commit_event >= 0 && n == (commit_event > COMMIT_LEAD ? commit_event - COMMIT_LEAD : 0)) begin
        int unsigned lander = (case_events[0].case_evnum + commit_event) & 24'hFF_FFFF;
        fork
          begin
            for (int s = 0; s < SECTORS; s++) begin
              foreach (commit_writes[k]) queued_writes[s].push_back(commit_writes[k]);
              queued_writes[s].push_back('{ADDR_COMMIT_AT, lander});
            end
            ring_writes();
            commit_written = 1;
          end
        join_none
        commit_lander.push_back(lander);
      end
      if (n == commit_event) begin
        wait (commit_written);
        commit_index = ev.index;
      end
      pretrigger_event(ev, next, 1);
      for (int s = 0; s < SECTORS; s++)
      if (ev.index > 0 && contrib_next[s] < ev.index) begin
        overlapped++;
        break;
      end
      next = ev.pre_cycle + PRETRIGGER_GAP + $urandom_range(0, PRETRIGGER_JITTER);
    end
  endtask

  // The commit of the case landed at its event in every block, which was processed on the new
  // settings while the event before it kept the old ones
  function automatic void check_in_flight_commit();
    int cfg_id = -1;
    foreach (commit_writes[k]) if (commit_writes[k].addr == ADDR_CFG_ID) cfg_id = int'(commit_writes[k].data[7:0]);
    for (int s = 0; s < SECTORS; s++) begin
      logic [63:0] word = blocks[s][commit_index].port.contrib;
      logic [63:0] previous = blocks[s][commit_index - 1].port.contrib;
      if (int'(word[31:24]) != cfg_id || int'(previous[31:24]) == cfg_id || word[53])
        fail($sformatf("%s, the lander of COMMIT_AT: contribution %016h after %016h, expected CFG_ID %02h and processed",
                       event_name(s, commit_index), word, previous, cfg_id));
    end
  endfunction

  // DRAIN AND FINAL CHECKS
  task automatic drain();
    longint start = cycle;
    forever begin
      bit pending = 0;
      wait_cycles(100);
      for (int s = 0; s < SECTORS; s++)
      if (contrib_next[s] < events.size() || merger_next[s] < events.size() || daq_next[s] < events.size())
        pending = 1;
      for (int s = 0; s < SECTORS; s++)
      for (int j = 0; j < LINKS; j++) if (link_queue[s][j].size() > 0) pending = 1;
      if (!pending && cycle - start > 600) break;
      if (cycle - start > 20000) begin
        fail("the ring did not drain in 20000 cycles");
        break;
      end
    end
    for (int s = 0; s < SECTORS; s++)
    foreach (blocks[s][e]) begin
      if (!blocks[s][e].merger_checked) fail($sformatf("%s: no merger packet", event_name(s, e)));
      if (e >= daq_next[s]) fail($sformatf("%s: no DAQ packet", event_name(s, e)));
    end
  endtask

  task automatic check_counters(int s);
    logic [31:0] value;
    int late_least;
    int late_most;
    update_lock_releases(s);
    late_least = lock_early[s].late_commits(cycle);
    late_most = lock_late[s].late_commits(cycle);
    if (late_least != late_most) fail($sformatf("sector %0d: the lock bounds leave the late commits open", s));
    count_expected[s][13] = late_least;
    late_expected[s] = late_least;
    for (int n = 0; n < EXCHANGE_EVENT_COUNTERS; n++) begin
      apb_read(s, ADDR_EVENT_COUNTERS + 4 * n, value);
      if (value != 32'(count_expected[s][n]))
        fail($sformatf("sector %0d: event counter %0d reads %0d, expected %0d", s, n, value,
                       count_expected[s][n]));
    end

    // Link counters from the attributed words
    foreach (blocks[s][e]) begin
      tt_tb_event ev = blocks[s][e].port;
      for (int j = 0; j < LINKS; j++) begin
        int received = 0;
        foreach (ev.words[j][n]) begin
          if (is_marker(ev.words[j][n])) begin
            if (int'(ev.words[j][n][31:16]) != received) link_counts[s][j][2]++;
          end else received++;
        end
        if (received > SEGS_PER_LINK) link_counts[s][j][4] += received - SEGS_PER_LINK;
      end
    end
    for (int j = 0; j < LINKS; j++)
    for (int n = 0; n < LINK_COUNTERS; n++) begin
      apb_read(s, ADDR_LINK_COUNTERS + 32 * j + 4 * n, value);
      if (value != link_counts[s][j][n])
        fail($sformatf("sector %0d: link %0d counter %0d reads %0d, expected %0d", s, j, n, value,
                       link_counts[s][j][n]));
    end

    // Exchange counters and every lane beat accounted for
    step_lanes(s, cycle, 0);
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < LAYERS; i++) begin
        if (xout_seen[s][side][i].size() > 0)
          fail($sformatf("sector %0d: %s output lane %0d sent %0d beats that no event accounts for", s,
                         side_name(side), i, xout_seen[s][side][i].size()));
        if (xout_expected[s][side][i].size() > 0)
          fail($sformatf("sector %0d: %s output lane %0d did not send %0d beats", s, side_name(side), i,
                         xout_expected[s][side][i].size()));
      end
      for (int n = 0; n < XCHG_SIDE_COUNTERS; n++) begin
        int unsigned expected = 0;
        if (n >= XCNT_SENT && n <= XCNT_LEFT_DEADLINE) expected = xsend_counts[s][side][n-XCNT_SENT];
        else for (int i = 0; i < LAYERS; i++) expected += xlanes[s][side][i].counters[n];
        apb_read(s, ADDR_XCHG_COUNTERS + 64 * side + 4 * n, value);
        if (value != expected)
          fail($sformatf("sector %0d: %s exchange counter %0d reads %0d, expected %0d", s,
                         side_name(side), n, value, expected));
      end
    end
  endtask

  // RING LATENCY
  // From the last word or marker of the event on an enabled link of any of the three sectors and
  // of the outer neighbours
  function automatic void ring_latency();
    int worst = -1;
    string worst_name = "none";
    foreach (events[e]) begin
      longint last = 0;
      string from = "";
      for (int s = 0; s < SECTORS; s++)
      for (int j = 0; j < LINKS; j++) begin
        tt_tb_event ev = blocks[s][e].port;
        if (blocks[s][e].cfg == null || !blocks[s][e].cfg.link_enabled(j) || !ev.closed[j]) continue;
        if (ev.close_cycle[j] > last) begin
          last = ev.close_cycle[j];
          from = $sformatf("%0d:%0d", s, j);
        end
      end
      for (int side = 0; side < 2; side++)
      if (events[e].outer_out[side] != null && events[e].outer_closed[side] > last) begin
        last = events[e].outer_closed[side];
        from = side == 0 ? "outer below" : "outer above";
      end
      for (int s = 0; s < SECTORS; s++) begin
        tt_tb_event ev = blocks[s][e].port;
        int latency;
        if (!ev.contrib_seen) continue;
        latency = int'(ev.contrib_cycle - last);
        $display("RING LATENCY event=%0d sector=%0d processed=%0d latency=%0d last_input=%s", ev.evnum, s,
                 !ev.contrib[53], latency, from);
        if (latency > worst) begin
          worst = latency;
          worst_name = $sformatf("event=%0d sector=%0d", ev.evnum, s);
        end
        if (latency > RING_BOUND)
          fail($sformatf("%s: decision %0d cycles after the last front-end word of the ring, bound %0d",
                         event_name(s, e), latency, RING_BOUND));
      end
    end
    $display("RING LATENCY worst=%0d %s bound=%0d", worst, worst_name, RING_BOUND);
  endfunction

  // EXACTLY ONCE
  function automatic int global_key(int s, int link, int index);
    return (s * MAX_LINKS + link) * 1024 + index;
  endfunction

  function automatic bit holds(int keys[$], int key);
    foreach (keys[n]) if (keys[n] == key) return 1;
    return 0;
  endfunction

  // Word that a stream segment of sector s stands for, -1 when no such word was sent. The outer
  // neighbours are sectors -1 and SECTORS.
  function automatic int segment_origin(int e, int s, int layer, int source, int index);
    int neighbour;
    int way;
    int number = 0;
    tt_xchg_output out;
    if (source < SOURCE_LOWER) return global_key(s, 2 * layer + source, index);
    neighbour = source == SOURCE_LOWER ? s - 1 : s + 1;
    way = source == SOURCE_LOWER ? SIDE_UPPER : SIDE_LOWER;
    if (neighbour >= 0 && neighbour < SECTORS) out = blocks[neighbour][e].out[way];
    else out = events[e].outer_out[neighbour < 0 ? 0 : 1];
    if (out == null) return -1;
    foreach (out.lanes[layer][k]) begin
      tt_xchg_beat_t beat = out.lanes[layer][k];
      if (beat.link < 0) continue;
      if (number == index) return global_key(neighbour, beat.link, beat.index);
      number++;
    end
    return -1;
  endfunction

  // A track matches a truth track when it holds SHARED_MIN of its segments and at most FOREIGN_MAX
  // others. The physics check of the top-level cases asks for four at six layers, which at four
  // layers would count a track that took one other word on a layer as lost.
  function automatic bit same_track(int truth[$], int keys[$]);
    int shared = 0;
    foreach (keys[n]) if (holds(truth, keys[n])) shared++;
    return shared >= SHARED_MIN && keys.size() - shared <= FOREIGN_MAX;
  endfunction

  // Whether block s reports the truth track: a kept track of the model whose record the block
  // sent. The records themselves are compared with the model in the merger check. With
  // survivors set, a survivor of the model is enough, kept or ceded.
  function automatic bit reports(int e, int s, int truth[$], bit by_model, bit survivors = 0);
    tt_xchg_result x = blocks[s][e].result;
    int record = 0;
    foreach (x.found[n]) begin
      int keys[$];
      if (survivors ? !x.survives[n] : !x.kept[n]) continue;
      record++;
      if (!by_model && !blocks[s][e].merger_ok) continue;
      for (int i = 0; i < LAYERS; i++)
      if (x.found[n].mask[i]) keys.push_back(segment_origin(e, s, i, x.found[n].half[i], x.found[n].index[i]));
      if (same_track(truth, keys)) return 1;
    end
    return 0;
  endfunction

  // Fate of the candidate of block s that holds most of the truth track's segments
  function automatic string fate(int e, int s, int truth[$]);
    tt_xchg_result x = blocks[s][e].result;
    int best = -1;
    int best_shared = 0;
    string verb = "removes";
    foreach (x.found[n]) begin
      int shared = 0;
      for (int i = 0; i < LAYERS; i++)
      if (x.found[n].mask[i] && holds(truth, segment_origin(e, s, i, x.found[n].half[i], x.found[n].index[i])))
        shared++;
      if (shared > best_shared) begin
        best = n;
        best_shared = shared;
      end
    end
    if (best < 0) return $sformatf(" sector %0d has no candidate", s);
    if (x.kept[best]) verb = "keeps";
    else if (x.survives[best]) verb = "cedes";
    return $sformatf(" sector %0d %s a candidate with %0d of its hits", s, verb, best_shared);
  endfunction

  // Words of the two bands at the boundary between sectors low and low + 1
  function automatic void band_keys(int e, int low, output int keys[$]);
    keys.delete();
    for (int layer = 0; layer < LAYERS; layer++) begin
      foreach (blocks[low][e].out[SIDE_UPPER].lanes[layer][k])
      if (blocks[low][e].out[SIDE_UPPER].lanes[layer][k].link >= 0)
        keys.push_back(global_key(low, blocks[low][e].out[SIDE_UPPER].lanes[layer][k].link,
                                  blocks[low][e].out[SIDE_UPPER].lanes[layer][k].index));
      foreach (blocks[low+1][e].out[SIDE_LOWER].lanes[layer][k])
      if (blocks[low+1][e].out[SIDE_LOWER].lanes[layer][k].link >= 0)
        keys.push_back(global_key(low + 1, blocks[low+1][e].out[SIDE_LOWER].lanes[layer][k].link,
                                  blocks[low+1][e].out[SIDE_LOWER].lanes[layer][k].index));
    end
  endfunction

  function automatic bit saturated_hit(int e, int s, tt_candidate_t c);
    for (int i = 0; i < LAYERS; i++) begin
      int side;
      if (!c.mask[i] || c.half[i] < SOURCE_LOWER) continue;
      side = c.half[i] == SOURCE_LOWER ? SIDE_LOWER : SIDE_UPPER;
      foreach (blocks[s][e].received[side][i][n])
      if (blocks[s][e].received[side][i][n].index == c.index[i] && blocks[s][e].received[side][i][n].saturated)
        return 1;
    end
    return 0;
  endfunction

  // References of the candidates of either block that share a segment with the truth track, with
  // the track's own segments, and whether every hit of those candidates lies in the two bands
  // with no saturated transform
  function automatic bit sharing_candidates(int e, int low, int truth[$], int band[$],
                                            output int references[$]);
    bit in_bands = 1;
    references.delete();
    for (int s = low; s <= low + 1; s++) begin
      tt_xchg_result x = blocks[s][e].result;
      foreach (x.found[n]) begin
        int keys[$];
        int key;
        bit sharing = 0;
        for (int i = 0; i < LAYERS; i++)
        if (x.found[n].mask[i]) keys.push_back(segment_origin(e, s, i, x.found[n].half[i], x.found[n].index[i]));
        foreach (keys[k]) if (holds(truth, keys[k])) sharing = 1;
        if (!sharing) continue;
        foreach (keys[k]) if (!holds(band, keys[k])) in_bands = 0;
        if (saturated_hit(e, s, x.found[n])) in_bands = 0;
        key = segment_origin(e, s, x.found[n].reference.layer, x.found[n].reference.half,
                             x.found[n].reference.index);
        if (!holds(references, key)) references.push_back(key);
      end
    end
    foreach (truth[n]) if (!holds(references, truth[n])) references.push_back(truth[n]);
    return in_bands;
  endfunction

  // Stream place of a word in one block, -1 when the block does not track it
  function automatic int stream_place(int e, int s, int channel, int key);
    int layer = ((key / 1024) % MAX_LINKS) / 2;
    tt_xchg_result x = blocks[s][e].result;
    foreach (x.stream[channel][layer][m]) begin
      tt_entry_t entry = x.stream[channel][layer][m].segment;
      if (segment_origin(e, s, layer, entry.half, entry.index) == key) return m;
    end
    return -1;
  endfunction

  // Hit that a reference selects on one layer in one block, with the first two window entries
  function automatic int window_hit(int e, int s, int channel, int ref_layer, int place, int layer,
                                    output int entries[$]);
    tt_xchg_result x = blocks[s][e].result;
    tt_entry_t rf = x.stream[channel][ref_layer][place].segment;
    int members[$];
    bit alpha_ok[$];
    int hit = -1;
    entries.delete();
    models[s].window(blocks[s][e].cfg, x.stream[channel][layer], rf, layer, members, alpha_ok);
    for (int k = 0; k < members.size() && k < 2; k++) begin
      tt_entry_t entry = x.stream[channel][layer][members[k]].segment;
      int key = segment_origin(e, s, layer, entry.half, entry.index);
      entries.push_back(key);
      if (alpha_ok[k] && hit < 0) hit = key;
    end
    return hit;
  endfunction

  typedef enum int {
    FRAMES_AGREE,
    FRAMES_DIFFER,
    FRAMES_OUTSIDE  // a window entry outside the bands or untracked by one block
  } frames_e;

  // Whether a reference of the candidates selects a different hit in the two frames
  function automatic frames_e compare_frames(int e, int low, int references[$], int band[$],
                                             output string detail);
    frames_e verdict = FRAMES_AGREE;
    detail = "";
    foreach (references[r])
    for (int c = 0; c < CHANNELS; c++) begin
      int rf = references[r];
      int places[2];
      int ref_layer = ((rf / 1024) % MAX_LINKS) / 2;
      for (int b = 0; b < 2; b++) places[b] = stream_place(e, low + b, c, rf);
      if (places[0] < 0 && places[1] < 0) continue;
      if (places[0] < 0 || places[1] < 0) begin
        if (verdict == FRAMES_AGREE) verdict = FRAMES_OUTSIDE;
        continue;
      end
      foreach (models[low].lanes[l]) begin
        if (models[low].lanes[l] != ref_layer) continue;
        for (int i = 0; i < LAYERS; i++) begin
          int entries[2][$];
          int hits[2];
          bit known = 1;
          if (i == ref_layer) continue;
          for (int b = 0; b < 2; b++) hits[b] = window_hit(e, low + b, c, ref_layer, places[b], i, entries[b]);
          if (hits[0] == hits[1]) continue;
          for (int b = 0; b < 2; b++) foreach (entries[b][k]) if (!holds(band, entries[b][k])) known = 0;
          if (!known) begin
            if (verdict == FRAMES_AGREE) verdict = FRAMES_OUTSIDE;
            continue;
          end
          verdict = FRAMES_DIFFER;
          detail = $sformatf("%s reference %0d channel %0d layer %0d: hit %0d in sector %0d, %0d in sector %0d;",
                             detail, rf, c, i, hits[0], low, hits[1], low + 1);
        end
      end
    end
    return verdict;
  endfunction

  // Candidates of both blocks that share a segment with the truth track, for the report
  function automatic void show_candidates(int e, int low, int truth[$]);
    $display("    truth segments %p", truth);
    for (int s = low; s <= low + 1; s++) begin
      tt_xchg_result x = blocks[s][e].result;
      foreach (x.found[n]) begin
        int keys[$];
        bit sharing = 0;
        for (int i = 0; i < LAYERS; i++)
        if (x.found[n].mask[i]) keys.push_back(segment_origin(e, s, i, x.found[n].half[i], x.found[n].index[i]));
        foreach (keys[k]) if (holds(truth, keys[k])) sharing = 1;
        if (!sharing) continue;
        $display("    sector %0d candidate %0d channel %0d lane %0d mask %02h position %0d survives %0d kept %0d segments %p",
                 s, n, x.found[n].channel, x.found[n].lane, x.found[n].mask, x.positions[n], x.survives[n],
                 x.kept[n], keys);
      end
    end
  endfunction

  // Stored index of a case hit is its place among the words of its link. Behind a cut of the
  // cut-distance collector a word is no longer in the band of the event.
  function automatic bit in_band(int e, int s, int link, int index, int side);
    tt_tb_event ev = blocks[s][e].port;
    int number = 0;
    foreach (ev.words[link][n]) begin
      logic [1:0] marks;
      if (is_marker(ev.words[link][n])) continue;
      if (number == index) begin
        marks = edge_marks(blocks[s][e].cfg, link / 2, ev.words[link][n]);
        if (marks[side] && blocks[s][e].cfg.collector == COLLECT_CUT)
          return local_fate(blocks[s][e].out[side], link, index) >= 0;
        return marks[side];
      end
      number++;
    end
    return 0;
  endfunction

  function automatic void exactly_once();
    int counted = 0;
    int once = 0;
    int lost = 0;
    int doubled = 0;
    int flagged = 0;
    int off_band = 0;
    int model_limit = 0;
    int unfound = 0;
    int outer = 0;
    foreach (events[e]) begin
      ring_event item = events[e];
      if (item.case_index < 0) continue;

      // Neighbours on different settings must flag the event
      for (int low = 0; low + 1 < SECTORS; low++) begin
        logic [63:0] words[2] = '{blocks[low][e].port.contrib, blocks[low+1][e].port.contrib};
        if (!words[0][53] && !words[1][53] && !words[0][CONTRIB_XCHG_ERROR] &&
            !words[1][CONTRIB_XCHG_ERROR] && words[0][31:24] != words[1][31:24])
          fail($sformatf("event %0d: sectors %0d and %0d ran on CFG_ID %02h and %02h without xchg_error",
                         item.evnum, low, low + 1, words[0][31:24], words[1][31:24]));
      end

      foreach (item.tids[t]) begin
        int truth[$];
        int low = SECTORS;
        int high = -1;
        bit bands = 1;
        int dut_count = 0;
        int model_count = 0;
        string owners = "";
        foreach (item.hits[h])
        if (item.hits[h].tid == item.tids[t]) begin
          if (item.hits[h].sector < low) low = item.hits[h].sector;
          if (item.hits[h].sector > high) high = item.hits[h].sector;
          truth.push_back(global_key(item.hits[h].sector, item.hits[h].link, item.hits[h].index));
        end
        // A track needs four layers, and the case has at most one hit per layer
        if (high != low + 1 || truth.size() < TRACK_LAYERS) continue;
        if (low < 0 || high >= SECTORS) begin
          outer++;
          continue;
        end
        if (blocks[low][e].port.contrib[53] || blocks[high][e].port.contrib[53] ||
            blocks[low][e].port.contrib[CONTRIB_XCHG_ERROR] || blocks[high][e].port.contrib[CONTRIB_XCHG_ERROR]) begin
          flagged++;
          continue;
        end
        foreach (item.hits[h])
        if (item.hits[h].tid == item.tids[t])
          if (!in_band(e, item.hits[h].sector, item.hits[h].link, item.hits[h].index,
                       item.hits[h].sector == low ? SIDE_UPPER : SIDE_LOWER))
            bands = 0;
        if (!bands) begin
          off_band++;
          continue;
        end
        // A track that neither block finds is a loss of the track finding, not of the ownership
        if (!reports(e, low, truth, 1, 1) && !reports(e, high, truth, 1, 1)) begin
          unfound++;
          continue;
        end
        counted++;
        for (int s = low; s <= high; s++) begin
          if (reports(e, s, truth, 0)) begin
            dut_count++;
            owners = {owners, $sformatf(" %0d", s)};
          end
          if (reports(e, s, truth, 1)) model_count++;
        end
        if (dut_count == 1) once++;
        else if (dut_count == 0) lost++;
        else doubled++;
        if (dut_count != model_count)
          fail($sformatf("event %0d track %0d between sectors %0d and %0d: reported by %0d blocks, the models by %0d",
                         item.evnum, item.tids[t], low, high, dut_count, model_count));
        else if (dut_count != 1) begin
          // Only a window decided differently in the two frames, or a competitor outside the
          // bands, puts the track outside the conditions of section "Exactly once".
          int band[$];
          int references[$];
          string detail;
          frames_e verdict;
          bit in_bands;
          band_keys(e, low, band);
          in_bands = sharing_candidates(e, low, truth, band, references);
          verdict = compare_frames(e, low, references, band, detail);
          model_limit++;
          $display("  exactly once: event %0d track %0d pt %.3f between sectors %0d and %0d reported by%s:%s,%s",
                   item.evnum, item.tids[t], item.pts[t], low, high, dut_count == 0 ? " none" : owners,
                   fate(e, low, truth), fate(e, high, truth));
          if (verdict == FRAMES_DIFFER) $display("    window decided differently in the two frames:%s", detail);
          else if (!in_bands || verdict == FRAMES_OUTSIDE)
            $display("    a candidate sharing its segments has a hit outside the bands or a saturated import");
          else begin
            fail($sformatf("event %0d track %0d between sectors %0d and %0d is reported by %0d blocks with the same windows in both frames",
                           item.evnum, item.tids[t], low, high, dut_count));
            show_candidates(e, low, truth);
          end
        end
      end
    end
    foreach (events[e])
    $display("  event %0d: xchg_error %0d%0d%0d not_processed %0d%0d%0d", events[e].evnum,
             blocks[0][e].port.contrib[CONTRIB_XCHG_ERROR], blocks[1][e].port.contrib[CONTRIB_XCHG_ERROR],
             blocks[2][e].port.contrib[CONTRIB_XCHG_ERROR], blocks[0][e].port.contrib[53],
             blocks[1][e].port.contrib[53], blocks[2][e].port.contrib[53]);
    $display("EXACTLY ONCE counted=%0d once=%0d lost=%0d doubled=%0d window_limit=%0d found_by_neither=%0d flagged=%0d outside_bands=%0d outer_boundaries=%0d",
             counted, once, lost, doubled, model_limit, unfound, flagged, off_band, outer);
    if (counted == 0) fail("no boundary track met the exactly-once conditions");
  endfunction

  // THREE-SECTOR EFFICIENCY
  // Truth tracks with pt of at least 3 GeV/c on five or more layers of the three sectors, or on all
  // four at four layers, that some block reports. The share of processed sector events with
  // xchg_error and the lanes that carried EDGE_SEGS data beats are printed with it.
  function automatic void efficiency();
    int layers_min = LAYERS < EFFICIENCY_LAYERS_MIN ? LAYERS : EFFICIENCY_LAYERS_MIN;
    int eligible = 0;
    int found = 0;
    int processed = 0;
    int flagged = 0;
    int full = 0;
    foreach (events[e]) begin
      ring_event item = events[e];
      if (item.case_index < 0) continue;
      for (int s = 0; s < SECTORS; s++) begin
        if (blocks[s][e].port.contrib[53]) continue;
        processed++;
        flagged += int'(blocks[s][e].port.contrib[CONTRIB_XCHG_ERROR]);
        for (int side = 0; side < 2; side++)
        for (int i = 0; i < LAYERS && blocks[s][e].out[side] != null; i++) begin
          int data = 0;
          foreach (blocks[s][e].out[side].lanes[i][k]) data += int'(blocks[s][e].out[side].lanes[i][k].link >= 0);
          full += int'(data >= edge_segs(LAYERS));
        end
      end

      foreach (item.tids[t]) begin
        int truth[$];
        bit seen = 0;
        string misses = "";
        if (item.pts[t] < EFFICIENCY_PT_MIN || item.layers[t] < layers_min) continue;
        eligible++;
        foreach (item.hits[h])
        if (item.hits[h].tid == item.tids[t])
          truth.push_back(global_key(item.hits[h].sector, item.hits[h].link, item.hits[h].index));
        for (int s = 0; s < SECTORS; s++) if (reports(e, s, truth, 0)) seen = 1;
        if (seen) begin
          found++;
          continue;
        end
        for (int s = 0; s < SECTORS; s++) misses = {misses, fate(e, s, truth)};
        $display("  MISS event %0d track %0d pt %.3f layers %0d:%s", item.evnum, item.tids[t], item.pts[t],
                 item.layers[t], misses);
      end
    end
    $display("EFFICIENCY %0d of %0d truth tracks with pt >= %.1f GeV/c on >= %0d layers = %.2f%%", found,
             eligible, EFFICIENCY_PT_MIN, layers_min, eligible == 0 ? 0.0 : 100.0 * found / eligible);
    $display("FLAGGED %0d of %0d processed sector events carry xchg_error = %.1f%%, lanes with %0d data beats: %0d",
             flagged, processed, processed == 0 ? 0.0 : 100.0 * flagged / processed, edge_segs(LAYERS), full);
    if (in_flight && full == 0) fail("no lane carried EDGE_SEGS data beats");
  endfunction

  // SETUP
  task automatic configure();
    logic [31:0] value[SECTORS];
    ring_read(ADDR_VERSION, value);
    for (int s = 0; s < SECTORS; s++)
    if (value[s] != VERSION_VALUE)
      fail($sformatf("sector %0d: VERSION reads %08h", s, value[s]));
    for (int s = 0; s < SECTORS; s++) begin
      foreach (common_writes[n]) queued_writes[s].push_back(common_writes[n]);
      foreach (sector_writes[s][n]) queued_writes[s].push_back(sector_writes[s][n]);
      queued_writes[s].push_back('{ADDR_COMMIT, 1});
    end
    ring_writes();
    wait_cycles(LOCK_SLACK);
  endtask

  // The schedule reached what it was built for in every block
  function automatic void check_landings();
    string names[3] = '{"on-time lander", "filler", "event after the late commit"};
    bit processed[3] = '{1, 0, 1};
    bit flagged[3] = '{0, 0, 1};
    for (int s = 0; s < SECTORS; s++)
    for (int k = 0; k < 3; k++) begin
      logic [63:0] word = blocks[s][landing[k]].port.contrib;
      if (word[31:24] != 8'(landing_id[k]) || word[53] == processed[k] || word[CONTRIB_XCHG_ERROR] != flagged[k])
        fail($sformatf("%s, the %s: contribution %016h, expected CFG_ID %02h, processed %0d, xchg_error %0d",
                       event_name(s, landing[k]), names[k], word, landing_id[k], processed[k], flagged[k]));
    end
  endfunction

  task automatic finish();
    for (int s = 0; s < SECTORS; s++) begin
      automatic int k = s;
      fork
        check_counters(k);
      join_none
    end
    wait fork;
    ring_latency();
    if (in_flight) check_in_flight_commit();
    else check_landings();
    exactly_once();
    efficiency();
    if (in_flight) begin
      int outer_imports = 0;
      for (int i = 0; i < LAYERS; i++)
        outer_imports += xlanes[0][SIDE_LOWER][i].imports.size() + xlanes[SECTORS-1][SIDE_UPPER][i].imports.size();
      $display("IN FLIGHT %0d of %0d events pretriggered before the previous contribution word of some block, %0d headers behind a queued exchange event, %0d beats from the outer neighbours and %0d imports taken from them",
               overlapped, events.size(), xout_queued, outer_beats, outer_imports);
      if (overlapped == 0) fail("no event was pretriggered while another was in the blocks");
      if (outer_imports == 0) fail("no import arrived at the outer inputs of the ring");
    end
    for (int s = 0; s < SECTORS; s++)
    $display("SUMMARY sector=%0d events=%0d contributions=%0d xchg_error=%0d ceded=%0d late_commits=%0d sent=%0d/%0d truncated=%0d/%0d after_deadline=%0d/%0d",
             s, events.size(), contrib_next[s], count_expected[s][14], count_expected[s][12],
             late_expected[s], xsend_counts[s][0][0], xsend_counts[s][1][0], xsend_counts[s][0][1],
             xsend_counts[s][1][1], xsend_counts[s][0][2], xsend_counts[s][1][2]);
    for (int s = 0; s < SECTORS; s++) begin
      lock_late[s].schedule(cycle);
      foreach (lock_late[s].requests[k])
      $display("SUMMARY commit sector=%0d request=%0d scheduled=%0d number=%0d access=%0d swap=%0d late=%0d cfg_id=%0d",
               s, k, lock_late[s].scheduled[k], lock_late[s].target[k], lock_late[s].requests[k],
               lock_late[s].swap_at[k], lock_late[s].late_lock[k] || lock_late[s].late_write[k],
               request_cfg[s][k].cfg_id());
    end
    $display("SUMMARY beats_compared=%0d records=%0d daq_packets=%0d/%0d/%0d commits=%0d cycles=%0d", xout_compared,
             records_checked, daq_next[0], daq_next[1], daq_next[2], commit_lander.size(), cycle);
    for (int s = 0; s < SECTORS; s++)
    if (late_expected[s] != !in_flight)
      fail($sformatf("sector %0d: %0d late commits, the schedule has %0d", s, late_expected[s], !in_flight));
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  endtask

  initial begin
    clk_i = 0;
    rst_ni = 1;
    pretrigger = 0;
    pretrigger_evnum = '0;
    l1a = 0;
    l1r = 0;
    l2a = 0;
    l2r = 0;
    l1_evnum = '0;
    l2_evnum = '0;
    merger_tready = 1;
    daq_tready = 1;
    in_reset = 1;
    cycle = 0;
    errors = 0;
    xout_compared = 0;
    xout_queued = 0;
    xchg_error_open = 0;
    records_checked = 0;
    neighbours = 0;
    outer_beats = 0;
    commit_event = -1;
    commit_written = 0;
    commit_index = -1;
    overlapped = 0;
    read_policy();
    for (int s = 0; s < SECTORS; s++) begin
      link_valid[s] = '0;
      link_data[s] = '0;
      link_parity[s] = '0;
      psel[s] = 0;
      penable[s] = 0;
      pwrite[s] = 0;
      paddr[s] = '0;
      pwdata[s] = '0;
      apb_seen[s] = 0;
      busy_low_run[s] = 0;
      contrib_next[s] = 0;
      merger_next[s] = 0;
      daq_next[s] = 0;
      xin_stepped[s] = -1;
      late_expected[s] = 0;
      models[s] = new(LAYERS, SEGS_PER_LINK);
      shadow[s] = policy_config();
      lock_early[s] = new(-1, 0);
      lock_late[s] = new(LOCK_SLACK, 1);
      for (int n = 0; n < EXCHANGE_EVENT_COUNTERS; n++) count_expected[s][n] = 0;
      for (int j = 0; j < MAX_LINKS; j++) for (int n = 0; n < LINK_COUNTERS; n++) link_counts[s][j][n] = 0;
      for (int j = 0; j < MAX_LINKS; j++) begin
        link_last_planned[s][j] = -1;
        became[s][j] = 0;
        last_word[s][j] = 0;
      end
      for (int side = 0; side < 2; side++) begin
        for (int i = 0; i < MAX_LAYERS; i++) begin
          xlanes[s][side][i] = new(shadow[s], side, i);
          xout_extra[s][side][i] = 0;
          xout_header_cycle[s][side][i] = -1;
          xout_previous_marker[s][side][i] = -1;
        end
        for (int n = 0; n < 3; n++) xsend_counts[s][side][n] = 0;
      end
    end
    for (int side = 0; side < 2; side++) begin
      outer_valid[side] = '0;
      outer_data[side] = '0;
      outer_half[side] = '0;
      outer_parity[side] = '0;
      for (int i = 0; i < MAX_LAYERS; i++) outer_last_planned[side][i] = -1;
    end
    outer_cfg = policy_config();
    outer_cfg.write(ADDR_XCHG_ENABLE, 0);

    verbose = $test$plusargs("verbose");
    in_flight = $test$plusargs("in_flight");
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "heron";
    if (!$value$plusargs("case=%s", case_path)) case_path = "dv/tests/cases/ring_heron.txt";
    void'($urandom(name_hash({"ring/", seed_name})));
    $display("ring of %0d sectors, case %s, seed %s, build LAYERS=%0d SEGS_PER_LINK=%0d EVENTS=%0d",
             SECTORS, case_path, seed_name, LAYERS, SEGS_PER_LINK, EVENTS);
    if (!load(case_path)) $fatal(1, "case file %s not loaded", case_path);
    if (!in_flight && case_events.size() < 6)
      $fatal(1, "the schedule needs six events, the case has %0d", case_events.size());
    if (in_flight && (commit_event < 1 || commit_event >= case_events.size()))
      $fatal(1, "events in flight need the scheduled commit of the case at one of its later events");
    for (int side = 0; side < 2; side++) begin
      neighbour_cfg[side][0] = policy_config();
      foreach (common_writes[n]) neighbour_cfg[side][0].write(common_writes[n].addr, common_writes[n].data);
      foreach (neighbour_writes[side][n])
        neighbour_cfg[side][0].write(neighbour_writes[side][n].addr, neighbour_writes[side][n].data);
      neighbour_cfg[side][1] = config_copy(neighbour_cfg[side][0]);
      foreach (commit_writes[n]) neighbour_cfg[side][1].write(commit_writes[n].addr, commit_writes[n].data);
    end

    // Reset falls before the first clock edge, so the asynchronous resets see an edge
    #0.5 rst_ni = 0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1;
    repeat (2) @(negedge clk_i);
    in_reset = 0;
    configure();
    if (in_flight) run_in_flight();
    else run_events();
    drain();
    finish();
  end

  initial begin
    #2_000_000;
    $fatal(1, "watchdog: the ring ran for 1000000 cycles");
  end

endmodule
