// Stimulus, stream model and checks for one z-channel selector build.
module tb_zsel_env
  import tt_pkg::*;
  import tb_stream_pkg::*;
#(
    parameter tt_build_t   BUILD = TT_BUILD_DEFAULT,
    parameter int unsigned LAYER = 2
) (
    input logic enable_i
);

  localparam int unsigned DEPTH = tt_stream_depth(BUILD);
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned EDGE = tt_edge_segs(BUILD);
  localparam int unsigned IMPORTS = 2 * EDGE;
  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam int unsigned WatchdogCycles = 400_000;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 ev_open;
  tt_tag_t                              ev_tag;
  logic       [         1:0]            close_valid;
  tt_close_t  [         1:0]            close;
  logic       [         1:0]            proj_valid;
  tt_proj_t   [         1:0]            proj;
  logic       [         1:0]            imp_valid;
  tt_import_t [         1:0]            imp;
  tt_evcfg_t  [         1:0]            evcfg;
  logic                                 cfg_bank;
  logic                                 open_bank;  // bank of the next processed open
  logic                                 fe_start;
  logic       [CHANNELS-1:0]            walk_done;
  tt_entry_t  [CHANNELS-1:0][DEPTH-1:0] stream;
  logic       [CHANNELS-1:0][COUNT_W:0] count;
  logic                                 import_idle;

  tt_zsel #(
      .BUILD(BUILD),
      .LAYER(LAYER)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ev_open_i    (ev_open),
      .ev_tag_i     (ev_tag),
      .close_i      (close),
      .close_valid_i(close_valid),
      .proj_valid_i (proj_valid),
      .proj_i       (proj),
      .imp_valid_i  (imp_valid),
      .imp_i        (imp),
      .evcfg_i      (evcfg),
      .fe_cfg_bank_i(cfg_bank),
      .fe_start_i   (fe_start),
      .walk_done_i  (walk_done),
      .stream_o     (stream),
      .count_o      (count),
      .import_idle_o(import_idle)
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

  // MODEL
  // Every channel keeps a list ordered by the stream key. The import queue, the link closes and
  // the choice of the insertion ports follow section "Insertion of imports".
  tt_entry_t model[CHANNELS][$];
  tt_entry_t staged[CHANNELS][$];  // words taken by the ports in the previous cycle
  tt_import_t queue[$];
  logic [QIDX_W-1:0] fe_qidx;
  bit closed[2];
  logic [CHANNELS-1:0] walk_pending;
  bit clear;
  int unsigned cycle;
  int unsigned errors;
  int unsigned compared;
  int unsigned ties;
  int unsigned source_ties;  // equal subchannel and yproj of an import and another source
  int unsigned imports_taken;
  int unsigned double_takes;
  int unsigned mixed_cycles;  // a link word and an import in the same cycle
  int unsigned full_queues;
  int unsigned queued_clears;
  int unsigned split_walks;  // walks whose finders ended in different cycles
  int unsigned idle_checks;

  function automatic void model_insert(int channel, tt_entry_t entry);
    int position;
    position = model[channel].size();
    for (int j = 0; j < model[channel].size(); j++) begin
      if (entry_before(entry, model[channel][j])) begin
        position = j;
        break;
      end
    end
    if (position > 0 && model[channel][position-1].sub == entry.sub &&
        model[channel][position-1].yproj == entry.yproj) begin
      ties++;
      if (model[channel][position-1].source != entry.source &&
          (model[channel][position-1].source[1] || entry.source[1])) begin
        source_ties++;
      end
    end
    model[channel].insert(position, entry);
  endfunction

  function automatic tt_entry_t import_entry(tt_import_t value, logic [SUB_W-1:0] sub);
    tt_entry_t entry;
    entry.sub    = sub;
    entry.yproj  = value.yproj;
    entry.alpha  = value.alpha;
    entry.source = value.source;
    entry.index  = INDEX_W'(value.index);
    entry.fwd    = '{side: FWD_NONE, number: '0};
    return entry;
  endfunction

  function automatic tt_entry_t link_entry(tt_proj_t value, logic [SUB_W-1:0] sub);
    tt_entry_t entry;
    entry.sub    = sub;
    entry.yproj  = value.yproj;
    entry.alpha  = value.alpha;
    entry.source = value.source;
    entry.index  = value.index;
    entry.fwd    = value.fwd;
    return entry;
  endfunction

  // One cycle of the ports: the link word where there is one, else the next import. Only a layer
  // whose links have both closed or are disabled takes two imports in a cycle.
  function automatic void model_ports();
    bit drain;
    int wanted;
    int taken;
    tt_import_t taken_imports[$];
    drain = 1;
    for (int link = 0; link < 2; link++) begin
      if (!closed[link] && evcfg[cfg_bank].link_enable[2*LAYER+link]) drain = 0;
    end
    if (drain) wanted = int'(!proj_valid[0]) + int'(!proj_valid[1]);
    else wanted = int'(!proj_valid[0] || !proj_valid[1]);
    taken = wanted < queue.size() ? wanted : queue.size();
    for (int n = 0; n < taken; n++) taken_imports.push_back(queue.pop_front());
    imports_taken += taken;
    if (taken == 2) double_takes++;
    if (taken > 0 && proj_valid != 2'b00) mixed_cycles++;

    for (int link = 0; link < 2; link++) begin
      tt_entry_t entry;
      tt_import_t value;
      bit from_queue;
      if (!proj_valid[link] && taken_imports.size() == 0) continue;
      from_queue = !proj_valid[link];
      if (from_queue) value = taken_imports.pop_front();
      for (int channel = 0; channel < CHANNELS; channel++) begin
        tt_zsel_entry_t lookup;
        lookup = evcfg[cfg_bank].zsel[LAYER][from_queue ? value.padrow : proj[link].padrow][channel];
        if (lookup.member) begin
          entry = from_queue ? import_entry(value, lookup.sub) : link_entry(proj[link], lookup.sub);
          staged[channel].push_back(entry);
        end
      end
    end
  endfunction

  initial
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (cycle > WatchdogCycles) begin
        $fatal(1, "watchdog expired after %0d cycles", cycle);
      end
      if (rst_n) begin
        // Compare the state of the cycle that ends here
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (int'(count[channel]) != model[channel].size()) begin
            errors++;
            $error("cycle %0d channel %0d count %0d, expected %0d", cycle, channel, count[channel],
                   model[channel].size());
          end else begin
            for (int j = 0; j < model[channel].size(); j++) begin
              if (stream[channel][j] != model[channel][j]) begin
                errors++;
                $error("cycle %0d channel %0d entry %0d is %h, expected %h", cycle, channel, j,
                       stream[channel][j], model[channel][j]);
              end
            end
            compared++;
          end
        end
        if (import_idle != (queue.size() == 0)) begin
          errors++;
          $error("cycle %0d import_idle %0b with %0d imports queued", cycle, import_idle,
                 queue.size());
        end
        idle_checks++;

        // Advance the model by this edge. The sorters clear in the cycle in which the last pending
        // walk ends.
        clear = walk_pending != '0 && (walk_pending & ~walk_done) == '0;
        if (fe_start) walk_pending = '1;
        else walk_pending &= ~walk_done;
        if (clear) begin
          if (queue.size() > 0) queued_clears++;
          for (int channel = 0; channel < CHANNELS; channel++) begin
            model[channel].delete();
            staged[channel].delete();
          end
          queue.delete();
        end else begin
          for (int channel = 0; channel < CHANNELS; channel++) begin
            foreach (staged[channel][n]) model_insert(channel, staged[channel][n]);
            staged[channel].delete();
          end
          model_ports();
          if (queue.size() < IMPORTS && queue.size() + int'(imp_valid[0]) + int'(imp_valid[1]) ==
              IMPORTS) begin
            full_queues++;
          end
          for (int side = 0; side < 2; side++) begin
            if (imp_valid[side]) queue.push_back(imp[side]);
          end
        end
        if (ev_open && ev_tag.processed) begin
          fe_qidx = ev_tag.qidx;
          closed  = '{0, 0};
        end else if (clear) begin
          closed = '{0, 0};
        end else begin
          for (int link = 0; link < 2; link++) begin
            if (close_valid[link] && close[link].qidx == fe_qidx) closed[link] = 1;
          end
        end
      end else begin
        walk_pending = '0;
      end
    end

  // STIMULUS
  string seed;
  int unsigned events;
  int unsigned order[2][SEGS];
  int unsigned import_order[2][EDGE];

  task automatic configure();
    for (int bank = 0; bank < 2; bank++) begin
      for (int padrow = 0; padrow < NUM_PADROWS; padrow++) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          evcfg[bank].zsel[LAYER][padrow][channel].member <= rnd(4) != 0;
          evcfg[bank].zsel[LAYER][padrow][channel].sub <= SUB_W'(rnd(4));
        end
      end
      for (int link = 0; link < 2; link++) begin
        evcfg[bank].link_enable[2*LAYER+link] <= rnd(8) != 0;
      end
    end
    open_bank = rnd(2) != 0;
  endtask

  // The front-end start and the end of every finder's walk, in one cycle or spread over a few
  task automatic run_walk(bit quick);
    int unsigned end_at[CHANNELS];
    int unsigned last;
    bit spread;

    spread = !quick && rnd(3) != 0;
    last = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      end_at[channel] = quick ? 0 : (spread ? rnd(6) : 2);
      if (end_at[channel] > last) last = end_at[channel];
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (end_at[channel] != last) begin
        split_walks++;
        break;
      end
    end

    fe_start <= 1'b1;
    @(posedge clk);
    fe_start <= 1'b0;
    for (int unsigned elapsed = 0; elapsed <= last; elapsed++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        walk_done[channel] <= end_at[channel] == elapsed;
      end
      @(posedge clk);
    end
    walk_done <= '0;
  endtask

  // One event: the open, words of both links with their closes and imports of both sides, then
  // the walk that clears the sorters. Every fifth event fills both links and sends every import at
  // once, so the queue fills while no port is free.
  task automatic run_event(int unsigned number);
    int unsigned target[2];
    int unsigned sent[2];
    int unsigned import_target[2];
    int unsigned import_sent[2];
    int unsigned import_start[2];
    int unsigned close_at[2];
    int unsigned rate;
    int unsigned import_rate;
    int unsigned elapsed;
    int y_span;
    bit flood;
    bit enabled[2];
    bit closing[2];
    bit done;
    logic [QIDX_W-1:0] qidx;

    configure();
    flood = number % 5 == 4;
    rate = flood ? 100 : rnd_between(30, 100);
    import_rate = flood ? 100 : rnd_between(20, 100);
    y_span = rnd(3) == 0 ? 4 : (rnd(2) == 0 ? 200 : 8191);
    qidx = QIDX_W'(rnd(1 << QIDX_W));

    // Open the event, with an unprocessed open of another entry now and then
    @(posedge clk);
    ev_open <= 1'b1;
    ev_tag <= '0;
    ev_tag.processed <= 1'b1;
    ev_tag.qidx <= qidx;
    ev_tag.cfg_bank <= open_bank;
    @(posedge clk);
    cfg_bank <= open_bank;
    ev_open <= rnd(4) == 0;
    ev_tag.processed <= 1'b0;
    ev_tag.qidx <= qidx + 1'b1;
    @(posedge clk);
    ev_open <= 1'b0;

    for (int link = 0; link < 2; link++) begin
      enabled[link] = evcfg[cfg_bank].link_enable[2*LAYER+link];
      target[link] = !enabled[link] ? 0 : (flood ? SEGS : rnd(SEGS + 1));
      sent[link] = 0;
      close_at[link] = 0;
      closing[link] = 0;
      for (int n = 0; n < int'(SEGS); n++) order[link][n] = n;
      for (int n = int'(SEGS) - 1; n > 0; n--) begin
        int unsigned other;
        int unsigned swap;
        other = rnd(n + 1);
        swap = order[link][n];
        order[link][n] = order[link][other];
        order[link][other] = swap;
      end
    end
    for (int side = 0; side < 2; side++) begin
      import_target[side] = flood ? EDGE : rnd(EDGE + 1);
      import_sent[side] = 0;
      import_start[side] = flood ? 0 : rnd(2 * SEGS);
      for (int n = 0; n < int'(EDGE); n++) import_order[side][n] = n;
      for (int n = int'(EDGE) - 1; n > 0; n--) begin
        int unsigned other;
        int unsigned swap;
        other = rnd(n + 1);
        swap = import_order[side][n];
        import_order[side][n] = import_order[side][other];
        import_order[side][other] = swap;
      end
    end

    // Words, closes and imports until all are sent and both links have closed
    elapsed = 0;
    done = 0;
    while (!done) begin
      @(posedge clk);
      for (int link = 0; link < 2; link++) begin
        if (sent[link] < target[link] && rnd(100) < rate) begin
          proj_valid[link] <= 1'b1;
          proj[link].yproj <= YPROJ_W'(rnd_between(-y_span, y_span));
          proj[link].alpha <= ALPHA_W'(rnd_between(-2048, 2047));
          proj[link].source <= link[0] ? SOURCE_HALF1 : SOURCE_HALF0;
          proj[link].fwd.side <= tt_fwd_side_e'(rnd(3));
          proj[link].fwd.number <= XIDX_W'(rnd(EDGE));
          proj[link].index <= INDEX_W'(order[link][sent[link]]);
          proj[link].padrow <= PADROW_W'(rnd(NUM_PADROWS));
          sent[link]++;
          // The close can come with the last word or a few cycles after it
          if (sent[link] == target[link]) close_at[link] = elapsed + rnd(4);
        end else begin
          proj_valid[link] <= 1'b0;
          proj[link] <= $bits(tt_proj_t)'({rnd(1 << 16), rnd(1 << 16), rnd(1 << 16)});
        end
        if (target[link] == 0 && elapsed == 0) close_at[link] = rnd(8);

        // A close of another entry first, then the event's own, and a disabled link may not close
        close_valid[link] <= 1'b0;
        close[link] <= $bits(tt_close_t)'({rnd(1 << 16), rnd(1 << 16), rnd(1 << 16)});
        if (sent[link] == target[link] && !closing[link] && elapsed >= close_at[link]) begin
          closing[link] = 1;
          if (enabled[link] || rnd(2) == 0) begin
            close_valid[link] <= 1'b1;
            close[link].qidx <= qidx;
          end
        end else if (rnd(10) == 0) begin
          close_valid[link] <= 1'b1;
          close[link].qidx <= qidx ^ QIDX_W'(1 + rnd((1 << QIDX_W) - 1));
        end
      end

      for (int side = 0; side < 2; side++) begin
        if (import_sent[side] < import_target[side] && elapsed >= import_start[side] &&
            rnd(100) < import_rate) begin
          imp_valid[side] <= 1'b1;
          imp[side].source <= side == 0 ? SOURCE_LOWER : SOURCE_UPPER;
          imp[side].index <= XIDX_W'(import_order[side][import_sent[side]]);
          imp[side].padrow <= PADROW_W'(rnd(NUM_PADROWS));
          imp[side].yproj <= YPROJ_W'(rnd_between(-y_span, y_span));
          imp[side].alpha <= ALPHA_W'(rnd_between(-2048, 2047));
          import_sent[side]++;
        end else begin
          imp_valid[side] <= 1'b0;
          imp[side] <= $bits(tt_import_t)'({rnd(1 << 16), rnd(1 << 16), rnd(1 << 16)});
          imp[side].source <= side == 0 ? SOURCE_LOWER : SOURCE_UPPER;
        end
      end

      elapsed++;
      done = closing[0] && closing[1] && import_sent[0] == import_target[0] &&
          import_sent[1] == import_target[1];
    end

    // Let the queue drain and the last words settle, or clear with imports in flight
    @(posedge clk);
    proj_valid <= '0;
    imp_valid <= '0;
    close_valid <= '0;
    if (number % 7 != 3) begin
      repeat (rnd_between(2, 6)) @(posedge clk);
      while (!import_idle) @(posedge clk);
      repeat (2) @(posedge clk);
    end
    run_walk(number % 7 == 3);
    repeat (rnd(3)) @(posedge clk);
  endtask

  initial begin
    wait (enable_i);
    if (!$value$plusargs("seed=%s", seed)) seed = "oak";
    if (!$value$plusargs("events=%d", events)) events = 40;
    rng_state = seed_hash(seed) ^ 64'(BUILD.layers);
    cycle = 0;
    errors = 0;
    compared = 0;
    ties = 0;
    source_ties = 0;
    imports_taken = 0;
    double_takes = 0;
    mixed_cycles = 0;
    full_queues = 0;
    queued_clears = 0;
    split_walks = 0;
    idle_checks = 0;
    fe_qidx = '0;
    closed = '{0, 0};
    evcfg = '0;
    cfg_bank = 1'b0;
    open_bank = 1'b0;
    ev_open = 1'b0;
    ev_tag = '0;
    close_valid = '0;
    close = '0;
    proj_valid = '0;
    proj = '0;
    imp_valid = '0;
    imp = '0;
    walk_pending = '0;
    fe_start = 1'b0;
    walk_done = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned number = 0; number < events; number++) begin
      run_event(number);
    end
    repeat (4) @(posedge clk);

    $display("zsel %0d layers: %0d events, %0d stream compares, %0d equal-key inserts, %0d errors",
             BUILD.layers, events, compared, ties, errors);
    $display("zsel %0d layers: %0d imports, %0d cycles with two, %0d beside a link word",
             BUILD.layers, imports_taken, double_takes, mixed_cycles);
    $display(
        "zsel %0d layers: %0d equal yproj beside an import, %0d queues filled to %0d, %0d clears with imports queued",
        BUILD.layers, source_ties, full_queues, IMPORTS, queued_clears);
    $display("zsel %0d layers: %0d walks ended over several cycles", BUILD.layers, split_walks);
    if (errors == 0 && ties > 0 && source_ties > 0 && double_takes > 0 && mixed_cycles > 0 &&
        full_queues > 0 && queued_clears > 0 && split_walks > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
