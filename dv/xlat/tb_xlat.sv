module tb_xlat #(
    parameter int LAYERS = 6,
    parameter int SEGS_PER_LINK = 64,
    parameter int EVENTS = 16
);

  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
  import tt_track_xchg_model_pkg::*;
  import tt_tb_pkg::*;

  localparam int LINKS = 2 * LAYERS;
  localparam int PER_LINK = SEGS_PER_LINK < 32 ? SEGS_PER_LINK : 32;
  localparam int BAND = edge_segs(LAYERS);  // EDGE_SEGS of the build
  localparam int CLUSTERS = 2 * PER_LINK + 2 * BAND;
  localparam int FORWARD = 5 + BAND;  // D_FWD
  localparam int LIMIT = 192;
  localparam int SPACING = 90;  // y steps between cluster centres
  localparam int TIGHT = 7;  // the same, in the events with crowded windows
  localparam int FIRST_Y = -4000;
  localparam int WINDOW = 10;  // DY and DA of every layer
  localparam int MAX_ERRORS = 25;

  // DUT SIGNALS
  logic                   clk_i;
  logic                   rst_ni;
  logic [LINKS-1:0]       link_valid;
  logic [LINKS-1:0][31:0] link_data;
  logic [LINKS-1:0]       link_parity;
  logic                   pretrigger;
  logic [     23:0]       pretrigger_evnum;
  logic                   l1a;
  logic                   l1r;
  logic [     23:0]       l1_evnum;
  logic                   l2a;
  logic                   l2r;
  logic [     23:0]       l2_evnum;
  logic                   busy;
  logic                   contrib_valid;
  logic [     63:0]       contrib_data;
  logic                   merger_tvalid;
  logic                   merger_tready;
  logic [     63:0]       merger_tdata;
  logic                   merger_tlast;
  logic                   daq_tvalid;
  logic                   daq_tready;
  logic [     63:0]       daq_tdata;
  logic                   daq_tlast;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [     15:0]       paddr;
  logic [     31:0]       pwdata;
  logic [     31:0]       prdata;
  logic                   pready;
  logic                   pslverr;
  logic [1:0][LAYERS-1:0]       xout_valid;  // [0] lower, [1] upper neighbour
  logic [1:0][LAYERS-1:0][31:0] xout_data;
  logic [1:0][LAYERS-1:0]       xout_half;
  logic [1:0][LAYERS-1:0]       xout_parity;
  logic [1:0][LAYERS-1:0]       xin_valid;
  logic [1:0][LAYERS-1:0][31:0] xin_data;
  logic [1:0][LAYERS-1:0]       xin_half;
  logic [1:0][LAYERS-1:0]       xin_parity;

  tt_top #(
      .LAYERS(LAYERS),
      .SEGS_PER_LINK(SEGS_PER_LINK),
      .EVENTS(EVENTS)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_valid_i(link_valid),
      .link_data_i(link_data),
      .link_parity_i(link_parity),
      .xout_lo_valid_o(xout_valid[0]),
      .xout_lo_data_o(xout_data[0]),
      .xout_lo_half_o(xout_half[0]),
      .xout_lo_parity_o(xout_parity[0]),
      .xout_hi_valid_o(xout_valid[1]),
      .xout_hi_data_o(xout_data[1]),
      .xout_hi_half_o(xout_half[1]),
      .xout_hi_parity_o(xout_parity[1]),
      .xin_lo_valid_i(xin_valid[0]),
      .xin_lo_data_i(xin_data[0]),
      .xin_lo_half_i(xin_half[0]),
      .xin_lo_parity_i(xin_parity[0]),
      .xin_hi_valid_i(xin_valid[1]),
      .xin_hi_data_i(xin_data[1]),
      .xin_hi_half_i(xin_half[1]),
      .xin_hi_parity_i(xin_parity[1]),
      .pretrigger_i(pretrigger),
      .pretrigger_evnum_i(pretrigger_evnum),
      .l1a_i(l1a),
      .l1r_i(l1r),
      .l1_evnum_i(l1_evnum),
      .l2a_i(l2a),
      .l2r_i(l2r),
      .l2_evnum_i(l2_evnum),
      .busy_o(busy),
      .contrib_valid_o(contrib_valid),
      .contrib_data_o(contrib_data),
      .merger_tvalid_o(merger_tvalid),
      .merger_tready_i(merger_tready),
      .merger_tdata_o(merger_tdata),
      .merger_tlast_o(merger_tlast),
      .daq_tvalid_o(daq_tvalid),
      .daq_tready_i(daq_tready),
      .daq_tdata_o(daq_tdata),
      .daq_tlast_o(daq_tlast),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(4'hF),
      .pprot_i(3'd0),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr)
  );

  always #1 clk_i = ~clk_i;

  // TESTBENCH STATE
  typedef struct {
    logic [31:0] data;
    logic parity;
    longint cycle;
  } xlat_word_t;

  string seed_name;
  int errors;
  longint cycle;
  bit apb_completed;
  bit apb_error;
  logic [31:0] apb_rdata;
  tt_xchg_config cfg;
  tt_track_xchg_model model;
  tt_tb_generator generator;

  // event in flight, one at a time
  int unsigned evnum;
  longint pre_cycle;
  longint l1_cycle;
  longint l2_cycle;
  longint neighbour_last[2];  // last front-end word of each neighbour
  xlat_word_t link_plan[MAX_LINKS][$];
  tt_lane_beat_t xin_plan[2][MAX_LAYERS][$];
  tt_lane_beat_t xin_sent[2][MAX_LAYERS][$];
  logic [31:0] words[MAX_LINKS][$];
  logic parity[MAX_LINKS][$];
  longint word_cycles[MAX_LINKS][$];
  longint close_cycle[MAX_LINKS];
  tt_lane_beat_t xout_seen[2][MAX_LAYERS][$];
  bit contrib_seen;
  logic [63:0] contrib;
  longint contrib_cycle;
  logic [63:0] merger_beats[$];
  logic [63:0] daq_beats[$];
  bit merger_done;
  bit daq_done;
  int merger_missing;  // packets the next merger header must count as dropped

  // totals
  int worst;
  int worst_event;
  int spec_worst;
  int checked;
  int candidates;
  int tracks;
  int ceded;
  int imported;
  int truncated;
  int unsigned receive_counts[2][XCHG_SIDE_COUNTERS];
  int unsigned send_counts[2][3];
  int unsigned event_counts[EXCHANGE_EVENT_COUNTERS];
  int dropped;

  // REPORTING
  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR event %0d (seed %s): %s", cycle, evnum, seed_name, message);
    $fflush();
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // MONITOR
  always @(posedge clk_i) begin
    cycle++;
    if (psel && penable && pready) begin
      apb_completed = 1;
      apb_error = pslverr;
      apb_rdata = prdata;
    end
    for (int j = 0; j < LINKS; j++)
      if (link_valid[j]) begin
        words[j].push_back(link_data[j]);
        parity[j].push_back(link_parity[j]);
        word_cycles[j].push_back(cycle);
        if (is_marker(link_data[j])) close_cycle[j] = cycle;
      end
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LAYERS; i++)
        if (xout_valid[s][i])
          xout_seen[s][i].push_back('{xout_data[s][i], xout_half[s][i], xout_parity[s][i], cycle});
    if (contrib_valid) begin
      if (contrib_seen) fail($sformatf("second contribution word %016h", contrib_data));
      contrib_seen = 1;
      contrib = contrib_data;
      contrib_cycle = cycle;
    end
    if (merger_tvalid && merger_tready) begin
      if (merger_done) fail($sformatf("merger beat %016h after the packet of the event", merger_tdata));
      merger_beats.push_back(merger_tdata);
      if (merger_tlast) merger_done = 1;
    end
    if (daq_tvalid && daq_tready) begin
      if (daq_done) fail($sformatf("DAQ beat %016h after the packet of the event", daq_tdata));
      daq_beats.push_back(daq_tdata);
      if (daq_tlast) daq_done = 1;
    end
  end

  // DRIVERS
  // Everything is planned by cycle number and driven at the falling edge before that cycle.
  always @(negedge clk_i) begin
    automatic longint next = cycle + 1;
    pretrigger = next == pre_cycle;
    pretrigger_evnum = pretrigger ? evnum[23:0] : 24'($urandom);
    l1a = next == l1_cycle;
    l1r = 0;
    l1_evnum = l1a ? evnum[23:0] : 24'($urandom);
    l2a = next == l2_cycle;
    l2r = 0;
    l2_evnum = l2a ? evnum[23:0] : 24'($urandom);
    for (int j = 0; j < LINKS; j++) begin
      link_valid[j]  = 1'b0;
      link_data[j]   = $urandom;
      link_parity[j] = 1'($urandom);
      if (link_plan[j].size() > 0 && link_plan[j][0].cycle == next) begin
        automatic xlat_word_t item = link_plan[j].pop_front();
        link_valid[j]  = 1'b1;
        link_data[j]   = item.data;
        link_parity[j] = item.parity;
      end
    end
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LAYERS; i++) begin
        xin_valid[s][i]  = 1'b0;
        xin_data[s][i]   = $urandom;
        xin_half[s][i]   = 1'($urandom);
        xin_parity[s][i] = 1'($urandom);
        if (xin_plan[s][i].size() > 0 && xin_plan[s][i][0].cycle == next) begin
          automatic tt_lane_beat_t beat = xin_plan[s][i].pop_front();
          xin_valid[s][i]  = 1'b1;
          xin_data[s][i]   = beat.data;
          xin_half[s][i]   = beat.half;
          xin_parity[s][i] = beat.parity;
        end
      end
  end

  // APB MASTER
  // Called at a falling edge, returns at the falling edge after the access phase.
  task automatic apb_access(bit write, int unsigned addr, logic [31:0] data,
                            output logic [31:0] rdata);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = 16'(addr);
    pwdata = data;
    @(negedge clk_i);
    penable = 1;
    apb_completed = 0;
    do @(negedge clk_i); while (!apb_completed);
    if (apb_error) fail($sformatf("PSLVERR at %04h", addr));
    rdata = apb_rdata;
    psel = 0;
    penable = 0;
    pwrite = 0;
    @(negedge clk_i);
  endtask

  task automatic apb_write(int unsigned addr, logic [31:0] data);
    logic [31:0] unused;
    apb_access(1, addr, data, unused);
    cfg.write(addr, data);
  endtask

  // CONFIGURATION
  // Pad row 0 joins channel 0 with subchannel 0 only, and zero projection constants make yproj
  // equal to y and alpha equal to the deflection, so every cluster lands in one stream per layer.
  function automatic int edge_low();
    return FIRST_Y + SPACING * (2 * BAND - 1) + 30;
  endfunction

  function automatic int edge_high();
    return FIRST_Y + SPACING * (CLUSTERS - 2 * BAND) - 30;
  endfunction

  task automatic configure();
    tt_apb_write_t writes[$];
    generator.make_config(writes, 7, 32'hFFFF, 0);
    generator.add(writes, ADDR_TIMEOUT, 256);
    generator.add(writes, ADDR_EVENT_LIMIT, 4096);
    generator.add(writes, ADDR_BUDGET, LIMIT);
    generator.add(writes, ADDR_XCHG_ENABLE, 4'hF);
    generator.add(writes, ADDR_XCHG_DEADLINE, 1024);
    for (int i = 0; i < LAYERS; i++) begin
      generator.add(writes, ADDR_PROJ + 4 * i, 0);
      generator.add(writes, ADDR_WINDOW + 4 * i, {4'd0, 12'(WINDOW), 4'd0, 12'(WINDOW)});
      generator.add(writes, ADDR_EDGE + 4 * i, {2'b00, 14'(edge_high()), 2'b00, 14'(edge_low())});
      for (int side = 0; side < 2; side++) begin
        // A power-of-two multiplier keeps the transform exact, so an import can be aimed at a
        // cluster of this sector.
        int k = int'(urange(8, 12));
        int a = (side == SIDE_LOWER ? -5000 : 5000) + int'(urange(0, 40)) - 20;
        int c = int'(urange(0, 12)) - 6;
        generator.add(writes, ADDR_XFORM_OFS + 64 * side + 8 * i, {8'd0, 8'(c), 2'b00, 14'(a)});
        generator.add(writes, ADDR_XFORM_MUL + 64 * side + 8 * i, {12'd0, 4'(k), 16'(1 << k)});
      end
    end
    @(negedge clk_i);
    foreach (writes[n]) apb_write(writes[n].addr, writes[n].data);
    apb_write(ADDR_COMMIT, 1);
    repeat (10) @(negedge clk_i);
  endtask

  // STIMULUS
  // Cluster k has one entry per layer. The first and last 2 * BAND clusters lie in the lower and
  // upper band, and on each layer half of them take their entry from the neighbour, so every layer
  // forwards and imports exactly BAND words per side. The reference layers of lanes 0 to 2 sit at
  // a window corner, so every lane finds a candidate in every cluster. A pitch below the window
  // puts several clusters into every window.
  function automatic int centre(int k, int pitch);
    if (k < 2 * BAND) return FIRST_Y + pitch * k;
    if (k < CLUSTERS - 2 * BAND) return edge_low() + 60 + pitch * (k - 2 * BAND);
    return edge_high() + 30 + pitch * (k - CLUSTERS + 2 * BAND);
  endfunction

  function automatic void cluster_point(int k, int pitch, int layer, int centre_alpha,
                                        output int y, output int alpha);
    int lane_dy[3] = '{-8, 8, -8};
    int lane_da[3] = '{-8, 8, 8};
    y = centre(k, pitch);
    alpha = centre_alpha;
    foreach (generator.lanes[l])
      if (generator.lanes[l] == layer && l < 3) begin
        y += lane_dy[l];
        alpha += lane_da[l];
      end
  endfunction

  function automatic int last_plain_layer();
    for (int i = LAYERS - 1; i > 0; i--) begin
      bit reference = 0;
      foreach (generator.lanes[l]) if (generator.lanes[l] == i) reference = 1;
      if (!reference) return i;
    end
    return 0;
  endfunction

  function automatic logic [31:0] import_word(int side, int layer, int y, int alpha);
    int raw_y = y - int'(cfg.xform_a(side, layer));
    int defl = alpha - int'(cfg.xform_c(side, layer));
    logic [31:0] word;
    if (side == SIDE_LOWER ? (raw_y < 0 || raw_y > 4095) : (raw_y < -4096 || raw_y > -1))
      $fatal(1, "import of layer %0d side %0d at y' %0d is outside the neighbour's half", layer,
             side, y);
    word = make_segment(int'(urange(20, 200)), 0, defl, raw_y);
    word[12] = 1'b0;
    return word;
  endfunction

  // Overfull events move a few middle entries into the bands, between two clusters, so the
  // forwarding cuts at BAND words and the words after the cut leave this block's tracking.
  // The neighbours' last front-end words are placed relative to the block's own last input.
  // With most_kept, the lower band has clusters of local hits only and of imports only, and every
  // upper cluster has as many imports as local entries, which keeps more tracks at four layers.
  // With turn, the middle entries of one layer that is not a reference layer all lie in the gap
  // after the first middle cluster, so the finder steps over them while its reference holds.
  task automatic plan_event(int number, int pitch, int extra, bit most_kept, bit turn,
                            int delta_lower, int delta_upper);
    logic [31:0] local_words[MAX_LAYERS][$];
    logic [31:0] imports[2][MAX_LAYERS][$];
    int alphas[CLUSTERS];
    longint last_local = 0;
    int turn_layer = last_plain_layer();
    foreach (alphas[k]) alphas[k] = int'(urange(0, 60)) - 30;

    for (int i = 0; i < LAYERS; i++) begin
      int order[$];
      int moved[$];
      for (int side = 0; side < 2; side++) begin
        int first = side == SIDE_LOWER ? 0 : CLUSTERS - 2 * BAND;
        int picks[$];
        for (int n = 0; n < 2 * BAND; n++) picks.push_back(first + n);
        if (!most_kept) picks.shuffle();
        else if (side == SIDE_UPPER) picks.sort() with ((item + i) % 2);
        for (int n = 0; n < 2 * BAND; n++) begin
          int y, alpha;
          bit imported = most_kept && side == SIDE_LOWER ? n >= BAND : n < BAND;
          cluster_point(picks[n], pitch, i, alphas[picks[n]], y, alpha);
          if (imported) imports[side][i].push_back(import_word(side, i, y, alpha));
          else local_words[i].push_back(make_segment(int'(urange(20, 200)), 0, alpha, y));
        end
      end
      for (int k = 2 * BAND; k < CLUSTERS - 2 * BAND; k++) order.push_back(k);
      order.shuffle();
      for (int n = 0; n < 2 * extra && n < order.size(); n++) moved.push_back(order[n]);
      foreach (order[n]) begin
        int y, alpha;
        cluster_point(order[n], pitch, i, alphas[order[n]], y, alpha);
        if (n < moved.size()) begin
          int k = n % 2 == 0 ? int'(urange(0, 2 * BAND - 2)) : int'(urange(CLUSTERS - 2 * BAND, CLUSTERS - 2));
          y = centre(k, pitch) + pitch / 2;
        end else if (turn && i == turn_layer) y = centre(2 * BAND, pitch) + 20 + n % 50;
        local_words[i].push_back(make_segment(int'(urange(20, 200)), 0, alpha, y));
      end
      local_words[i].shuffle();
    end

    evnum = number;
    pre_cycle = cycle + 2;
    l1_cycle = pre_cycle + 60;
    l2_cycle = pre_cycle + 130;
    for (int j = 0; j < LINKS; j++) begin
      longint at = pre_cycle + 2 + int'(urange(0, 2));
      link_plan[j].delete();
      for (int n = 0; n < PER_LINK; n++) begin
        logic [31:0] w = local_words[j/2][2*n+j%2];
        link_plan[j].push_back('{w, ~^w, at});
        at++;
      end
      link_plan[j].push_back('{make_marker(PER_LINK), ~^make_marker(PER_LINK), at});
      if (at > last_local) last_local = at;
    end

    // Each neighbour's last front-end word is at neighbour_last, and its edge words were at its
    // ports in the cycles before, so the last data beat leaves D_FWD after neighbour_last.
    neighbour_last[0] = last_local + delta_lower;
    neighbour_last[1] = last_local + delta_upper;
    for (int side = 0; side < 2; side++)
      for (int i = 0; i < LAYERS; i++) begin
        longint data_at = neighbour_last[side] + FORWARD - BAND + 1;
        logic [31:0] header = header_word(number);
        logic [31:0] marker = marker_word(BAND, 0, 0, 0, 0, cfg.cfg_id());
        xin_plan[side][i].delete();
        xin_plan[side][i].push_back('{header, 1'b0, beat_parity(header, 1'b0), pre_cycle + urange(0, 3)});
        imports[side][i].shuffle();
        foreach (imports[side][i][n]) begin
          logic half = 1'($urandom);
          xin_plan[side][i].push_back('{imports[side][i][n], half, beat_parity(imports[side][i][n], half),
                                         data_at + n});
        end
        xin_plan[side][i].push_back('{marker, 1'b0, beat_parity(marker, 1'b0),
                                       neighbour_last[side] + FORWARD + 1});
        xin_sent[side][i] = xin_plan[side][i];
      end

    for (int j = 0; j < LINKS; j++) begin
      words[j].delete();
      parity[j].delete();
      word_cycles[j].delete();
      close_cycle[j] = -1;
    end
    for (int s = 0; s < 2; s++) for (int i = 0; i < LAYERS; i++) xout_seen[s][i].delete();
    contrib_seen = 0;
    merger_beats.delete();
    daq_beats.delete();
    merger_done = 0;
    daq_done = 0;
  endtask

  // CHECKS
  function automatic void check_outputs(tt_xchg_output out[2]);
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LAYERS; i++) begin
        int data_beats = 0;
        if (xout_seen[s][i].size() != out[s].lanes[i].size())
          fail($sformatf("output %0d lane %0d sent %0d beats, the model %0d", s, i,
                         xout_seen[s][i].size(), out[s].lanes[i].size()));
        foreach (out[s].lanes[i][b]) begin
          tt_xchg_beat_t want = out[s].lanes[i][b];
          tt_lane_beat_t seen;
          if (b >= xout_seen[s][i].size()) break;
          seen = xout_seen[s][i][b];
          if ({seen.data, seen.half, seen.parity} !== {want.data, want.half, want.parity})
            fail($sformatf("output %0d lane %0d beat %0d: %08h half %0d parity %0d, expected %08h half %0d parity %0d",
                           s, i, b, seen.data, seen.half, seen.parity, want.data, want.half, want.parity));
          if (seen.cycle > want.latest)
            fail($sformatf("output %0d lane %0d beat %0d left in cycle %0d, bound %0d", s, i, b,
                           seen.cycle, want.latest));
          if (want.link >= 0) begin
            data_beats++;
            if (seen.cycle <= word_cycles[want.link][want.index])
              fail($sformatf("output %0d lane %0d beat %0d left before its word", s, i, b));
          end
        end
        if (data_beats != BAND)
          fail($sformatf("output %0d lane %0d forwards %0d words, the pattern needs %0d", s, i,
                         data_beats, BAND));
      end
  endfunction

  task automatic check_event();
    tt_event_input input_data = new();
    tt_xchg_event xev = new();
    tt_xchg_result x;
    tt_xchg_port_t port[$];
    logic [63:0] mask = ~(64'd1 << 49);
    logic [63:0] prefix[$];
    logic [63:0] suffix[$];
    longint last_local = pre_cycle;
    longint ring_last;
    longint spec_last;
    int latency;
    int spec_latency;
    int event_ceded;
    string problem;

    input_data.evnum = evnum;
    input_data.cfg = cfg;
    input_data.processed = !contrib[53];
    input_data.slotted = !contrib[52];
    input_data.late_commit = 0;
    for (int j = 0; j < LINKS; j++) begin
      input_data.words[j] = words[j];
      input_data.parity[j] = parity[j];
      input_data.timer_close[j] = 0;
      foreach (words[j][n]) port.push_back('{j, word_cycles[j][n], words[j][n], parity[j][n]});
      if (close_cycle[j] < 0) fail($sformatf("link %0d did not close the event", j));
      if (close_cycle[j] > last_local) last_local = close_cycle[j];
    end
    if (contrib[53] || contrib[52]) fail($sformatf("contribution %016h: not processed or no slot", contrib));

    // Outputs, and the receiver lanes on the beats the neighbour models sent
    spec_last = last_local;
    for (int s = 0; s < 2; s++) begin
      xev.out[s] = send(cfg, SEGS_PER_LINK, s, evnum, !contrib[53], pre_cycle, last_local, port);
      send_counts[s][0] += xev.out[s].sent;
      send_counts[s][1] += xev.out[s].left_truncated;
      send_counts[s][2] += xev.out[s].left_deadline;
      truncated += xev.out[s].left_truncated;
      for (int i = 0; i < LAYERS; i++) begin
        tt_xchg_lane lane = new(cfg, s, i);
        tt_xchg_beat_t beats[$];
        longint cycles[$];
        foreach (xin_sent[s][i][n]) begin
          beats.push_back('{xin_sent[s][i][n].data, xin_sent[s][i][n].half, xin_sent[s][i][n].parity,
                            xin_sent[s][i][n].cycle, -1, -1});
          cycles.push_back(xin_sent[s][i][n].cycle);
        end
        lane.await_event(evnum, pre_cycle, EVENTS, cfg.cfg_id());
        lane.run(beats, cycles);
        xev.imports[s][i] = lane.imports;
        imported += lane.imports.size();
        if (lane.imports.size() != BAND)
          fail($sformatf("input %0d lane %0d imports %0d words in the model, the pattern needs %0d", s, i,
                         lane.imports.size(), BAND));
        foreach (lane.closed[n]) begin
          xev.closes[s].push_back(lane.closed[n]);
          if (lane.closed[n].cycle > spec_last) spec_last = lane.closed[n].cycle;
        end
        foreach (lane.counters[n]) receive_counts[s][n] += lane.counters[n];
      end
    end
    check_outputs(xev.out);

    x = model.run_exchange(input_data, xev);
    candidates += x.candidates;
    tracks += x.survivors;
    event_counts[7] += int'(contrib[49]);
    event_counts[8] += int'(contrib[48]);
    event_counts[12] += x.ceded;
    event_counts[14] += int'(contrib[CONTRIB_XCHG_ERROR]);
    event_ceded = x.ceded;
    ceded += x.ceded;

    if ((contrib & mask) !== (x.contrib & mask))
      fail($sformatf("contribution %016h, model %016h (late bit ignored)", contrib, x.contrib));

    // Latency from the last front-end word of the block or of either neighbour
    ring_last = last_local;
    for (int s = 0; s < 2; s++) if (neighbour_last[s] > ring_last) ring_last = neighbour_last[s];
    latency = int'(contrib_cycle - ring_last);
    spec_latency = int'(contrib_cycle - spec_last);
    if (contrib[49] != (spec_latency > LIMIT))
      fail($sformatf("late flag %0d with %0d cycles from the last link or lane close", contrib[49],
                     spec_latency));
    if (latency > LIMIT)
      fail($sformatf("decision %0d cycles after the last front-end word of the three sectors, limit %0d",
                     latency, LIMIT));
    if (latency > worst) begin
      worst = latency;
      worst_event = int'(evnum);
    end
    if (spec_latency > spec_worst) spec_worst = spec_latency;
    checked++;

    // The merger takes a beat in every cycle, so no packet may be dropped.
    if (!merger_done) begin
      fail($sformatf("no merger packet without backpressure, the model has %0d tracks in a packet of %0d beats",
                     x.survivors, x.survivors + 3));
      merger_missing++;
      dropped++;
    end else begin
      logic [63:0] header = merger_beats[0];
      if (int'(header[61:54]) != merger_missing)
        fail($sformatf("merger header %016h counts %0d dropped packets, %0d were missing", header,
                       header[61:54], merger_missing));
      merger_missing = 0;
      header[61:54] = '0;
      merger_beats[0] = header;
      prefix.push_back(x.merger_header);
      suffix.push_back(contrib);
      suffix.push_back(x.merger_summary);
      problem = compare_packet(merger_beats, prefix, x.records, suffix);
      if (problem != "") fail($sformatf("merger packet: %s", problem));
      suffix.delete();
    end
    suffix.push_back(x.daq_trailer);
    problem = compare_packet(daq_beats, x.daq_prefix, x.records, suffix);
    if (problem != "") fail($sformatf("DAQ packet: %s", problem));

    $display("event %0d: %0d candidates, %0d tracks, %0d ceded, %0d words truncated, latency %0d cycles (%0d from the last close)",
             evnum, x.candidates, x.survivors, event_ceded,
             xev.out[0].left_truncated + xev.out[1].left_truncated, latency, spec_latency);
  endtask

  task automatic check_counters();
    event_counts[0] = checked;
    event_counts[9] = dropped;
    event_counts[10] = checked;
    for (int n = 0; n < EXCHANGE_EVENT_COUNTERS; n++) begin
      logic [31:0] value;
      @(negedge clk_i);
      apb_access(0, ADDR_EVENT_COUNTERS + 4 * n, 0, value);
      if (value != event_counts[n])
        fail($sformatf("event counter %0d reads %0d, expected %0d", n, value, event_counts[n]));
    end
    for (int s = 0; s < 2; s++)
      for (int n = 0; n < XCHG_SIDE_COUNTERS; n++) begin
        logic [31:0] value;
        int unsigned expected = receive_counts[s][n];
        if (n >= XCNT_SENT && n <= XCNT_LEFT_DEADLINE) expected = send_counts[s][n-XCNT_SENT];
        @(negedge clk_i);
        apb_access(0, ADDR_XCHG_COUNTERS + 64 * s + 4 * n, 0, value);
        if (value != expected)
          fail($sformatf("exchange counter %0d of side %0d reads %0d, expected %0d", n, s, value, expected));
      end
  endtask

  // TEST
  task automatic run_events(int count);
    int deltas[4][2] = '{'{0, 0}, '{7, 0}, '{0, 7}, '{-12, -12}};
    for (int e = 0; e < count; e++) begin
      int limit = 5000;
      int busy_low = 0;
      while (busy_low < 3) begin
        @(negedge clk_i);
        busy_low = busy ? 0 : busy_low + 1;
      end
      @(posedge clk_i);
      #0.1;
      plan_event(200 + 3 * e, e % 3 == 2 ? TIGHT : SPACING, e % 2 == 1 ? int'(urange(1, 2)) : 0,
                 e % 6 == 4, e % 6 == 1, deltas[e%4][0], deltas[e%4][1]);
      while (limit > 0 && !(contrib_seen && daq_done)) begin
        @(negedge clk_i);
        limit--;
      end
      if (!contrib_seen || !daq_done) begin
        fail($sformatf("contribution %0d, DAQ packet %0d after 5000 cycles", contrib_seen, daq_done));
        continue;
      end
      repeat (200) @(negedge clk_i);
      check_event();
    end
  endtask

  initial begin
    clk_i = 0;
    rst_ni = 1;
    link_valid = '0;
    link_data = '0;
    link_parity = '0;
    pretrigger = 0;
    pretrigger_evnum = '0;
    l1a = 0;
    l1r = 0;
    l1_evnum = '0;
    l2a = 0;
    l2r = 0;
    l2_evnum = '0;
    merger_tready = 1;
    daq_tready = 1;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    xin_valid = '0;
    xin_data = '0;
    xin_half = '0;
    xin_parity = '0;
    cycle = 0;
    errors = 0;
    pre_cycle = -1;
    l1_cycle = -1;
    l2_cycle = -1;
    worst = 0;
    worst_event = -1;
    spec_worst = 0;
    checked = 0;
    candidates = 0;
    tracks = 0;
    ceded = 0;
    imported = 0;
    truncated = 0;
    merger_missing = 0;
    foreach (receive_counts[s, n]) receive_counts[s][n] = 0;
    foreach (send_counts[s, n]) send_counts[s][n] = 0;
    foreach (event_counts[n]) event_counts[n] = 0;
    dropped = 0;
    cfg = new(LAYERS);
    model = new(LAYERS, SEGS_PER_LINK);
    generator = new(LAYERS, SEGS_PER_LINK);
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "oak";
    void'($urandom(name_hash({"xlat/", seed_name})));
    $display("dense-edge latency, seed %s, LAYERS=%0d SEGS_PER_LINK=%0d EVENTS=%0d EDGE_SEGS=%0d",
             seed_name, LAYERS, SEGS_PER_LINK, EVENTS, BAND);

    // Reset falls before the first clock edge, so the asynchronous resets see an edge.
    #0.5 rst_ni = 0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1;
    repeat (5) @(negedge clk_i);
    configure();
    run_events(plusarg_int("events", 12));
    check_counters();

    $display("SUMMARY events=%0d candidates=%0d tracks=%0d ceded=%0d imports=%0d truncated=%0d worst_close=%0d",
             checked, candidates, tracks, ceded, imported, truncated, spec_worst);
    $display("latency worst %0d cycles at %0d layers (event %0d, limit %0d)", worst, LAYERS,
             worst_event, LIMIT);
    if (checked == 0) fail("no event checked");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
