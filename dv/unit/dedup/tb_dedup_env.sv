// Stimulus, survivor model and checks of the duplicate remover for one build.
module tb_dedup_env
  import tt_pkg::*;
  import tb_stream_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT
) (
    input logic enable_i
);

  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned PORTS = tt_ports(BUILD);
  localparam int unsigned LANES = tt_lanes(BUILD);
  localparam int unsigned SLOTS = tt_cand_slots(BUILD);
  localparam int unsigned DEPTH = 2 * SEGS;  // local references of one port and event
  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam int unsigned LIVE_BOUND = tt_links(BUILD) * SEGS / 4;  // with local words only
  // Edge words per layer and side (interface specification, section "Edge capacity")
  localparam int unsigned EDGE = LAYERS == 4 ? 12 : LAYERS == 5 ? 9 : LAYERS == 6 ? 7 :
      LAYERS == 7 ? 5 : 4;
  localparam int unsigned STREAM_DEPTH = 2 * SEGS + 2 * EDGE;
  localparam int unsigned BAND_LIVE_BOUND = (tt_links(BUILD) * SEGS + 2 * LAYERS * EDGE) / 4;
  localparam longint unsigned FinalTimeout = 50_000;
  // The first candidate of an event reaches the remover in this cycle after its ev_open at the
  // earliest (microarchitecture, section "Slot allocation").
  localparam longint unsigned FirstCandidate = 8;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned events_checked;

  initial begin
    clk = 1'b0;
    wait (enable_i);
    forever #1 clk = !clk;
  end

  // DEVICE UNDER TEST
  logic ev_open;
  tt_tag_t ev_tag;
  logic [PORTS-1:0] cand_valid;
  tt_cand_t [PORTS-1:0] cand;
  logic [PORTS-1:0][1:0] bank_ready;
  logic [PORTS-1:0] cand_ready;  // ready of the bank of the offered candidate
  logic [CHANNELS-1:0] event_done;
  logic [CHANNELS-1:0] event_done_bank;
  logic [PORTS-1:0] fit_valid;
  tt_fit_req_t [PORTS-1:0] fit_req;
  logic [1:0][SLOTS-1:0] live;
  logic [1:0][SLOTS-1:0][GEN_W-1:0] gen;
  logic [1:0] survivors_final;

  tt_dedup #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ev_open_i        (ev_open),
      .ev_tag_i         (ev_tag),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_ready_o     (bank_ready),
      .event_done_i     (event_done),
      .event_done_bank_i(event_done_bank),
      .fit_valid_o      (fit_valid),
      .fit_req_o        (fit_req),
      .live_o           (live),
      .gen_o            (gen),
      .final_o          (survivors_final)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_ready
    assign cand_ready[port] = bank_ready[port][cand[port].be_bank];
  end

  // RANDOM NUMBERS
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return range == 0 ? 0 : int'(64'(rng_state[62:31]) % 64'(range));
  endfunction

  function automatic int rnd_between(int low, int high);
    return low + int'(rnd(int'(high - low + 1)));
  endfunction

  // SURVIVOR RULE MODEL
  function automatic int ref_layer(int lane);
    return int'(tt_ref_layer(BUILD, lane));
  endfunction

  function automatic int hit_count(tt_cand_t c);
    int hits;
    hits = 0;
    for (int layer = 0; layer < int'(LAYERS); layer++) hits += int'(c.mask[layer]);
    return hits;
  endfunction

  // Group of the reference in ring order: lower imports, local words forwarded to the lower
  // neighbour, local words not forwarded, local words forwarded to the upper neighbour, upper
  // imports
  function automatic int ref_group(tt_cand_t c);
    tt_segid_t reference;
    reference = c.segid[ref_layer(int'(c.lane))];
    if (reference.source == SOURCE_LOWER) return 0;
    if (reference.source == SOURCE_UPPER) return 4;
    if (c.ref_fwd.side == FWD_LOWER) return 1;
    if (c.ref_fwd.side == FWD_UPPER) return 3;
    return 2;
  endfunction

  // True when x ranks above y: more layers, lower channel, lower lane, lower reference position.
  // Imports are placed by index and forwarded words by forwarding number, the other words by
  // stream key.
  function automatic bit ranks_above(tt_cand_t x, tt_cand_t y);
    tt_segid_t x_ref;
    tt_segid_t y_ref;
    if (hit_count(x) != hit_count(y)) return hit_count(x) > hit_count(y);
    if (x.channel != y.channel) return x.channel < y.channel;
    if (x.lane != y.lane) return x.lane < y.lane;
    if (ref_group(x) != ref_group(y)) return ref_group(x) < ref_group(y);
    x_ref = x.segid[ref_layer(int'(x.lane))];
    y_ref = y.segid[ref_layer(int'(y.lane))];
    case (ref_group(x))
      0, 4: return x_ref.index < y_ref.index;
      1, 3: return x.ref_fwd.number < y.ref_fwd.number;
      default: ;
    endcase
    if (x.ref_sub != y.ref_sub) return x.ref_sub < y.ref_sub;
    if (x.ref_yproj != y.ref_yproj) return $signed(x.ref_yproj) < $signed(y.ref_yproj);
    if (x_ref.source != y_ref.source) return x_ref.source < y_ref.source;
    return x_ref.index < y_ref.index;
  endfunction

  function automatic bit shares(tt_cand_t x, tt_cand_t y);
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      if (x.mask[layer] && y.mask[layer] && x.segid[layer] == y.segid[layer]) return 1;
    end
    return 0;
  endfunction

  function automatic int cand_port(tt_cand_t c);
    return int'(c.channel) * int'(LANES) + int'(c.lane);
  endfunction

  function automatic string cand_key(tt_cand_t c);
    return $sformatf("%h", c);
  endfunction

  // EVENT RECORDS
  typedef tt_cand_t cand_list_t[$];

  typedef struct {
    int              port;
    longint unsigned cycle;
    tt_fit_req_t     req;
  } fit_record_t;

  cand_list_t event_cands[2];
  longint unsigned accept_cycle[2][string];
  fit_record_t fits[2][$];
  longint unsigned first_accept[2];
  longint unsigned last_accept[2];
  longint unsigned stall_cycles;

  initial
    forever begin
      @(posedge clk);
      if (enable_i && rst_n) begin
        for (int port = 0; port < int'(PORTS); port++) begin
          if (cand_valid[port] && cand_ready[port]) begin
            tt_cand_t c;
            string key;
            c   = cand[port];
            key = cand_key(c);
            if (accept_cycle[c.be_bank].exists(key)) begin
              $error("port %0d: candidate accepted twice", port);
              errors++;
            end
            accept_cycle[c.be_bank][key] = cycle;
            if (accept_cycle[c.be_bank].num() == 1) first_accept[c.be_bank] = cycle;
            last_accept[c.be_bank] = cycle;
          end
          if (cand_valid[port] && !cand_ready[port]) stall_cycles++;
          if (fit_valid[port]) begin
            fit_record_t record;
            record.port  = port;
            record.cycle = cycle;
            record.req   = fit_req[port];
            fits[fit_req[port].cand.be_bank].push_back(record);
          end
        end
      end
      cycle++;
    end

  // PORT AND CHANNEL DRIVERS
  typedef struct {
    bit              is_end;
    bit              bank;
    int              gap;
    longint unsigned not_before;
    tt_cand_t        cand;
  } item_t;

  item_t port_queue[PORTS][$];
  bit port_ended[2][PORTS];

  task automatic drive_port(int port);
    forever begin
      item_t item;
      @(negedge clk);
      cand_valid[port] = 1'b0;
      cand[port] = tt_cand_t'({rnd(1 << 30), rnd(1 << 30), rnd(1 << 30), rnd(1 << 30)});
      if (port_queue[port].size() == 0) continue;
      item = port_queue[port].pop_front();
      repeat (item.gap) @(negedge clk);
      while (cycle < item.not_before) @(negedge clk);
      if (item.is_end) begin
        port_ended[item.bank][port] = 1;
        continue;
      end
      cand_valid[port] = 1'b1;
      cand[port] = item.cand;
      forever begin
        @(posedge clk);
        if (cand_ready[port]) break;
      end
    end
  endtask

  // A channel reports the end of an event once every lane of it has ended.
  task automatic drive_channel(int channel);
    forever begin
      @(negedge clk);
      event_done[channel] = 1'b0;
      for (int bank = 0; bank < 2; bank++) begin
        bit all_ended;
        all_ended = 1;
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (!port_ended[bank][channel*int'(LANES)+lane]) all_ended = 0;
        end
        if (all_ended && !event_done[channel]) begin
          for (int lane = 0; lane < int'(LANES); lane++) begin
            port_ended[bank][channel*int'(LANES)+lane] = 0;
          end
          event_done[channel] = 1'b1;
          event_done_bank[channel] = 1'(bank);
        end
      end
    end
  endtask

  for (genvar port = 0; port < PORTS; port++) begin : g_port_driver
    initial begin
      cand_valid[port] = 1'b0;
      cand[port] = '0;
      wait (enable_i);
      @(posedge rst_n);
      drive_port(port);
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_driver
    initial begin
      event_done[channel] = 1'b0;
      event_done_bank[channel] = 1'b0;
      wait (enable_i);
      @(posedge rst_n);
      drive_channel(channel);
    end
  end

  // EVENT CONTROL
  int next_yproj[2][PORTS];
  int next_sub[2][PORTS];
  // Candidates of a bank wait for this cycle when the test keeps the front end's timing.
  longint unsigned bank_start[2];

  function automatic void new_records(bit bank);
    event_cands[bank].delete();
    accept_cycle[bank].delete();
    fits[bank].delete();
    for (int port = 0; port < int'(PORTS); port++) begin
      next_yproj[bank][port] = -8000;
      next_sub[bank][port]   = 0;
    end
  endfunction

  function automatic void drive_open(bit bank);
    ev_open = 1'b1;
    ev_tag = tt_tag_t'(rnd(1 << 30));
    ev_tag.processed = 1'b1;
    ev_tag.be_bank = bank;
  endfunction

  task automatic open_event(bit bank);
    @(negedge clk);
    drive_open(bank);
    bank_start[bank] = 0;
    @(negedge clk);
    ev_open = 1'b0;
    new_records(bank);
  endtask

  // The same with the earliest first candidate of the front end
  task automatic open_event_timed(bit bank);
    @(negedge clk);
    drive_open(bank);
    bank_start[bank] = cycle + FirstCandidate;
    @(negedge clk);
    ev_open = 1'b0;
    new_records(bank);
  endtask

  // An event that is not processed leaves both banks alone.
  task automatic open_unprocessed();
    @(negedge clk);
    ev_open = 1'b1;
    ev_tag = tt_tag_t'(rnd(1 << 30));
    ev_tag.processed = 1'b0;
    @(negedge clk);
    ev_open = 1'b0;
  endtask

  // A candidate of a port with the given mask. Its reference key rises with every call for the
  // port and bank, as the lane reports them, because the subchannel never falls and y rises.
  function automatic tt_cand_t new_cand(bit bank, int port, logic [MAX_LAYERS-1:0] mask);
    tt_cand_t c;
    c = '0;
    c.be_bank = bank;
    c.channel = CHANNEL_W'(port / int'(LANES));
    c.lane = LANE_W'(port % int'(LANES));
    c.mask = mask;
    if (rnd(8) == 0 && next_sub[bank][port] < 7) next_sub[bank][port]++;
    c.ref_sub   = SUB_W'(next_sub[bank][port]);
    c.ref_yproj = YPROJ_W'(next_yproj[bank][port]);
    next_yproj[bank][port] += rnd_between(1, 3);
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      if (mask[layer]) begin
        c.segid[layer] = '{source: tt_source_e'(2'(rnd(2))), index: INDEX_W'(rnd(SEGS))};
      end
    end
    return c;
  endfunction

  function automatic logic [MAX_LAYERS-1:0] draw_mask(int port, int min_hits);
    logic [MAX_LAYERS-1:0] mask;
    do begin
      mask = MAX_LAYERS'(rnd(1 << LAYERS));
    end while ($countones(
        mask
    ) < min_hits || !mask[ref_layer(
        port%int'(LANES)
    )]);
    return mask;
  endfunction

  function automatic void push_cand(tt_cand_t c, int gap);
    item_t item;
    item.is_end = 0;
    item.bank = c.be_bank;
    item.gap = gap;
    item.not_before = bank_start[c.be_bank];
    item.cand = c;
    port_queue[cand_port(c)].push_back(item);
    event_cands[c.be_bank].push_back(c);
  endfunction

  function automatic void push_ends(bit bank, int gap);
    for (int port = 0; port < int'(PORTS); port++) begin
      item_t item;
      item.is_end = 1;
      item.bank = bank;
      item.gap = gap;
      item.not_before = 0;
      item.cand = '0;
      port_queue[port].push_back(item);
    end
  endfunction

  // Queues an event in list order, which keeps the order of every port, with random gaps
  function automatic void queue_event(cand_list_t cands, int max_gap, int end_gap);
    foreach (cands[index]) push_cand(cands[index], max_gap == 0 ? 0 : rnd_between(0, max_gap));
    if (cands.size() != 0) push_ends(cands[0].be_bank, end_gap);
  endfunction

  // Every port draws count candidates from a pool of segment indices.
  function automatic cand_list_t draw_event(bit bank, int per_port, int pool, int ports_used);
    cand_list_t lists[PORTS];
    cand_list_t cands;
    int remaining;
    for (int port = 0; port < int'(PORTS); port++) begin
      int count;
      if (int'(rnd(PORTS)) >= ports_used) continue;
      count = rnd_between(0, per_port);
      for (int n = 0; n < count; n++) begin
        tt_cand_t c;
        c = new_cand(bank, port, draw_mask(port, int'(BUILD.min_layers)));
        for (int layer = 0; layer < int'(LAYERS); layer++) begin
          c.segid[layer].index = INDEX_W'(rnd(pool));
        end
        lists[port].push_back(c);
      end
    end
    // Merge the ports in a random order of arrival
    remaining = 0;
    for (int port = 0; port < int'(PORTS); port++) remaining += lists[port].size();
    while (remaining > 0) begin
      int port;
      port = int'(rnd(PORTS));
      if (lists[port].size() == 0) continue;
      cands.push_back(lists[port].pop_front());
      remaining--;
    end
    return cands;
  endfunction

  // CHECKS
  // The live set and generations of a bank as checked, taken while final is high
  logic [SLOTS-1:0] final_live[2];
  logic [SLOTS-1:0][GEN_W-1:0] final_gen[2];

  function automatic void keep_final_view(bit bank);
    final_live[bank] = live[bank];
    final_gen[bank]  = gen[bank];
  endfunction

  task automatic wait_final(bit bank, string label);
    longint unsigned start;
    start = cycle;
    while (!survivors_final[bank]) begin
      @(posedge clk);
      if (cycle - start > FinalTimeout) begin
        $fatal(1, "%s: bank %0d never became final", label, bank);
      end
    end
    repeat (3) @(posedge clk);
    #0;
    keep_final_view(bank);
  endtask

  task automatic wait_fits(bit bank, int count);
    longint unsigned start;
    start = cycle;
    while (fits[bank].size() < count) begin
      @(posedge clk);
      if (cycle - start > FinalTimeout) $fatal(1, "no fit for bank %0d", bank);
    end
  endtask

  function automatic void fail(string label, string message);
    $error("%s: %s", label, message);
    errors++;
  endfunction

  // The cycle in which each candidate of the event was taken, if it was
  function automatic void arrivals(bit bank, output longint unsigned when[$], output bit taken[$]);
    when.delete();
    taken.delete();
    foreach (event_cands[bank][x]) begin
      string key;
      key = cand_key(event_cands[bank][x]);
      taken.push_back(accept_cycle[bank].exists(key));
      when.push_back(accept_cycle[bank].exists(key) ? accept_cycle[bank][key] : 0);
    end
  endfunction

  function automatic void check_event(bit bank, string label);
    int survivors;
    int live_count;
    int fit_count[string];
    fit_record_t fit_of[string];
    int last_fit_on[int];
    longint unsigned arrival[$];
    bit taken[$];

    // Every candidate was taken once
    checks++;
    if (accept_cycle[bank].num() != event_cands[bank].size()) begin
      fail(label, $sformatf(
           "%0d candidates taken of %0d", accept_cycle[bank].num(), event_cands[bank].size()));
    end
    foreach (event_cands[bank][x]) begin
      if (!accept_cycle[bank].exists(cand_key(event_cands[bank][x]))) begin
        fail(label, $sformatf("candidate %0d of the event was lost", x));
      end
    end

    // Fit requests go to the port's own pipeline
    foreach (fits[bank][index]) begin
      string key;
      key = cand_key(fits[bank][index].req.cand);
      fit_count[key] = fit_count.exists(key) ? fit_count[key] + 1 : 1;
      fit_of[key] = fits[bank][index];
      last_fit_on[int'(fits[bank][index].req.cslot)] = index;
      if (cand_port(fits[bank][index].req.cand) != fits[bank][index].port) begin
        fail(label, $sformatf(
             "fit of port %0d issued on port %0d",
             cand_port(
                 fits[bank][index].req.cand
             ),
             fits[bank][index].port
             ));
      end
      if (!accept_cycle[bank].exists(key)) begin
        fail(label, "fit issued for a candidate that was never taken");
      end
    end

    // A fit for exactly the candidates live on arrival
    arrivals(bank, arrival, taken);
    foreach (event_cands[bank][x]) begin
      bit live_on_arrival;
      string key;
      if (!taken[x]) continue;
      key = cand_key(event_cands[bank][x]);
      live_on_arrival = 1;
      foreach (event_cands[bank][y]) begin
        if (x != y && taken[y] && arrival[y] <= arrival[x] && ranks_above(
                event_cands[bank][y], event_cands[bank][x]
            ) && shares(
                event_cands[bank][y], event_cands[bank][x]
            )) begin
          live_on_arrival = 0;
          break;
        end
      end
      checks++;
      if (live_on_arrival && !fit_count.exists(key)) begin
        fail(label, $sformatf("candidate %0d live on arrival got no fit", x));
      end else if (!live_on_arrival && fit_count.exists(key)) begin
        fail(label, $sformatf("candidate %0d not live on arrival got a fit", x));
      end else if (fit_count.exists(key) && fit_count[key] > 1) begin
        fail(label, $sformatf("candidate %0d got %0d fits", x, fit_count[key]));
      end
    end

    // The live set is the survivor set, each with a fit that is still current
    survivors = 0;
    foreach (event_cands[bank][x]) begin
      bit survives;
      string key;
      survives = 1;
      key = cand_key(event_cands[bank][x]);
      foreach (event_cands[bank][y]) begin
        if (x != y && ranks_above(
                event_cands[bank][y], event_cands[bank][x]
            ) && shares(
                event_cands[bank][y], event_cands[bank][x]
            )) begin
          survives = 0;
          break;
        end
      end
      if (!survives) continue;
      survivors++;
      checks++;
      if (!fit_of.exists(key)) begin
        fail(label, $sformatf("survivor %0d got no fit", x));
      end else begin
        int slot;
        slot = int'(fit_of[key].req.cslot);
        if (slot >= int'(SLOTS) || !final_live[bank][slot] ||
            final_gen[bank][slot] != fit_of[key].req.gen ||
            fits[bank][last_fit_on[slot]].req.cand != event_cands[bank][x]) begin
          fail(label, $sformatf("survivor %0d does not hold slot %0d of its fit", x, slot));
        end
      end
    end
    live_count = 0;
    for (int slot = 0; slot < int'(SLOTS); slot++) live_count += int'(final_live[bank][slot]);
    checks++;
    if (live_count != survivors) begin
      fail(label, $sformatf("%0d live slots for %0d survivors", live_count, survivors));
    end
    events_checked++;
  endfunction

  task automatic run_event(cand_list_t cands, bit bank, int max_gap, string label);
    open_event(bank);
    @(posedge clk);
    foreach (cands[index]) cands[index].be_bank = bank;
    queue_event(cands, max_gap, 0);
    if (cands.size() == 0) push_ends(bank, 0);
    wait_final(bank, label);
    check_event(bank, label);
  endtask

  // SEQUENCES
  // Pairs of candidates on one segment, on every pair of ports, one to four cycles apart
  task automatic test_ports();
    bit bank;
    bank = 0;
    for (int first = 0; first < int'(PORTS); first++) begin
      for (int second = 0; second < int'(PORTS); second++) begin
        for (int delay = 0; delay < 4; delay++) begin
          tt_cand_t a;
          tt_cand_t b;
          logic [MAX_LAYERS-1:0] mask_a;
          logic [MAX_LAYERS-1:0] mask_b;
          int layer;
          if (first == second && delay == 0) continue;
          open_event(bank);
          @(posedge clk);
          // Two four-layer masks can miss each other from seven layers on, and the pair must share
          mask_a = draw_mask(first, int'(BUILD.min_layers));
          do mask_b = draw_mask(second, int'(BUILD.min_layers)); while ((mask_a & mask_b) == '0);
          a = new_cand(bank, first, mask_a);
          b = new_cand(bank, second, mask_b);
          for (int l = 0; l < int'(LAYERS); l++) begin
            a.segid[l].index = INDEX_W'(l);
            b.segid[l].index = INDEX_W'(SEGS / 2 + l);
          end
          do layer = int'(rnd(LAYERS)); while (!(a.mask[layer] && b.mask[layer]));
          b.segid[layer] = a.segid[layer];
          push_cand(a, 0);
          push_cand(b, first == second ? delay - 1 : delay);
          push_ends(bank, 0);
          wait_final(bank, "ports");
          check_event(bank, $sformatf("ports %0d %0d delay %0d", first, second, delay));
          bank = !bank;
        end
      end
    end
  endtask

  // Three candidates where the first shares with the second and the second with the third, with
  // every assignment of ranks to ports and every combination of start delays
  task automatic test_chain();
    int triples[$][3];
    int roles[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    int delays[4] = '{0, 1, 2, 4};
    bit bank;
    bank = 0;
    triples.push_back('{0, 1, 2});
    if (PORTS > 3) begin
      triples.push_back('{0, int'(LANES), 2 * int'(LANES)});
      triples.push_back('{int'(LANES) - 1, int'(LANES), 3 * int'(LANES) - 1});
      for (int n = 0; n < 4; n++) begin
        int pick[3];
        do begin
          for (int i = 0; i < 3; i++) pick[i] = int'(rnd(PORTS));
        end while (pick[0] == pick[1] || pick[1] == pick[2] || pick[0] == pick[2]);
        triples.push_back(pick);
      end
    end
    foreach (triples[t]) begin
      foreach (roles[r]) begin
        for (int code = 0; code < 64; code++) begin
          tt_cand_t chain[3];
          int ports[3];
          int shared[2];
          open_event(bank);
          @(posedge clk);
          for (int i = 0; i < 3; i++) begin
            ports[i] = triples[t][roles[r][i]];
            chain[i] = new_cand(bank, ports[i], draw_mask(ports[i], int'(LAYERS)));
            for (int l = 0; l < int'(LAYERS); l++) begin
              chain[i].segid[l] = '{source: tt_source_e'(2'(i % 2)), index: INDEX_W'(3 * l + i)};
            end
          end
          shared[0] = int'(rnd(LAYERS));
          do shared[1] = int'(rnd(LAYERS)); while (shared[1] == shared[0]);
          chain[1].segid[shared[0]] = chain[0].segid[shared[0]];
          chain[1].segid[shared[1]] = chain[2].segid[shared[1]];
          for (int i = 0; i < 3; i++) push_cand(chain[i], delays[(code>>(2*i))&3]);
          push_ends(bank, 0);
          wait_final(bank, "chain");
          check_event(bank, $sformatf("chain triple %0d roles %0d delays %0d", t, r, code));
          bank = !bank;
        end
      end
    end
    // All three on one port, in key order
    for (int port = 0; port < int'(PORTS); port++) begin
      cand_list_t cands;
      for (int i = 0; i < 3; i++) begin
        tt_cand_t c;
        c = new_cand(bank, port, draw_mask(port, int'(BUILD.min_layers)));
        for (int l = 0; l < int'(LAYERS); l++)
        c.segid[l] = '{source: tt_source_e'(2'(i % 2)), index: INDEX_W'(l)};
        cands.push_back(c);
      end
      run_event(cands, bank, port % 3, $sformatf("chain port %0d", port));
      bank = !bank;
    end
  endtask

  // Random events with random gaps on small segment pools, the next bank opened early
  task automatic test_random();
    for (int round = 0; round < 60; round++) begin
      cand_list_t first;
      cand_list_t second;
      int pool;
      pool = rnd_between(2, int'(SEGS));
      open_event(0);
      @(posedge clk);
      first = draw_event(0, rnd_between(0, 12), pool, rnd_between(1, int'(PORTS)));
      queue_event(first, rnd_between(0, 3), rnd_between(0, 3));
      if (first.size() == 0) push_ends(0, 0);
      if (round % 7 == 3) open_unprocessed();
      if (round % 2 == 1) begin
        // The next event comes while the ports still deliver this one.
        open_event(1);
        @(posedge clk);
        second = draw_event(1, rnd_between(0, 12), pool, int'(PORTS));
        queue_event(second, rnd_between(0, 2), 0);
        if (second.size() == 0) push_ends(1, 0);
        wait_final(0, "random");
        check_event(0, $sformatf("random %0d bank 0", round));
        wait_final(1, "random");
        check_event(1, $sformatf("random %0d bank 1", round));
      end else begin
        wait_final(0, "random");
        check_event(0, $sformatf("random %0d bank 0", round));
        run_event(draw_event(1, rnd_between(0, 12), pool, int'(PORTS)), 1, 0, $sformatf(
                  "random %0d bank 1", round));
      end
    end
  endtask

  // Two events on both banks, their candidates interleaved on every port
  task automatic test_banks();
    for (int round = 0; round < 40; round++) begin
      cand_list_t events[2];
      int pool;
      pool = rnd_between(2, int'(SEGS) / 2);
      open_event(0);
      open_event(1);
      @(posedge clk);
      for (int bank = 0; bank < 2; bank++) begin
        events[bank] = draw_event(1'(bank), rnd_between(1, 10), pool, int'(PORTS));
      end
      while (events[0].size() != 0 || events[1].size() != 0) begin
        int bank;
        bank = int'(rnd(2));
        if (events[bank].size() == 0) bank = 1 - bank;
        push_cand(events[bank].pop_front(), int'(rnd(2)));
      end
      push_ends(0, 0);
      push_ends(1, 0);
      wait_final(0, "banks");
      wait_final(1, "banks");
      check_event(0, $sformatf("banks %0d bank 0", round));
      check_event(1, $sformatf("banks %0d bank 1", round));
    end
  endtask

  // Every port busy in every cycle of a full event, on a pool that makes many duplicates
  task automatic test_dense();
    for (int round = 0; round < 3; round++) begin
      cand_list_t lists[PORTS];
      cand_list_t cands;
      bit bank;
      int pool;
      real rate;
      bank = 1'(round);
      pool = round == 0 ? int'(SEGS) : int'(SEGS) / 4;
      open_event(bank);
      @(posedge clk);
      for (int port = 0; port < int'(PORTS); port++) begin
        for (int n = 0; n < int'(DEPTH); n++) begin
          tt_cand_t c;
          c = new_cand(bank, port, draw_mask(port, int'(BUILD.min_layers)));
          c.ref_sub = '0;
          for (int layer = 0; layer < int'(LAYERS); layer++) begin
            c.segid[layer].index = INDEX_W'(rnd(pool));
          end
          lists[port].push_back(c);
        end
      end
      for (int n = 0; n < int'(DEPTH); n++) begin
        for (int port = 0; port < int'(PORTS); port++) cands.push_back(lists[port][n]);
      end
      stall_cycles = 0;
      queue_event(cands, 0, 0);
      wait_final(bank, "dense");
      check_event(bank, $sformatf("dense %0d", round));
      rate = real'(accept_cycle[bank].num()) / real'(last_accept[bank] - first_accept[bank] + 1);
      $display(
          "dense %0d layers round %0d: %0d candidates on %0d ports in %0d cycles, %0.2f per cycle, %0d stall cycles",
          LAYERS, round, accept_cycle[bank].num(), PORTS,
          last_accept[bank] - first_accept[bank] + 1, rate, stall_cycles);
      checks++;
      if (stall_cycles != 0) begin
        fail("dense", $sformatf("%0d stall cycles", stall_cycles));
      end
    end
  endtask

  // Segment n of a layer among those that the dropped candidate, its taker and the stale-claim
  // taker of the reuse test leave free
  function automatic tt_segid_t filler_segid(int layer, int n);
    int found;
    found = 0;
    for (int position = 0; position < 2 * int'(SEGS); position++) begin
      tt_segid_t segid;
      segid = '{source: tt_source_e'(position / int'(SEGS)), index: INDEX_W'(position % int'(SEGS))};
      if (segid.index == INDEX_W'(layer)) continue;
      if (segid.source == SOURCE_HALF1 && segid.index == INDEX_W'(int'(SEGS) - 1 - layer)) continue;
      if (found == n) return segid;
      found++;
    end
    return '0;
  endfunction

  // A dropped candidate leaves claims that name its slot. Once the slot holds a new survivor, a
  // candidate that takes such a stale claim must not drop the new occupant.
  task automatic test_reuse();
    int seen;
    seen = 0;
    for (int round = 0; round < 8; round++) begin
      bit bank;
      tt_cand_t low;
      tt_cand_t high;
      tt_cand_t taker;
      int low_port;
      int high_port;
      int slot;
      bit reused;
      bank = 1'(round % 2);
      low_port = int'(PORTS) - 1 - int'(rnd(LANES));
      high_port = int'(rnd(LANES));
      open_event(bank);
      @(posedge clk);
      low = new_cand(bank, low_port, draw_mask(low_port, int'(LAYERS)));
      for (int l = 0; l < int'(LAYERS); l++) low.segid[l] = '{source: SOURCE_HALF0, index: INDEX_W'(l)};
      push_cand(low, 0);
      wait_fits(bank, 1);
      slot = int'(fits[bank][0].req.cslot);
      // Drop it through its reference layer only
      high = new_cand(bank, high_port, draw_mask(high_port, int'(LAYERS)));
      for (int l = 0; l < int'(LAYERS); l++) high.segid[l] = '{source: SOURCE_HALF1, index: INDEX_W'(l)};
      high.segid[ref_layer(low_port%int'(LANES))] = low.segid[ref_layer(low_port%int'(LANES))];
      push_cand(high, 0);
      wait_fits(bank, 2);
      // Disjoint candidates on one port until one takes the freed slot. The port takes a new slot
      // for each of them, so the freed slot reaches it after the slots ahead of it in the pool.
      // The search stops when the segments that no other candidate of the round uses run out.
      reused = 0;
      for (int n = 0; n < 2 * int'(SEGS) - 3 && !reused; n++) begin
        tt_cand_t filler;
        int count;
        filler = new_cand(bank, int'(LANES), draw_mask(int'(LANES), int'(LAYERS)));
        for (int l = 0; l < int'(LAYERS); l++) filler.segid[l] = filler_segid(l, n);
        count = fits[bank].size();
        push_cand(filler, 0);
        wait_fits(bank, count + 1);
        reused = int'(fits[bank][count].req.cslot) == slot;
      end
      // Take a stale claim of the dropped candidate
      if (reused) begin
        tt_cand_t c;
        int layer;
        seen++;
        taker = new_cand(bank, high_port, draw_mask(high_port, int'(LAYERS)));
        for (int l = 0; l < int'(LAYERS); l++) begin
          taker.segid[l] = '{source: SOURCE_HALF1, index: INDEX_W'(SEGS - 1 - l)};
        end
        do layer = int'(rnd(LAYERS)); while (layer == ref_layer(low_port % int'(LANES)));
        taker.segid[layer] = low.segid[layer];
        c = taker;
        push_cand(c, 0);
      end
      push_ends(bank, 0);
      wait_final(bank, "reuse");
      check_event(bank, $sformatf("reuse %0d", round));
    end
    checks++;
    $display("stale claims taken after their slot was reused: %0d of 8", seen);
    if (seen == 0) fail("reuse", "no slot was reused while a stale claim named it");
    // Large events on tiny pools drop and reuse slots many times.
    for (int round = 0; round < 6; round++) begin
      run_event(draw_event(1'(round % 2), int'(DEPTH) / 2, 2 + round, int'(PORTS)), 1'(round % 2),
                0, $sformatf("reuse pool %0d", round));
    end
  endtask

  // The largest disjoint set of four-layer candidates fills the live bound. Higher-ranked copies
  // then replace them on every port, which holds the live count at the bound while every port
  // takes a candidate in every cycle.
  task automatic test_exhaust();
    cand_list_t disjoint;
    cand_list_t extra[PORTS];
    int own[PORTS];
    int used[MAX_LAYERS];
    int longest;
    bit bank;
    bank = 0;
    open_event(bank);
    @(posedge clk);
    for (int layer = 0; layer < int'(LAYERS); layer++) used[layer] = 0;
    for (int port = 0; port < int'(PORTS); port++) own[port] = 0;
    for (int k = 0; k < int'(LIVE_BOUND); k++) begin
      logic [MAX_LAYERS-1:0] mask;
      tt_cand_t c;
      int port;
      mask = '0;
      for (int j = 0; j < 4; j++) mask[(4*k+j)%int'(LAYERS)] = 1'b1;
      port = -1;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (mask[ref_layer(lane)]) port = 2 * int'(LANES) + lane;
      end
      if (port < 0) continue;
      c = new_cand(bank, port, mask);
      for (int layer = 0; layer < int'(LAYERS); layer++) begin
        if (mask[layer]) begin
          c.segid[layer] = '{
              source: tt_source_e'(2'(used[layer] / int'(SEGS))),
              index: INDEX_W'(used[layer] % int'(SEGS))
          };
          used[layer]++;
        end
      end
      disjoint.push_back(c);
      own[port]++;
    end
    longest = 0;
    for (int port = 0; port < int'(PORTS); port++) if (own[port] > longest) longest = own[port];
    $display("exhaust: %0d disjoint candidates for a live bound of %0d and %0d slots",
             disjoint.size(), LIVE_BOUND, SLOTS);
    // Copies of members of the set, ranked above them on the first two channels
    for (int port = 0; port < int'(PORTS); port++) begin
      while (own[port] + extra[port].size() < int'(DEPTH)) begin
        tt_cand_t c;
        int pick;
        pick = int'(rnd(disjoint.size()));
        if (!disjoint[pick].mask[ref_layer(port%int'(LANES))]) continue;
        c = new_cand(bank, port, disjoint[pick].mask);
        c.segid = disjoint[pick].segid;
        extra[port].push_back(c);
      end
    end
    // The set first, then every port in every cycle
    foreach (disjoint[index]) push_cand(disjoint[index], 0);
    for (int port = 0; port < int'(PORTS); port++) begin
      foreach (extra[port][index]) begin
        push_cand(extra[port][index], index == 0 ? longest + 4 - own[port] : 0);
      end
    end
    push_ends(bank, 0);
    stall_cycles = 0;
    wait_final(bank, "exhaust");
    check_event(bank, "exhaust");
    $display("exhaust: %0d candidates taken with %0d stall cycles", accept_cycle[bank].num(),
             stall_cycles);
  endtask

  // Every port draws per_port candidates on a pool of segment indices, and the ports take turns,
  // so with no gaps every port offers a candidate in every cycle.
  function automatic cand_list_t busy_event(bit bank, int per_port, int pool);
    cand_list_t lists [PORTS];
    cand_list_t cands;
    for (int port = 0; port < int'(PORTS); port++) begin
      for (int n = 0; n < per_port; n++) begin
        tt_cand_t c;
        c = new_cand(bank, port, draw_mask(port, int'(BUILD.min_layers)));
        for (int layer = 0; layer < int'(LAYERS); layer++) begin
          c.segid[layer].index = INDEX_W'(rnd(pool));
        end
        lists[port].push_back(c);
      end
    end
    for (int n = 0; n < per_port; n++) begin
      for (int port = 0; port < int'(PORTS); port++) cands.push_back(lists[port][n]);
    end
    return cands;
  endfunction

  // Intake of the busy events: every candidate in consecutive cycles on every port
  function automatic void check_busy(bit bank, int per_port, string label);
    longint unsigned span;
    span = last_accept[bank] - first_accept[bank] + 1;
    checks++;
    if (accept_cycle[bank].num() != int'(PORTS) * per_port || span != longint'(per_port)) begin
      fail(label, $sformatf(
           "%0d candidates in %0d cycles, expected %0d per cycle",
           accept_cycle[bank].num(),
           span,
           PORTS
           ));
    end
  endfunction

  // Events alternate between the banks. Each is queued behind the one before on the same ports,
  // so it starts while the one before drains, and its bank opens while the one before is still
  // being taken. Every port is busy in every cycle of the first eight events, and the last two have
  // random gaps. Slots are counted per event to show their reuse over the events of a bank.
  int slot_events[2][int];

  task automatic test_back_to_back();
    int per_port[10];
    int reused  [2];
    for (int round = 0; round < 10; round++) begin
      bit bank;
      int pool;
      cand_list_t cands;
      bank = 1'(round % 2);
      pool = round % 3 == 2 ? int'(SEGS) / 4 : int'(SEGS);
      open_event_timed(bank);
      per_port[round] = round < 8 ? int'(DEPTH) : rnd_between(1, int'(DEPTH));
      cands = busy_event(bank, per_port[round], pool);
      if (round == 0) stall_cycles = 0;
      queue_event(cands, round < 8 ? 0 : 3, 0);
      if (round > 0) begin
        int earlier;
        earlier = round - 1;
        wait_final(!bank, "back to back");
        check_event(!bank, $sformatf("back to back %0d", earlier));
        if (earlier < 8) check_busy(!bank, per_port[earlier], "back to back");
        count_slots(!bank);
      end
    end
    wait_final(1, "back to back");
    check_event(1, "back to back 9");
    count_slots(1);
    for (int bank = 0; bank < 2; bank++) begin
      reused[bank] = 0;
      foreach (slot_events[bank][slot]) if (slot_events[bank][slot] >= 3) reused[bank]++;
    end
    $display("back to back: slots live in three or more events: %0d and %0d, %0d stall cycles",
             reused[0], reused[1], stall_cycles);
    checks++;
    if (reused[0] == 0 || reused[1] == 0 || stall_cycles != 0) begin
      fail("back to back", "a bank reused no slot over three events, or a port waited");
    end
  endtask

  // Events of the bank in which each slot was live on arrival
  function automatic void count_slots(bit bank);
    bit seen[int];
    foreach (fits[bank][index]) seen[int'(fits[bank][index].req.cslot)] = 1;
    foreach (seen[slot]) begin
      slot_events[bank][slot] = slot_events[bank].exists(slot) ? slot_events[bank][slot] + 1 : 1;
    end
  endfunction

  // A reset, then bank 0 opens in cycle 0, 1, 2 or 3 after it and bank 1 in the cycle after that.
  // Every port offers from the earliest cycle of the front end, and none may wait.
  task automatic test_reset_open();
    for (int offset = 0; offset < 4; offset++) begin
      int per_port;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (offset) @(negedge clk);
      drive_open(0);
      bank_start[0] = cycle + FirstCandidate;
      @(negedge clk);
      drive_open(1);
      bank_start[1] = cycle + FirstCandidate;
      @(negedge clk);
      ev_open = 1'b0;
      new_records(0);
      new_records(1);
      per_port = int'(DEPTH) / 2;
      stall_cycles = 0;
      queue_event(busy_event(0, per_port, int'(SEGS) / 4), 0, 0);
      queue_event(busy_event(1, per_port, int'(SEGS) / 4), 0, 0);
      wait_final(0, "reset open");
      wait_final(1, "reset open");
      for (int bank = 0; bank < 2; bank++) begin
        check_event(1'(bank), $sformatf("reset open %0d bank %0d", offset, bank));
        check_busy(1'(bank), per_port, $sformatf("reset open %0d bank %0d", offset, bank));
      end
      checks++;
      if (first_accept[0] != bank_start[0]) begin
        fail("reset open", $sformatf(
             "first candidate taken in cycle %0d, offered in %0d", first_accept[0], bank_start[0]));
      end
      if (stall_cycles != 0) fail("reset open", $sformatf("%0d stall cycles", stall_cycles));
    end
  endtask

  // BANK CLEARS
  localparam int ReleaseTail = 3;

  // The largest disjoint set of four-layer candidates, each on the least loaded port whose lane has
  // a reference layer in its mask, then copies of members on every port until each port holds
  // length candidates. The ports take turns, so every port offers in every cycle. A copy shares all
  // of its segments with a member that came in an earlier cycle, so it either drops the live holder
  // of those segments or is given back, and the live set stays at its bound. A port outranks the
  // ports above it, so a copy drops the holder when it sits on a lower port than the holder.
  function automatic cand_list_t bound_event(bit bank, int min_length, output int length);
    cand_list_t lists[PORTS];
    cand_list_t cands;
    int members[PORTS];
    int order[MAX_LAYERS][$];
    int used[MAX_LAYERS];
    int longest;
    int first_port;
    int planned[PORTS][ReleaseTail];
    bit reserved[int];

    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      for (int position = 0; position < 2 * int'(SEGS); position++) begin
        order[layer].push_back(position);
      end
      for (int position = 2 * int'(SEGS) - 1; position > 0; position--) begin
        int swap;
        int held;
        swap = int'(rnd(position + 1));
        held = order[layer][position];
        order[layer][position] = order[layer][swap];
        order[layer][swap] = held;
      end
      used[layer] = 0;
    end
    for (int port = 0; port < int'(PORTS); port++) members[port] = 0;
    first_port = int'(rnd(PORTS));

    // Members
    for (int k = 0; k < int'(LIVE_BOUND); k++) begin
      logic [MAX_LAYERS-1:0] mask;
      tt_cand_t c;
      int port;
      mask = '0;
      for (int j = 0; j < 4; j++) mask[(4*k+j)%int'(LAYERS)] = 1'b1;
      port = -1;
      for (int n = 0; n < int'(PORTS); n++) begin
        int candidate;
        candidate = (first_port + n) % int'(PORTS);
        if (!mask[ref_layer(candidate%int'(LANES))]) continue;
        if (port < 0 || members[candidate] < members[port]) port = candidate;
      end
      if (port < 0) continue;
      c = new_cand(bank, port, mask);
      for (int layer = 0; layer < int'(LAYERS); layer++) begin
        if (mask[layer]) begin
          int position;
          position = order[layer][used[layer]];
          c.segid[layer] = '{
              source: tt_source_e'(2'(position / int'(SEGS))),
              index: INDEX_W'(position % int'(SEGS))
          };
          used[layer]++;
        end
      end
      lists[port].push_back(c);
      members[port]++;
    end
    longest = 0;
    for (int port = 0; port < int'(PORTS); port++) begin
      if (members[port] > longest) longest = members[port];
    end
    length = longest + ReleaseTail + 1;
    if (min_length > length) length = min_length;

    // In the last cycles each port takes a member of a higher port where one fits its lane, so
    // that it drops the member. No other copy is made of these members.
    for (int n = 0; n < ReleaseTail; n++) begin
      for (int port = 0; port < int'(PORTS); port++) begin
        int choices[$];
        int ref_of_port;
        ref_of_port = ref_layer(port % int'(LANES));
        planned[port][n] = -1;
        for (int other = port + 1; other < int'(PORTS); other++) begin
          for (int i = 0; i < members[other]; i++) begin
            int group;
            group = other * int'(LIVE_BOUND) + i;
            if (lists[other][i].mask[ref_of_port] && !reserved.exists(group)) begin
              choices.push_back(group);
            end
          end
        end
        if (choices.size() != 0) begin
          planned[port][n] = choices[rnd(choices.size())];
          reserved[planned[port][n]] = 1;
        end
      end
    end

    // Copies of members that came in an earlier cycle, or of any member early in the event
    for (int port = 0; port < int'(PORTS); port++) begin
      int ref_of_port;
      ref_of_port = ref_layer(port % int'(LANES));
      for (int n = members[port]; n < length; n++) begin
        tt_cand_t source;
        tt_cand_t c;
        int group;
        int member_port;
        int member_index;
        group = n >= length - ReleaseTail ? planned[port][n-(length-ReleaseTail)] : -1;
        if (group < 0) begin
          int choices [$];
          int fallback[$];
          for (int other = 0; other < int'(PORTS); other++) begin
            for (int i = 0; i < members[other]; i++) begin
              int member;
              member = other * int'(LIVE_BOUND) + i;
              if (!lists[other][i].mask[ref_of_port]) continue;
              fallback.push_back(member);
              if (i < n && !reserved.exists(member)) choices.push_back(member);
            end
          end
          if (choices.size() == 0) choices = fallback;
          group = choices[rnd(choices.size())];
        end
        member_port = group / int'(LIVE_BOUND);
        member_index = group % int'(LIVE_BOUND);
        source = lists[member_port][member_index];
        c = new_cand(bank, port, source.mask);
        c.segid = source.segid;
        lists[port].push_back(c);
      end
    end

    for (int n = 0; n < length; n++) begin
      for (int port = 0; port < int'(PORTS); port++) cands.push_back(lists[port][n]);
    end
    return cands;
  endfunction

  function automatic void check_bound(bit bank, string label);
    int live_count;
    live_count = 0;
    for (int slot = 0; slot < int'(SLOTS); slot++) live_count += int'(final_live[bank][slot]);
    checks++;
    if (live_count != int'(LIVE_BOUND)) begin
      fail(label, $sformatf("%0d live slots at final, the bound is %0d", live_count, LIVE_BOUND));
    end
  endfunction

  function automatic void check_first_accept(bit bank, longint unsigned offered, string label);
    checks++;
    if (first_accept[bank] != offered) begin
      fail(label, $sformatf(
           "first candidate taken in cycle %0d, offered in %0d", first_accept[bank], offered));
    end
  endfunction

  // Opens the next processed event of the bank in the cycle after final rises, and is called at a
  // falling edge. It returns once the fits of the open cycle are recorded and before a candidate of
  // the new event can be taken, so the caller checks the event before and then clears its records.
  task automatic reopen_after_final(bit bank, string label, output longint unsigned rise);
    longint unsigned start;
    start = cycle;
    while (!survivors_final[bank]) begin
      @(negedge clk);
      if (cycle - start > FinalTimeout) begin
        $fatal(1, "%s: bank %0d never became final", label, bank);
      end
    end
    rise = cycle;
    keep_final_view(bank);
    @(negedge clk);
    checks++;
    if (live[bank] != final_live[bank] || gen[bank] != final_gen[bank]) begin
      fail(label, "live set or generations changed while final was high");
    end
    drive_open(bank);
    bank_start[bank] = cycle + FirstCandidate;
    @(negedge clk);
    ev_open = 1'b0;
  endtask

  // An event with no candidates, its lanes ended in the cycle after its ev_open
  task automatic open_empty(bit bank);
    open_event(bank);
    push_ends(bank, 0);
  endtask

  // The arrivals of the bank in one cycle that return a slot: every candidate not live on arrival is
  // given back, and every live holder that one of them outranks on a shared segment is dropped.
  function automatic int releases_in(bit bank, longint unsigned when, output int give_backs,
                                     output int drops);
    longint unsigned arrival[$];
    bit taken[$];
    int count;
    count = event_cands[bank].size();
    arrivals(bank, arrival, taken);
    give_backs = 0;
    drops = 0;
    for (int y = 0; y < count; y++) begin
      if (!taken[y] || arrival[y] != when) continue;
      for (int x = 0; x < count; x++) begin
        if (x != y && taken[x] && arrival[x] <= when && ranks_above(
                event_cands[bank][x], event_cands[bank][y]
            ) && shares(
                event_cands[bank][x], event_cands[bank][y]
            )) begin
          give_backs++;
          break;
        end
      end
    end

    // A holder is live in the cycle when it was live on arrival and nothing since outranked it
    for (int x = 0; x < count; x++) begin
      bit holder_live;
      bit outranked_now;
      if (!taken[x] || arrival[x] >= when) continue;
      holder_live   = 1;
      outranked_now = 0;
      for (int y = 0; y < count && holder_live; y++) begin
        if (y == x || !taken[y] || arrival[y] > when) continue;
        if (!ranks_above(event_cands[bank][y], event_cands[bank][x])) continue;
        if (!shares(event_cands[bank][y], event_cands[bank][x])) continue;
        if (arrival[y] < when) holder_live = 0;
        else outranked_now = 1;
      end
      if (holder_live && outranked_now) drops++;
    end
    return give_backs + drops;
  endfunction

  // Each of the last arrivals of the bank must return a slot, and final must rise while those
  // returns are still in R1 to R3 (S2 two cycles after the arrival, then three release stages).
  function automatic void check_releases_at_final(bit bank, longint unsigned rise, string label);
    int give_backs;
    int drops;
    int released;
    released = releases_in(bank, last_accept[bank], give_backs, drops);
    $display("%s: the last candidates, in cycle %0d, give back %0d slots and drop %0d", label,
             last_accept[bank], give_backs, drops);
    $display("%s: final in cycle %0d", label, rise);
    checks++;
    if (released < int'(PORTS) || give_backs == 0 || drops == 0) begin
      fail(label, $sformatf(
           "the last candidates of the event give back %0d slots and drop %0d", give_backs, drops));
    end
    if (rise > last_accept[bank] + 5) begin
      fail(label, $sformatf(
           "final in cycle %0d, after the returns of cycle %0d left R3", rise, last_accept[bank]));
    end
  endfunction

  // An event at the live bound on each bank, then two processed ev_open of one bank. In the first
  // two rounds they come one cycle apart, so the second clear mark finds the first clear set in R1,
  // and the event between them is never closed. In the last two the event between them is empty
  // and closed at once, and the second ev_open comes in the cycle after its final. The other bank
  // is cleared twice in the same way right after. A full event at the live bound follows on each
  // bank, the first from the earliest cycle of the front end.
  task automatic test_clear_twice();
    for (int round = 0; round < 4; round++) begin
      bit bank;
      bit other;
      int length[2];
      string label;
      longint unsigned rise;
      longint unsigned opened;
      bank  = 1'(round % 2);
      other = !bank;
      label = $sformatf("clear twice %0d", round);

      // Live survivors on both banks
      open_event_timed(bank);
      open_event_timed(other);
      queue_event(bound_event(bank, 0, length[bank]), 0, 0);
      queue_event(bound_event(other, 0, length[other]), 0, 0);
      wait_final(bank, label);
      check_event(bank, $sformatf("%s bank %0d first", label, bank));
      check_bound(bank, $sformatf("%s bank %0d first", label, bank));
      wait_final(other, label);
      check_event(other, $sformatf("%s bank %0d first", label, other));
      check_bound(other, $sformatf("%s bank %0d first", label, other));

      // Two clears of each bank, then every port busy at the bound
      stall_cycles = 0;
      if (round < 2) begin
        @(negedge clk);
        drive_open(bank);
        @(negedge clk);
        drive_open(bank);
        bank_start[bank] = cycle + FirstCandidate;
        @(negedge clk);
        drive_open(other);
        @(negedge clk);
        drive_open(other);
        bank_start[other] = cycle + FirstCandidate;
        @(negedge clk);
        ev_open = 1'b0;
        new_records(bank);
        new_records(other);
        queue_event(bound_event(bank, int'(DEPTH), length[bank]), 0, 0);
        queue_event(bound_event(other, int'(DEPTH), length[other]), 0, 0);
      end else begin
        // The other bank first, because its end items would otherwise wait behind the full event
        open_empty(other);
        reopen_after_final(other, label, rise);
        check_event(other, $sformatf("%s bank %0d empty", label, other));
        new_records(other);
        open_empty(bank);
        opened = cycle - 1;
        reopen_after_final(bank, label, rise);
        $display("%s: empty event of bank %0d opened in cycle %0d, final in %0d, reopened in %0d",
                 label, bank, opened, rise, rise + 1);
        check_event(bank, $sformatf("%s bank %0d empty", label, bank));
        new_records(bank);
        queue_event(bound_event(bank, int'(DEPTH), length[bank]), 0, 0);
        queue_event(bound_event(other, int'(DEPTH), length[other]), 0, 0);
      end
      for (int n = 0; n < 2; n++) begin
        bit checked;
        string name;
        checked = n == 0 ? bank : other;
        name = $sformatf("%s bank %0d full", label, checked);
        wait_final(checked, label);
        check_event(checked, name);
        check_busy(checked, length[checked], name);
        check_bound(checked, name);
        if (n == 0) check_first_accept(checked, bank_start[checked], name);
      end
      checks++;
      if (stall_cycles != 0) fail(label, $sformatf("%0d stall cycles", stall_cycles));
    end
  endtask

  // Events at the live bound on one bank, each but the first opened in the cycle after the final of
  // the one before, while the returns of its last candidates are still in the release pipeline.
  // Short dense events of the other bank run between them on the same ports and are reopened in the
  // same way. Each pass tests one bank over three reopens.
  localparam int ShortLength = 8;

  task automatic test_clear_after_final();
    for (int pass = 0; pass < 2; pass++) begin
      bit bank;
      bit other;
      int length;
      longint unsigned rise;
      bank = 1'(pass);
      other = !bank;
      stall_cycles = 0;
      open_event_timed(bank);
      queue_event(bound_event(bank, int'(DEPTH), length), 0, 0);
      open_event_timed(other);
      queue_event(busy_event(other, ShortLength, int'(SEGS) / 4), 0, 0);
      for (int round = 0; round < 4; round++) begin
        string label;
        int next_length;
        longint unsigned offered;
        offered = bank_start[bank];
        label   = $sformatf("clear after final %0d bank %0d event %0d", pass, bank, round);
        if (round < 3) begin
          reopen_after_final(bank, label, rise);
        end else begin
          wait_final(bank, label);
          rise = 0;
        end
        check_event(bank, label);
        check_busy(bank, length, label);
        check_bound(bank, label);
        check_first_accept(bank, offered, label);
        if (round < 3) begin
          check_releases_at_final(bank, rise, label);
          new_records(bank);
          queue_event(bound_event(bank, int'(DEPTH), next_length), 0, 0);
          length = next_length;
        end

        label = $sformatf("clear after final %0d bank %0d event %0d", pass, other, round);
        if (round < 3) reopen_after_final(other, label, rise);
        else wait_final(other, label);
        check_event(other, label);
        check_busy(other, ShortLength, label);
        if (round < 3) begin
          new_records(other);
          queue_event(busy_event(other, ShortLength, int'(SEGS) / 4), 0, 0);
        end
      end
      checks++;
      if (stall_cycles != 0) begin
        fail("clear after final", $sformatf("%0d stall cycles", stall_cycles));
      end
    end
  endtask

  // FULL EDGE BANDS
  // Every layer holds local words, EDGE of them forwarded to each side, and EDGE imports from
  // each side. A lane takes its references in stream key order, at most once each, and its other
  // hits from a pool of the layer's segments.
  typedef struct {
    tt_segid_t segid;
    tt_fwd_t   fwd;
    int        sub;
    int        yproj;
  } band_seg_t;

  band_seg_t layer_segs[MAX_LAYERS][$];  // stream of each layer, in key order

  function automatic longint band_key(band_seg_t seg);
    return (longint'(seg.sub) << 32) | ((longint'(seg.yproj) + 8192) << 16) |
        (longint'(seg.segid.source) << 8) | longint'(seg.segid.index);
  endfunction

  function automatic void shuffle(ref int values[$]);
    for (int n = values.size() - 1; n > 0; n--) begin
      int swap;
      int held;
      swap = int'(rnd(n + 1));
      held = values[n];
      values[n] = values[swap];
      values[swap] = held;
    end
  endfunction

  // Band words lie at the ends of the y range and the other words between them.
  function automatic int band_yproj(int region);
    case (region)
      0: return rnd_between(-8000, -6000);
      2: return rnd_between(6000, 8000);
      default: return rnd_between(-5000, 5000);
    endcase
  endfunction

  function automatic void draw_bands(int locals);
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      int order[$];
      int lower[$];
      int upper[$];
      band_seg_t segs[$];
      for (int n = 0; n < 2 * int'(SEGS); n++) order.push_back(n);
      for (int n = 0; n < int'(EDGE); n++) begin
        lower.push_back(n);
        upper.push_back(n);
      end
      shuffle(order);
      shuffle(lower);
      shuffle(upper);
      for (int n = 0; n < locals; n++) begin
        band_seg_t seg;
        int region;
        int number;
        number = 0;
        if (n < int'(EDGE)) begin
          number = lower[n];
        end else if (n < 2 * int'(EDGE)) begin
          int at;
          at = n - int'(EDGE);
          number = upper[at];
        end
        seg.segid = '{
            source: tt_source_e'(2'(order[n] / int'(SEGS))),
            index: INDEX_W'(order[n] % int'(SEGS))
        };
        if (n < int'(EDGE)) begin
          seg.fwd.side = FWD_LOWER;
          seg.fwd.number = XIDX_W'(number);
          region = 0;
        end else if (n < 2 * int'(EDGE)) begin
          seg.fwd.side = FWD_UPPER;
          seg.fwd.number = XIDX_W'(number);
          region = 2;
        end else begin
          seg.fwd = '{side: FWD_NONE, number: '0};
          region = 1;
        end
        seg.sub = int'(rnd(3));
        seg.yproj = band_yproj(region);
        segs.push_back(seg);
      end
      for (int side = 0; side < 2; side++) begin
        for (int index = 0; index < int'(EDGE); index++) begin
          band_seg_t seg;
          seg.segid = '{source: side == 0 ? SOURCE_LOWER : SOURCE_UPPER, index: INDEX_W'(index)};
          seg.fwd = '{side: FWD_NONE, number: '0};
          seg.sub = int'(rnd(3));
          seg.yproj = band_yproj(2 * side);
          segs.push_back(seg);
        end
      end
      // Insertion sort by stream key
      layer_segs[layer].delete();
      foreach (segs[n]) begin
        int at;
        at = layer_segs[layer].size();
        while (at > 0) begin
          int previous;
          previous = at - 1;
          if (band_key(layer_segs[layer][previous]) <= band_key(segs[n])) break;
          at--;
        end
        layer_segs[layer].insert(at, segs[n]);
      end
    end
  endfunction

  function automatic bit in_band(band_seg_t seg);
    return seg.segid.source[1] || seg.fwd.side != FWD_NONE;
  endfunction

  // Each port takes references at the given rate in percent. The hit pool of a layer is its band
  // segments and extra other words. With busy set the ports take turns, as in busy_event.
  function automatic cand_list_t band_event(bit bank, int rate, int extra, bit busy);
    cand_list_t lists[PORTS];
    cand_list_t cands;
    tt_segid_t pool[MAX_LAYERS][$];
    int remaining;
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      int others;
      others = 0;
      foreach (layer_segs[layer][n]) begin
        if (in_band(layer_segs[layer][n])) begin
          pool[layer].push_back(layer_segs[layer][n].segid);
        end else if (others < extra) begin
          pool[layer].push_back(layer_segs[layer][n].segid);
          others++;
        end
      end
    end
    for (int port = 0; port < int'(PORTS); port++) begin
      int reference;
      reference = ref_layer(port % int'(LANES));
      foreach (layer_segs[reference][n]) begin
        tt_cand_t c;
        band_seg_t seg;
        if (int'(rnd(100)) >= rate) continue;
        seg = layer_segs[reference][n];
        c = '0;
        c.be_bank = bank;
        c.channel = CHANNEL_W'(port / int'(LANES));
        c.lane = LANE_W'(port % int'(LANES));
        c.mask = draw_mask(port, int'(BUILD.min_layers));
        c.ref_sub = SUB_W'(seg.sub);
        c.ref_yproj = YPROJ_W'(seg.yproj);
        c.ref_fwd = seg.fwd;
        for (int layer = 0; layer < int'(LAYERS); layer++) begin
          if (c.mask[layer]) begin
            int pick;
            pick = int'(rnd(pool[layer].size()));
            c.segid[layer] = pool[layer][pick];
          end
        end
        c.segid[reference] = seg.segid;
        lists[port].push_back(c);
      end
    end
    if (busy) begin
      for (int n = 0; n < int'(STREAM_DEPTH); n++) begin
        for (int port = 0; port < int'(PORTS); port++) begin
          if (n < lists[port].size()) cands.push_back(lists[port][n]);
        end
      end
      return cands;
    end
    remaining = 0;
    for (int port = 0; port < int'(PORTS); port++) remaining += lists[port].size();
    while (remaining > 0) begin
      int port;
      port = int'(rnd(PORTS));
      if (lists[port].size() == 0) continue;
      cands.push_back(lists[port].pop_front());
      remaining--;
    end
    return cands;
  endfunction

  // Random band events on both banks with random gaps, then events in which every port takes
  // every entry of its reference stream in consecutive cycles
  task automatic test_imports();
    for (int round = 0; round < 30; round++) begin
      bit bank;
      int extra;
      bank = 1'(round % 2);
      draw_bands(rnd_between(2 * int'(EDGE), 2 * int'(SEGS)));
      case (round % 3)
        0: extra = 0;
        1: extra = int'(SEGS) / 4;
        default: extra = 2 * int'(SEGS);
      endcase
      run_event(band_event(bank, rnd_between(20, 100), extra, 0), bank, int'(rnd(3)),
                $sformatf("imports %0d", round));
    end
    for (int round = 0; round < 4; round++) begin
      bit bank;
      int length;
      string label;
      bank = 1'(round % 2);
      label = $sformatf("imports busy %0d", round);
      length = round < 2 ? int'(STREAM_DEPTH) : rnd_between(2 * int'(EDGE), int'(STREAM_DEPTH));
      draw_bands(length - 2 * int'(EDGE));
      open_event_timed(bank);
      stall_cycles = 0;
      queue_event(band_event(bank, 100, round % 2 == 0 ? 0 : int'(SEGS), 1), 0, 0);
      wait_final(bank, label);
      check_event(bank, label);
      check_busy(bank, length, label);
      checks++;
      if (stall_cycles != 0) fail(label, $sformatf("%0d stall cycles", stall_cycles));
    end
  endtask

  // The largest disjoint set of four-layer candidates over every segment of the bands and the
  // links fills the live bound with imports. Copies on the first two channels then replace them
  // while every port takes a candidate in every cycle. A port takes each reference once, so its
  // positions stay distinct.
  task automatic test_imports_exhaust();
    for (int round = 0; round < 2; round++) begin
      cand_list_t lists[PORTS];
      cand_list_t cands;
      int used[MAX_LAYERS];
      int members[PORTS];
      int longest;
      int total;
      bit bank;
      string label;
      bank = 1'(round);
      label = $sformatf("imports exhaust %0d", round);
      draw_bands(2 * int'(SEGS));
      for (int layer = 0; layer < int'(LAYERS); layer++) begin
        int order[$];
        band_seg_t shuffled[$];
        foreach (layer_segs[layer][n]) order.push_back(n);
        shuffle(order);
        foreach (order[n]) begin
          int at;
          at = order[n];
          shuffled.push_back(layer_segs[layer][at]);
        end
        layer_segs[layer] = shuffled;
        used[layer] = 0;
      end
      for (int port = 0; port < int'(PORTS); port++) members[port] = 0;
      open_event_timed(bank);

      // Members, each on a lane of the last channel whose reference layer is in its mask
      for (int k = 0; k < int'(BAND_LIVE_BOUND); k++) begin
        logic [MAX_LAYERS-1:0] mask;
        tt_cand_t c;
        int port;
        mask = '0;
        for (int j = 0; j < 4; j++) mask[(4*k+j)%int'(LAYERS)] = 1'b1;
        port = -1;
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (mask[ref_layer(lane)]) port = 2 * int'(LANES) + lane;
        end
        if (port < 0) continue;
        c = new_cand(bank, port, mask);
        for (int layer = 0; layer < int'(LAYERS); layer++) begin
          if (mask[layer]) begin
            c.segid[layer] = layer_segs[layer][used[layer]].segid;
            if (layer == ref_layer(port % int'(LANES))) begin
              c.ref_fwd = layer_segs[layer][used[layer]].fwd;
            end
            used[layer]++;
          end
        end
        lists[port].push_back(c);
        members[port]++;
      end
      longest = 0;
      for (int port = 0; port < int'(PORTS); port++) begin
        if (members[port] > longest) longest = members[port];
      end

      // Copies of members whose reference the port has not used, up to a full stream per port
      for (int port = 0; port < int'(PORTS); port++) begin
        int reference;
        int order[$];
        bit taken[string];
        reference = ref_layer(port % int'(LANES));
        foreach (lists[port][n]) taken[$sformatf("%h", lists[port][n].segid[reference])] = 1;
        for (int other = 0; other < int'(PORTS); other++) begin
          foreach (lists[other][n]) begin
            if (n < members[other] && lists[other][n].mask[reference]) begin
              order.push_back(other * int'(STREAM_DEPTH) + n);
            end
          end
        end
        shuffle(order);
        foreach (order[n]) begin
          tt_cand_t member;
          tt_cand_t c;
          string key;
          int member_port;
          int member_index;
          if (lists[port].size() >= int'(STREAM_DEPTH)) break;
          member_port = order[n] / int'(STREAM_DEPTH);
          member_index = order[n] % int'(STREAM_DEPTH);
          member = lists[member_port][member_index];
          key = $sformatf("%h", member.segid[reference]);
          if (taken.exists(key)) continue;
          taken[key] = 1;
          c = new_cand(bank, port, member.mask);
          c.segid = member.segid;
          foreach (layer_segs[reference][m]) begin
            if (layer_segs[reference][m].segid == member.segid[reference]) begin
              c.ref_fwd = layer_segs[reference][m].fwd;
            end
          end
          lists[port].push_back(c);
        end
      end
      total = 0;
      for (int port = 0; port < int'(PORTS); port++) total += members[port];
      $display("%s: %0d disjoint candidates for a live bound of %0d and %0d slots", label, total,
               BAND_LIVE_BOUND, SLOTS);

      // The set first, then every port in every cycle
      for (int port = 0; port < int'(PORTS); port++) begin
        foreach (lists[port][n]) begin
          if (n < members[port]) push_cand(lists[port][n], 0);
        end
      end
      for (int port = 0; port < int'(PORTS); port++) begin
        foreach (lists[port][n]) begin
          if (n >= members[port]) push_cand(lists[port][n], n == members[port] ?
                                            longest + 4 - members[port] : 0);
        end
      end
      push_ends(bank, 0);
      stall_cycles = 0;
      wait_final(bank, label);
      check_event(bank, label);
      checks++;
      if (stall_cycles != 0) fail(label, $sformatf("%0d stall cycles", stall_cycles));
      $display("%s: %0d candidates taken with %0d stall cycles", label, accept_cycle[bank].num(),
               stall_cycles);
    end
  endtask

  // MAIN
  string test_name;
  string seed;

  initial begin
    wait (enable_i);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("seed=%s", seed)) seed = "oak";
    if (!(test_name inside {"all", "ports", "chain", "random", "banks", "dense", "reuse",
                            "exhaust", "back_to_back", "reset_open", "clear_twice",
                            "clear_after_final", "imports", "imports_exhaust"})) begin
      $fatal(1, "unknown test %s", test_name);
    end
    rng_state = seed_hash(seed) ^ 64'(LAYERS);
    cycle = 0;
    errors = 0;
    checks = 0;
    events_checked = 0;
    stall_cycles = 0;
    for (int bank = 0; bank < 2; bank++) begin
      bank_start[bank] = 0;
      for (int port = 0; port < int'(PORTS); port++) begin
        port_ended[bank][port] = 0;
        next_yproj[bank][port] = -8000;
        next_sub[bank][port]   = 0;
      end
    end
    rst_n   = 1'b0;
    ev_open = 1'b0;
    ev_tag  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_name inside {"all", "ports"}) test_ports();
    if (test_name inside {"all", "chain"}) test_chain();
    if (test_name inside {"all", "random"}) test_random();
    if (test_name inside {"all", "banks"}) test_banks();
    if (test_name inside {"all", "dense"}) test_dense();
    if (test_name inside {"all", "reuse"}) test_reuse();
    if (test_name inside {"all", "exhaust"}) test_exhaust();
    if (test_name inside {"all", "back_to_back"}) test_back_to_back();
    if (test_name inside {"all", "reset_open"}) test_reset_open();
    if (test_name inside {"all", "clear_twice"}) test_clear_twice();
    if (test_name inside {"all", "clear_after_final"}) test_clear_after_final();
    if (test_name inside {"all", "imports"}) test_imports();
    if (test_name inside {"all", "imports_exhaust"}) test_imports_exhaust();

    $display("%0d layers: %0d events, %0d checks, %0d errors", LAYERS, events_checked, checks,
             errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
