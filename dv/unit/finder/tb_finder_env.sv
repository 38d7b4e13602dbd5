// Stimulus, candidate model and checks for one finder build.
module tb_finder_env
  import tt_pkg::*;
  import tb_stream_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT
) (
    input logic enable_i
);

  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned DEPTH = tt_stream_depth(BUILD);
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned LANES = LAYERS - 3;
  localparam int unsigned CHANNEL = 1;
  localparam int unsigned WatchdogCycles = 1_000_000;
  localparam int unsigned KINDS = 7;

  typedef enum int unsigned {
    KIND_RANDOM,
    KIND_EQUAL_Y,
    KIND_TRACKS,
    KIND_EDGES,
    KIND_EMPTY,
    KIND_FULL,
    KIND_TURN
  } tb_kind_e;

  logic                              clk;
  logic                              rst_n;
  logic                              start;
  logic                              be_bank;
  logic                              cfg_bank;
  tt_evcfg_t [       1:0]            evcfg;
  tt_entry_t [LAYERS-1:0][DEPTH-1:0] stream;
  logic      [LAYERS-1:0][COUNT_W:0] count;
  logic                              walk_done;
  logic      [ LANES-1:0]            cand_valid;
  tt_cand_t  [ LANES-1:0]            cand;
  logic      [ LANES-1:0][      1:0] cand_ready;
  logic                              event_done;
  logic                              event_done_bank;

  tt_finder #(
      .BUILD  (BUILD),
      .CHANNEL(CHANNEL)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .start_i          (start),
      .be_bank_i        (be_bank),
      .cfg_bank_i       (cfg_bank),
      .evcfg_i          (evcfg),
      .stream_i         (stream),
      .count_i          (count),
      .walk_done_o      (walk_done),
      .cand_valid_o     (cand_valid),
      .cand_o           (cand),
      .cand_ready_i     (cand_ready),
      .event_done_o     (event_done),
      .event_done_bank_o(event_done_bank)
  );

  initial begin
    clk = 1'b0;
    wait (enable_i);
    forever #1 clk = !clk;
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

  // STREAM BUILDING
  // Segments get distinct (source, index) pairs per layer and are sorted by the key of the spec.
  // Once the local ids of a layer are used up, the stream fills with imports.
  tt_entry_t build[LAYERS][$];
  int unsigned free_ids[LAYERS][4][$];
  tt_entry_t next_stream[LAYERS][DEPTH];
  tt_entry_t [LAYERS-1:0][DEPTH-1:0] stream_next;
  int unsigned next_count[LAYERS];
  logic [WINDOW_W-1:0] next_dy[LAYERS];
  logic [WINDOW_W-1:0] next_da[LAYERS];

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic void reset_build();
    for (int layer = 0; layer < LAYERS; layer++) begin
      build[layer].delete();
      for (int source = 0; source < 4; source++) begin
        int number;
        number = source < 2 ? int'(SEGS) : int'(tt_edge_segs(BUILD));
        free_ids[layer][source].delete();
        for (int index = 0; index < number; index++) free_ids[layer][source].push_back(index);
        for (int n = number - 1; n > 0; n--) begin
          int unsigned other;
          int unsigned swap;
          other = rnd(n + 1);
          swap = free_ids[layer][source][n];
          free_ids[layer][source][n] = free_ids[layer][source][other];
          free_ids[layer][source][other] = swap;
        end
      end
    end
  endfunction

  function automatic void add(int layer, int sub, int yproj, int alpha, int half);
    tt_entry_t entry;
    int source;
    if (build[layer].size() >= DEPTH) return;
    source = half;
    if (free_ids[layer][source].size() == 0) source = 1 - half;
    if (free_ids[layer][source].size() == 0) source = free_ids[layer][2].size() > 0 ? 2 : 3;
    entry.sub   = SUB_W'(sub);
    entry.yproj = YPROJ_W'(clamp(yproj, -8192, 8191));
    entry.alpha = ALPHA_W'(clamp(alpha, -2048, 2047));
    entry.source = tt_source_e'(source);
    entry.index = INDEX_W'(free_ids[layer][source].pop_front());
    build[layer].push_back(entry);
  endfunction

  function automatic void add_noise(int layer, int number, int sub_span, int y_span);
    for (int n = 0; n < number; n++) begin
      add(layer, rnd_between(0, sub_span), rnd_between(-y_span, y_span), rnd_between(-300, 300),
          int'(rnd(2)));
    end
  endfunction

  function automatic void add_track(int sub, int yproj, int alpha, int jitter_y, int jitter_a,
                                    int skip_percent);
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (int'(rnd(100)) >= skip_percent) begin
        add(layer, sub, yproj + rnd_between(-jitter_y, jitter_y), alpha + rnd_between(
            -jitter_a, jitter_a), int'(rnd(2)));
      end
    end
  endfunction

  function automatic void finish_build();
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int i = 1; i < build[layer].size(); i++) begin
        tt_entry_t entry;
        int j;
        entry = build[layer][i];
        j = i - 1;
        while (j >= 0 && entry_key(
            build[layer][j]
        ) > entry_key(
            entry
        )) begin
          build[layer][j+1] = build[layer][j];
          j--;
        end
        build[layer][j+1] = entry;
      end
      next_count[layer] = build[layer].size();
      for (int j = 0; j < DEPTH; j++) begin
        if (j < build[layer].size()) begin
          next_stream[layer][j] = build[layer][j];
        end else begin
          next_stream[layer][j] = $bits(tt_entry_t)'({rnd(1 << 30), rnd(1 << 30)});
        end
      end
    end
  endfunction

  function automatic logic [WINDOW_W-1:0] pick_window(int typical);
    case (rnd(
        8
    ))
      0: return '0;
      1: return 12'hfff;
      2: return WINDOW_W'(rnd(4096));
      default: return WINDOW_W'(rnd(typical + 1));
    endcase
  endfunction

  // Fill build[] and the windows for one event of the given kind
  function automatic void make_event(tb_kind_e kind);
    int tracks;
    reset_build();
    for (int layer = 0; layer < LAYERS; layer++) begin
      next_dy[layer] = pick_window(40);
      next_da[layer] = pick_window(30);
    end
    case (kind)
      KIND_RANDOM: begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          add_noise(layer, int'(rnd(DEPTH + 1)), 3, rnd(2) == 0 ? 400 : 8191);
        end
      end
      KIND_EQUAL_Y: begin
        // A handful of y values shared by every layer, so windows hold many equal entries
        int values[4];
        foreach (values[n]) values[n] = rnd_between(-3000, 3000);
        for (int layer = 0; layer < LAYERS; layer++) begin
          int number;
          number = int'(rnd(DEPTH + 1));
          for (int n = 0; n < number; n++) begin
            add(layer, int'(rnd(2)), values[rnd(4)], rnd_between(-40, 40), int'(rnd(2)));
          end
        end
      end
      KIND_TRACKS: begin
        tracks = int'(rnd(SEGS)) + 1;
        for (int n = 0; n < tracks; n++) begin
          add_track(int'(rnd(3)), rnd_between(-7000, 7000), rnd_between(-1500, 1500), 6, 5, 15);
        end
        for (int layer = 0; layer < LAYERS; layer++) add_noise(layer, int'(rnd(SEGS / 2)), 2, 7000);
        for (int layer = 0; layer < LAYERS; layer++) begin
          next_dy[layer] = WINDOW_W'(rnd_between(12, 40));
          next_da[layer] = WINDOW_W'(rnd_between(10, 30));
        end
      end
      KIND_EDGES: begin
        // Tracks split over neighbouring subchannels, with mirror entries at the same y
        tracks = int'(rnd(SEGS / 2)) + 1;
        for (int n = 0; n < tracks; n++) begin
          int sub;
          int yproj;
          int alpha;
          sub   = int'(rnd(7));
          yproj = rnd_between(-8000, 8000);
          alpha = rnd_between(-2000, 2000);
          for (int layer = 0; layer < LAYERS; layer++) begin
            int side;
            side = int'(rnd(3));
            if (side != 1) add(layer, sub, yproj + rnd_between(-2, 2), alpha, int'(rnd(2)));
            if (side != 0) add(layer, sub + 1, yproj + rnd_between(-2, 2), alpha, int'(rnd(2)));
          end
        end
        for (int layer = 0; layer < LAYERS; layer++) begin
          next_dy[layer] = WINDOW_W'(rnd(6));
          next_da[layer] = WINDOW_W'(rnd(4));
        end
      end
      KIND_EMPTY: begin
        bit all_empty;
        all_empty = rnd(3) == 0;
        tracks = int'(rnd(SEGS / 2));
        for (int n = 0; n < tracks; n++) add_track(0, rnd_between(-7000, 7000), 0, 3, 3, 10);
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (all_empty || rnd(2) == 0) build[layer].delete();
        end
      end
      KIND_FULL: begin
        for (int n = 0; n < int'(SEGS); n++) begin
          add_track(int'(rnd(2)), rnd_between(-8000, 8000), rnd_between(-2000, 2000), 8, 8, 5);
        end
        for (int layer = 0; layer < LAYERS; layer++) add_noise(layer, DEPTH, 2, 8191);
      end
      KIND_TURN: make_turn();
      default:   ;
    endcase
    finish_build();
  endfunction

  // DR-6 turn pattern: every non-reference layer of lane 0 crowds its own gap between two reference
  // points, so the reference waits once per layer while the other layers hit.
  function automatic void make_turn();
    int reference;
    int points;
    int gap;
    int filler;
    int spacing;
    int others[$];
    reference = model_ref_layer(0);
    points = LAYERS;
    spacing = 14000 / points;
    filler = DEPTH - points;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (layer != reference) others.push_back(layer);
      next_dy[layer] = 12'd20;
      next_da[layer] = 12'hfff;
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int point = 0; point < points; point++) begin
        add(layer, 0, -7000 + point * spacing, 0, point % 2);
      end
    end
    for (int n = 0; n < filler; n++) add(reference, 7, n, 0, n % 2);
    gap = 0;
    foreach (others[n]) begin
      int low;
      low = -7000 + gap * spacing + 100;
      for (int f = 0; f < filler; f++) begin
        add(others[n], 0, low + (f * (spacing - 200)) / filler, 0, f % 2);
      end
      gap = (gap + 1) % (points - 1);
    end
  endfunction

  // MODEL
  // The candidate set follows the track finding rule of the interface specification directly.
  function automatic int model_ref_layer(int lane);
    int order[$];
    for (int distance = 0; distance < 2 * LAYERS; distance++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        int offset;
        offset = 2 * layer - (LAYERS - 1);
        if (offset < 0) offset = -offset;
        if (offset == distance) order.push_back(layer);
      end
    end
    return order[lane];
  endfunction

  function automatic int distance(int a, int b);
    return a > b ? a - b : b - a;
  endfunction

  tt_cand_t model_out[$];

  function automatic void model_event(logic bank);
    model_out.delete();
    for (int lane = 0; lane < LANES; lane++) begin
      int reference;
      reference = model_ref_layer(lane);
      for (int r = 0; r < next_count[reference]; r++) begin
        tt_entry_t ref_entry;
        tt_cand_t candidate;
        int layers;
        ref_entry = next_stream[reference][r];
        candidate = '0;
        candidate.be_bank = bank;
        candidate.channel = CHANNEL_W'(CHANNEL);
        candidate.lane = LANE_W'(lane);
        candidate.ref_sub = ref_entry.sub;
        candidate.ref_yproj = ref_entry.yproj;
        candidate.ref_fwd = ref_entry.fwd;
        candidate.mask[reference] = 1'b1;
        candidate.segid[reference] = '{source: ref_entry.source, index: ref_entry.index};
        layers = 1;
        for (int layer = 0; layer < LAYERS; layer++) begin
          int seen;
          if (layer == reference) continue;
          seen = 0;
          for (int j = 0; j < next_count[layer] && seen < 2; j++) begin
            tt_entry_t entry;
            entry = next_stream[layer][j];
            if (entry.sub == ref_entry.sub && distance(
                    int'(entry.yproj), int'(ref_entry.yproj)
                ) <= int'(next_dy[layer])) begin
              seen++;
              if (distance(int'(entry.alpha), int'(ref_entry.alpha)) <= int'(next_da[layer])) begin
                candidate.mask[layer]  = 1'b1;
                candidate.segid[layer] = '{source: entry.source, index: entry.index};
                layers++;
                break;
              end
            end
          end
        end
        if (layers >= 4) model_out.push_back(candidate);
      end
    end
  endfunction

  // PORT ORDER
  // Within one port the candidates follow the order of their reference entries in the stream.
  longint last_key[LANES];
  bit last_valid[LANES];

  function automatic void check_port_order(int lane, tt_cand_t candidate);
    tt_entry_t reference;
    longint key;
    reference = '0;
    reference.sub = candidate.ref_sub;
    reference.yproj = candidate.ref_yproj;
    reference.source = candidate.segid[model_ref_layer(lane)].source;
    reference.index = candidate.segid[model_ref_layer(lane)].index;
    key = entry_key(reference);
    if (int'(candidate.lane) != lane) begin
      errors++;
      $error("event %0d: candidate of lane %0d on the port of lane %0d", dones, candidate.lane,
             lane);
    end
    if (last_valid[lane] && key <= last_key[lane]) begin
      errors++;
      $error("event %0d: lane %0d out of reference order, key %0h after %0h", dones, lane, key,
             last_key[lane]);
    end
    last_key[lane]   = key;
    last_valid[lane] = 1'b1;
  endfunction

  // MONITOR
  tt_cand_t expected[2][$];
  tt_cand_t received[2][$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned launches;
  int unsigned walks;
  int unsigned dones;
  int unsigned start_cycle[2];
  int unsigned bound[2];
  bit deferred[2];
  logic event_bank[2];
  int unsigned stalls;
  int unsigned total_candidates;
  int unsigned turn_walk_max;
  int unsigned turn_bound;
  int worst_slack;  // smallest W minus walk over turn events without stalls
  bit turn_event[2];

  initial
    forever begin
      @(posedge clk);
      if (enable_i && rst_n) begin
        cycle <= cycle + 1;
        if (cycle > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);

        if (start) begin
          start_cycle[launches%2] = cycle;
          launches++;
          stalls = 0;
        end
        if (launches > walks && (u_dut.lane_busy & ~u_dut.push_ready) != '0) stalls++;

        for (int lane = 0; lane < LANES; lane++) begin
          if (cand_valid[lane] && cand_ready[lane][cand[lane].be_bank]) begin
            check_port_order(lane, cand[lane]);
            received[dones%2].push_back(cand[lane]);
          end
        end

        if (walk_done) begin
          int unsigned walk;
          if (walks >= launches) begin
            errors++;
            $error("walk_done without a walk");
          end
          // The walk ends in the cycle before walk_done, and the start cycle loads the first entries
          walk = cycle - start_cycle[walks%2] - 1;
          if (!deferred[walks%2]) begin
            if (walk > bound[walks%2] + stalls) begin
              errors++;
              $error("walk of event %0d took %0d cycles, bound %0d with %0d stall cycles", walks,
                     walk, bound[walks%2], stalls);
            end
            if (stalls == 0 && turn_event[walks%2] &&
              int'(bound[walks%2]) - int'(walk) < worst_slack) begin
              worst_slack = int'(bound[walks%2]) - int'(walk);
              turn_walk_max = walk;
              turn_bound = bound[walks%2];
            end
          end
          walks++;
        end

        if (event_done) begin
          bit slot;
          slot = dones[0];
          if (dones >= walks) begin
            errors++;
            $error("event_done before walk_done");
          end
          if (event_done_bank != event_bank[slot]) begin
            errors++;
            $error("event %0d done with bank %0d", dones, event_done_bank);
          end
          foreach (received[slot][n]) begin
            int found;
            found = -1;
            foreach (expected[slot][m]) begin
              if (expected[slot][m] == received[slot][n]) begin
                found = m;
                break;
              end
            end
            if (found < 0) begin
              errors++;
              $error("event %0d: unexpected candidate %p", dones, received[slot][n]);
            end else begin
              expected[slot].delete(found);
            end
          end
          foreach (expected[slot][m]) begin
            errors++;
            $error("event %0d: missing candidate %p", dones, expected[slot][m]);
          end
          total_candidates += received[slot].size();
          received[slot].delete();
          for (int lane = 0; lane < LANES; lane++) last_valid[lane] = 1'b0;
          dones++;
        end
      end
    end

  // READY
  // The ready of each bank is drawn on its own, so a port that took the ready of the wrong bank
  // would lose or repeat candidates.
  int unsigned ready_percent;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < 2; bank++) begin
        cand_ready[lane][bank] <= rnd(100) < ready_percent;
      end
    end
  end

  // STIMULUS
  string seed;
  int unsigned events;

  task automatic run_event(int unsigned number, tb_kind_e kind, bit chain);
    int unsigned slot;
    int unsigned longest;
    logic bank;
    logic config_bank;
    slot = number % 2;

    // The walk of the previous event must be over, and its candidates too unless chained
    while (walks < number || dones + 1 < number || (!chain && dones < number)) @(posedge clk);
    deferred[slot] = dones < number;

    make_event(kind);
    bank = rnd(2) != 0;
    config_bank = rnd(2) != 0;
    longest = 0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (next_count[layer] > longest) longest = next_count[layer];
    end
    model_event(bank);
    expected[slot] = model_out;
    bound[slot] = longest + (LAYERS - 1) * ((longest + 7) / 8);
    event_bank[slot] = bank;
    turn_event[slot] = kind == KIND_TURN;
    ready_percent = kind == KIND_TURN ? 100 : (rnd(3) == 0 ? 100 : rnd_between(5, 100));

    // The streams are written as one vector, because Verilator 5.052 lost the nonblocking writes
    // of single entries at depths of 72 and 78.
    for (int layer = 0; layer < LAYERS; layer++) begin
      count[layer] <= (COUNT_W + 1)'(next_count[layer]);
      for (int j = 0; j < DEPTH; j++) stream_next[layer][j] = next_stream[layer][j];
    end
    stream <= stream_next;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      logic [WINDOW_W-1:0] other;
      other = WINDOW_W'(rnd(4096));
      evcfg[config_bank].dy[layer]  <= layer < LAYERS ? next_dy[layer] : other;
      evcfg[config_bank].da[layer]  <= layer < LAYERS ? next_da[layer] : other;
      evcfg[!config_bank].dy[layer] <= WINDOW_W'(rnd(4096));
      evcfg[!config_bank].da[layer] <= WINDOW_W'(rnd(4096));
    end
    cfg_bank <= config_bank;
    be_bank <= bank;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    cfg_bank <= !config_bank;
    be_bank <= !bank;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      evcfg[config_bank].dy[layer] <= WINDOW_W'(rnd(4096));
      evcfg[config_bank].da[layer] <= WINDOW_W'(rnd(4096));
    end
  endtask

  initial begin
    wait (enable_i);
    if (!$value$plusargs("seed=%s", seed)) seed = "oak";
    if (!$value$plusargs("events=%d", events)) events = 42;
    rng_state = seed_hash(seed) ^ 64'(LAYERS);
    cycle = 0;
    errors = 0;
    launches = 0;
    walks = 0;
    dones = 0;
    stalls = 0;
    total_candidates = 0;
    turn_walk_max = 0;
    turn_bound = 0;
    worst_slack = 1 << 30;
    ready_percent = 100;
    for (int lane = 0; lane < LANES; lane++) last_valid[lane] = 1'b0;
    evcfg = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      count[layer] = '0;
      for (int j = 0; j < DEPTH; j++) stream[layer][j] = '0;
    end
    start = 1'b0;
    be_bank = 1'b0;
    cfg_bank = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned number = 0; number < events; number++) begin
      tb_kind_e kind;
      bit chain;
      kind  = tb_kind_e'(number % KINDS);
      // Every fifth event starts while the previous one still holds candidates in its queues
      chain = number % 5 == 3;
      if (chain) ready_percent = 3;
      run_event(number, kind, chain);
    end
    while (dones < events) @(posedge clk);
    repeat (4) @(posedge clk);

    $display("finder %0d layers: %0d events, %0d candidates, %0d errors", LAYERS, events,
             total_candidates, errors);
    $display("finder %0d layers: tightest turn walk %0d cycles against W = %0d", LAYERS,
             turn_walk_max, turn_bound);
    if (errors == 0 && total_candidates > 0 && turn_walk_max > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
