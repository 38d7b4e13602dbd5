// Testbench of the duplicate remover against the survivor rule computed over whole events.
module tb_dedup;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned SLOTS = tt_cand_slots(BUILD);
  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned SeedChain = 32'hc4a1_0abc;
  localparam int unsigned SeedRandom = 32'hd0d0_5eed;
  localparam int unsigned SeedDense = 32'hde75_0063;
  localparam int unsigned SeedReuse = 32'h5107_9e45;

  // Reference layers of the lanes at six layers
  localparam int unsigned RefLayer[8] = '{2, 3, 1, 0, 0, 0, 0, 0};

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned events_checked;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // DEVICE UNDER TEST
  logic ev_open;
  tt_tag_t ev_tag;
  logic [CHANNELS-1:0] cand_valid;
  tt_cand_t [CHANNELS-1:0] cand;
  logic [CHANNELS-1:0] cand_ready;
  logic [CHANNELS-1:0] event_done;
  logic [CHANNELS-1:0] event_done_bank;
  logic [CHANNELS-1:0] fit_valid;
  tt_fit_req_t [CHANNELS-1:0] fit_req;
  logic [1:0][SLOTS-1:0] live;
  logic [1:0][SLOTS-1:0][GEN_W-1:0] gen;
  logic [1:0] survivors_final;

  tt_dedup #(
      .BUILD(BUILD)
  ) u_dedup (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ev_open_i        (ev_open),
      .ev_tag_i         (ev_tag),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_ready_o     (cand_ready),
      .event_done_i     (event_done),
      .event_done_bank_i(event_done_bank),
      .fit_valid_o      (fit_valid),
      .fit_req_o        (fit_req),
      .live_o           (live),
      .gen_o            (gen),
      .final_o          (survivors_final)
  );

  // SURVIVOR RULE MODEL
  /* verilator lint_off UNUSEDSIGNAL */  // the model reads only the fields the rule names
  function automatic int hit_count(tt_cand_t c);
    int hits;
    hits = 0;
    for (int layer = 0; layer < int'(LAYERS); layer++) hits += int'(c.mask[layer]);
    return hits;
  endfunction

  // True when x ranks above y: more layers, lower channel, lower lane, lower reference key
  function automatic bit ranks_above(tt_cand_t x, tt_cand_t y);
    tt_segid_t x_ref, y_ref;
    if (hit_count(x) != hit_count(y)) return hit_count(x) > hit_count(y);
    if (x.channel != y.channel) return x.channel < y.channel;
    if (x.lane != y.lane) return x.lane < y.lane;
    if (x.ref_sub != y.ref_sub) return x.ref_sub < y.ref_sub;
    if (x.ref_yproj != y.ref_yproj) return $signed(x.ref_yproj) < $signed(y.ref_yproj);
    x_ref = x.segid[RefLayer[x.lane]];
    y_ref = y.segid[RefLayer[y.lane]];
    if (x_ref.half != y_ref.half) return x_ref.half < y_ref.half;
    return x_ref.index < y_ref.index;
  endfunction


  function automatic bit shares(tt_cand_t x, tt_cand_t y);
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      if (x.mask[layer] && y.mask[layer] && x.segid[layer] == y.segid[layer]) return 1;
    end
    return 0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENT BOOKKEEPING
  typedef tt_cand_t cand_list_t[$];

  cand_list_t event_cands[2];
  tt_fit_req_t issued[2][int];
  int issue_count[2][string];

  function automatic string cand_key(tt_cand_t c);
    return $sformatf("%h", c);
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int channel = 0; channel < int'(CHANNELS); channel++) begin
          if (fit_valid[channel]) begin
            tt_fit_req_t req;
            string key;
            req = fit_req[channel];
            key = cand_key(req.cand);
            if (req.cand.channel != CHANNEL_W'(channel)) begin
              $error("candidate of channel %0d issued to pipeline %0d", req.cand.channel, channel);
              errors++;
            end
            issued[req.cand.be_bank][int'(req.cslot)] = req;
            issue_count[req.cand.be_bank][key] = issue_count[req.cand.be_bank].exists(key) ?
                issue_count[req.cand.be_bank][key] + 1 : 1;
          end
        end
      end
    end

  // CHANNEL DRIVERS
  typedef struct {
    bit       is_done;
    bit       bank;
    int       gap;
    tt_cand_t cand;
  } item_t;

  item_t channel_queue[CHANNELS][$];
  longint unsigned stall_cycles;
  bit count_stalls;

  task automatic drive_channel(int channel);
    forever begin
      item_t item;
      @(negedge clk);
      cand_valid[channel] = 1'b0;
      event_done[channel] = 1'b0;
      cand[channel] = tt_cand_t'({$urandom, $urandom, $urandom, $urandom});
      if (channel_queue[channel].size() == 0) continue;
      item = channel_queue[channel].pop_front();
      repeat (item.gap) @(negedge clk);
      if (item.is_done) begin
        event_done[channel] = 1'b1;
        event_done_bank[channel] = item.bank;
      end else begin
        cand_valid[channel] = 1'b1;
        cand[channel] = item.cand;
        forever begin
          @(posedge clk);
          if (cand_ready[channel]) break;
          if (count_stalls) stall_cycles++;
        end
      end
    end
  endtask

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_driver
    initial begin
      cand_valid[channel] = 1'b0;
      event_done[channel] = 1'b0;
      event_done_bank[channel] = 1'b0;
      cand[channel] = '0;
      @(posedge rst_n);
      drive_channel(channel);
    end
  end

  // EVENT CONTROL
  task automatic open_event(bit bank);
    @(negedge clk);
    ev_open = 1'b1;
    ev_tag = tt_tag_t'($urandom);
    ev_tag.processed = 1'b1;
    ev_tag.be_bank = bank;
    @(negedge clk);
    ev_open = 1'b0;
    event_cands[bank].delete();
    issued[bank].delete();
    issue_count[bank].delete();
  endtask

  // An event that is not processed must leave both banks alone.
  task automatic open_unprocessed();
    @(negedge clk);
    ev_open = 1'b1;
    ev_tag = tt_tag_t'($urandom);
    ev_tag.processed = 1'b0;
    @(negedge clk);
    ev_open = 1'b0;
  endtask

  // Queues the candidates of one event on their channels in the given order, then the ends.
  task automatic queue_event(bit bank, cand_list_t cands, int max_gap, int done_gap);
    foreach (cands[index]) begin
      item_t item;
      cands[index].be_bank = bank;
      item.is_done = 0;
      item.bank = bank;
      item.gap = max_gap == 0 ? 0 : $urandom_range(0, max_gap);
      item.cand = cands[index];
      channel_queue[cands[index].channel].push_back(item);
      event_cands[bank].push_back(cands[index]);
    end
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      item_t item;
      item.is_done = 1;
      item.bank = bank;
      item.gap = done_gap;
      item.cand = '0;
      channel_queue[channel].push_back(item);
    end
  endtask

  task automatic check_event(bit bank, string label);
    int survivors;
    int live_count;
    longint unsigned start;
    start = cycle;
    while (!survivors_final[bank]) begin
      @(posedge clk);
      if (cycle - start > 20_000) begin
        $fatal(1, "%s: bank %0d never became final", label, bank);
      end
    end
    // Let the live set sit for a few cycles to see that it holds still.
    repeat (3) @(posedge clk);
    #0;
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
        end
      end
      if (issue_count[bank].exists(key) && issue_count[bank][key] > 1) begin
        $error("%s: candidate issued %0d times", label, issue_count[bank][key]);
        errors++;
      end
      if (survives) begin
        bit found;
        survivors++;
        found = 0;
        for (int slot = 0; slot < int'(SLOTS); slot++) begin
          if (live[bank][slot] && issued[bank].exists(
                  slot
              ) && issued[bank][slot].cand == event_cands[bank][x] &&
                  issued[bank][slot].gen == gen[bank][slot]) begin
            found = 1;
          end
        end
        checks++;
        if (!found) begin
          $error("%s: survivor %s is not live", label, key);
          errors++;
        end
      end
    end
    live_count = 0;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      if (live[bank][slot]) begin
        live_count++;
        if (!issued[bank].exists(slot) || issued[bank][slot].gen != gen[bank][slot]) begin
          $error("%s: live slot %0d was not issued with its generation", label, slot);
          errors++;
        end
      end
    end
    checks++;
    if (live_count != survivors) begin
      $error("%s: %0d live slots for %0d survivors", label, live_count, survivors);
      errors++;
    end
    events_checked++;
  endtask

  // CANDIDATE GENERATION
  function automatic int draw_mask(logic [2:0] lane);
    int mask;
    do begin
      mask = $urandom_range(0, 2 ** LAYERS - 1);
    end while ($countones(
        mask
    ) < 4 || !mask[RefLayer[lane]]);
    return mask;
  endfunction

  function automatic tt_cand_t draw_cand(int pool);
    tt_cand_t c;
    int mask;
    c = '0;
    c.channel = CHANNEL_W'($urandom_range(0, CHANNELS - 1));
    c.lane = LANE_W'($urandom_range(0, 2));
    mask = draw_mask(c.lane);
    c.mask = MAX_LAYERS'(mask);
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      if (mask[layer]) begin
        c.segid[layer].half  = 1'($urandom);
        c.segid[layer].index = INDEX_W'($urandom_range(0, pool - 1));
      end
    end
    c.ref_sub   = SUB_W'($urandom_range(0, 1));
    c.ref_yproj = YPROJ_W'($urandom_range(0, 3));
    return c;
  endfunction

  // One candidate per channel, lane and reference segment, as the finders report them
  function automatic cand_list_t draw_event(int count, int pool);
    cand_list_t cands;
    bit used[string];
    int attempts;
    attempts = 0;
    while (cands.size() < count && attempts < 50 * count) begin
      tt_cand_t c;
      string key;
      c   = draw_cand(pool);
      key = $sformatf("%0d.%0d.%h", c.channel, c.lane, c.segid[RefLayer[c.lane]]);
      attempts++;
      if (used.exists(key)) continue;
      used[key] = 1;
      cands.push_back(c);
    end
    cands.shuffle();
    return cands;
  endfunction

  // SEQUENCES
  task automatic test_chain();
    tt_cand_t chain[3];
    int channels[3];
    int permutations[6][3] = '{
        '{0, 1, 2},
        '{0, 2, 1},
        '{1, 0, 2},
        '{1, 2, 0},
        '{2, 0, 1},
        '{2, 1, 0}
    };
    int delays[4] = '{0, 1, 2, 4};
    bit bank;
    void'($urandom(SeedChain));
    bank = 0;
    // A has six layers, B five and C four. A and B share layer 0, B and C share layer 4.
    for (int layer = 0; layer < 6; layer++) begin
      chain[0].segid[layer] = '{half: 1'b0, index: INDEX_W'(10 + layer)};
      chain[1].segid[layer] = '{half: 1'b1, index: INDEX_W'(20 + layer)};
      chain[2].segid[layer] = '{half: 1'b0, index: INDEX_W'(30 + layer)};
    end
    chain[0].mask = 8'b0011_1111;
    chain[1].mask = 8'b0011_1101;
    chain[2].mask = 8'b0011_0110;
    chain[1].segid[0] = chain[0].segid[0];
    chain[2].segid[4] = chain[1].segid[4];
    for (int index = 0; index < 3; index++) begin
      chain[index].lane = 0;
      chain[index].ref_sub = 0;
      chain[index].ref_yproj = 0;
    end
    // Every channel assignment with every combination of start delays
    foreach (permutations[p]) begin
      for (int code = 0; code < 64; code++) begin
        string label;
        for (int index = 0; index < 3; index++) begin
          channels[index] = permutations[p][index];
          chain[index].channel = CHANNEL_W'(channels[index]);
        end
        open_event(bank);
        for (int index = 0; index < 3; index++) begin
          item_t item;
          chain[index].be_bank = bank;
          item.is_done = 0;
          item.bank = bank;
          item.gap = delays[(code>>(2*index))&3];
          item.cand = chain[index];
          channel_queue[channels[index]].push_back(item);
          event_cands[bank].push_back(chain[index]);
        end
        for (int channel = 0; channel < int'(CHANNELS); channel++) begin
          item_t item;
          item = '{is_done: 1, bank: bank, gap: 0, cand: '0};
          channel_queue[channel].push_back(item);
        end
        label = $sformatf("chain p%0d d%0d", p, code);
        check_event(bank, label);
        bank = !bank;
      end
    end
    // All three on one channel, in every order
    foreach (permutations[p]) begin
      cand_list_t cands;
      for (int index = 0; index < 3; index++) begin
        tt_cand_t c;
        c = chain[permutations[p][index]];
        c.channel = CHANNEL_W'(p % 3);
        cands.push_back(c);
      end
      open_event(bank);
      queue_event(bank, cands, p % 2, 0);
      check_event(bank, $sformatf("chain one channel p%0d", p));
      bank = !bank;
    end
  endtask

  task automatic test_random();
    void'($urandom(SeedRandom));
    for (int round = 0; round < 120; round++) begin
      int count_a, count_b, pool;
      bit overlap;
      count_a = $urandom_range(0, 90);
      count_b = $urandom_range(0, 90);
      pool = $urandom_range(2, 12);
      overlap = 1'($urandom_range(0, 1));
      open_event(0);
      queue_event(0, draw_event(count_a, pool), $urandom_range(0, 2), $urandom_range(0, 3));
      if (round % 7 == 3) open_unprocessed();
      if (overlap) begin
        // The next event starts while the channels still deliver the first one.
        open_event(1);
        queue_event(1, draw_event(count_b, pool), $urandom_range(0, 2), 0);
        check_event(0, $sformatf("random %0d bank 0", round));
        check_event(1, $sformatf("random %0d bank 1", round));
      end else begin
        check_event(0, $sformatf("random %0d bank 0", round));
        open_event(1);
        queue_event(1, draw_event(count_b, pool), 0, 0);
        check_event(1, $sformatf("random %0d bank 1", round));
      end
    end
  endtask

  // 63 six-layer tracks at 32 segments per link, each found by all three lanes of every channel
  task automatic test_dense();
    cand_list_t cands;
    void'($urandom(SeedDense));
    for (int track = 0; track < 63; track++) begin
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        for (int lane = 0; lane < 3; lane++) begin
          tt_cand_t c;
          c = '0;
          c.channel = CHANNEL_W'(channel);
          c.lane = LANE_W'(lane);
          c.mask = 8'b0011_1111;
          for (int layer = 0; layer < int'(LAYERS); layer++) begin
            c.segid[layer] = '{half: 1'(track % 2), index: INDEX_W'(track / 2)};
          end
          c.ref_sub   = SUB_W'(track % 4);
          c.ref_yproj = YPROJ_W'(64 * track - 2000);
          cands.push_back(c);
        end
      end
    end
    cands.shuffle();
    for (int round = 0; round < 2; round++) begin
      bit bank;
      bank = 1'(round);
      stall_cycles = 0;
      count_stalls = 1;
      open_event(bank);
      queue_event(bank, cands, 0, 0);
      check_event(bank, $sformatf("dense %0d", round));
      count_stalls = 0;
      checks++;
      if (stall_cycles != 0) begin
        $error("dense %0d: %0d stall cycles without a conflict limit", round, stall_cycles);
        errors++;
      end
      cands.shuffle();
    end
  endtask

  // Large events on a tiny segment pool drop and reuse slots many times.
  task automatic test_reuse();
    void'($urandom(SeedReuse));
    for (int round = 0; round < 6; round++) begin
      bit bank;
      bank = 1'(round % 2);
      open_event(bank);
      queue_event(bank, draw_event(300 + 50 * round, 3 + round), 0, 0);
      check_event(bank, $sformatf("reuse %0d", round));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!(test_name inside {"all", "chain", "random", "dense", "reuse"})) begin
      $fatal(1, "unknown test %s", test_name);
    end
    cycle = 0;
    errors = 0;
    checks = 0;
    events_checked = 0;
    count_stalls = 0;
    stall_cycles = 0;
    rst_n = 1'b0;
    ev_open = 1'b0;
    ev_tag = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_name inside {"all", "chain"}) test_chain();
    if (test_name inside {"all", "random"}) test_random();
    if (test_name inside {"all", "dense"}) test_dense();
    if (test_name inside {"all", "reuse"}) test_reuse();

    $display("%0d events, %0d checks, %0d errors", events_checked, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
