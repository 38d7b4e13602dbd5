// Testbench of the z-channel selector against a sorted-list model of the three channel streams.
module tb_zsel;
  import tt_pkg::*;
  import tb_stream_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned LAYER = 2;
  localparam int unsigned DEPTH = tt_stream_depth(BUILD);
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam int unsigned WatchdogCycles = 400_000;

  logic                                clk;
  logic                                rst_n;
  logic      [         1:0]            proj_valid;
  tt_proj_t  [         1:0]            proj;
  tt_evcfg_t [         1:0]            evcfg;
  logic                                cfg_bank;
  logic                                clear;
  tt_entry_t [CHANNELS-1:0][DEPTH-1:0] stream;
  logic      [CHANNELS-1:0][COUNT_W:0] count;

  tt_zsel #(
      .BUILD(BUILD),
      .LAYER(LAYER)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .proj_valid_i (proj_valid),
      .proj_i       (proj),
      .evcfg_i      (evcfg),
      .fe_cfg_bank_i(cfg_bank),
      .clear_i      (clear),
      .stream_o     (stream),
      .count_o      (count)
  );

  initial begin
    clk = 1'b0;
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
  // Every channel keeps a list ordered by subchannel, signed projected y, half-chamber and index.
  tt_entry_t model[CHANNELS][$];
  tt_entry_t staged[CHANNELS][$];  // words sampled in the previous cycle
  int unsigned cycle;
  int unsigned errors;
  int unsigned compared;
  int unsigned ties;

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
    end
    model[channel].insert(position, entry);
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

        // Advance the model by this edge
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (clear) begin
            model[channel].delete();
            staged[channel].delete();
          end else begin
            foreach (staged[channel][n]) model_insert(channel, staged[channel][n]);
            staged[channel].delete();
            for (int link = 0; link < 2; link++) begin
              tt_zsel_entry_t lookup;
              lookup = evcfg[cfg_bank].zsel[LAYER][proj[link].padrow][channel];
              if (proj_valid[link] && lookup.member) begin
                staged[channel].push_back('{sub: lookup.sub, yproj: proj[link].yproj,
                                          alpha: proj[link].alpha, source: proj[link].source,
                                          index: proj[link].index, fwd: proj[link].fwd});
              end
            end
          end
        end
      end
    end

  // STIMULUS
  string seed;
  int unsigned events;
  int unsigned sent[2];
  int unsigned order[2][SEGS];

  task automatic configure();
    for (int bank = 0; bank < 2; bank++) begin
      for (int padrow = 0; padrow < NUM_PADROWS; padrow++) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          evcfg[bank].zsel[LAYER][padrow][channel].member = rnd(4) != 0;
          evcfg[bank].zsel[LAYER][padrow][channel].sub = SUB_W'(rnd(4));
        end
      end
    end
    cfg_bank <= rnd(2) != 0;
  endtask

  // One event: up to SEGS words per link, equal keys often, then a check and a clear
  task automatic run_event(int unsigned number);
    int unsigned target[2];
    int unsigned rate;
    int y_span;
    bit shuffled;
    configure();
    rate = rnd_between(30, 100);
    y_span = rnd(3) == 0 ? 4 : (rnd(2) == 0 ? 200 : 8191);
    shuffled = rnd(2) != 0;
    for (int link = 0; link < 2; link++) begin
      target[link] = number % 5 == 4 ? SEGS : rnd(SEGS + 1);
      sent[link]   = 0;
      for (int n = 0; n < SEGS; n++) order[link][n] = n;
      if (shuffled) begin
        for (int n = SEGS - 1; n > 0; n--) begin
          int unsigned other;
          int unsigned swap;
          other = rnd(n + 1);
          swap = order[link][n];
          order[link][n] = order[link][other];
          order[link][other] = swap;
        end
      end
    end

    while (sent[0] < target[0] || sent[1] < target[1]) begin
      @(posedge clk);
      for (int link = 0; link < 2; link++) begin
        if (sent[link] < target[link] && rnd(100) < rate) begin
          proj_valid[link]  <= 1'b1;
          proj[link].yproj  <= YPROJ_W'(rnd_between(-y_span, y_span));
          proj[link].alpha  <= ALPHA_W'(rnd_between(-2048, 2047));
          proj[link].source <= link[0] ? SOURCE_HALF1 : SOURCE_HALF0;
          proj[link].fwd    <= '0;
          proj[link].index  <= INDEX_W'(order[link][sent[link]]);
          proj[link].padrow <= PADROW_W'(rnd(NUM_PADROWS));
          sent[link]++;
        end else begin
          proj_valid[link] <= 1'b0;
          proj[link] <= $bits(tt_proj_t)'({rnd(1 << 16), rnd(1 << 16), rnd(1 << 16)});
        end
      end
    end

    // Let the last words settle, or clear with words in flight on some events
    @(posedge clk);
    proj_valid <= '0;
    if (number % 7 != 3) begin
      repeat (rnd_between(2, 6)) @(posedge clk);
    end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    repeat (rnd(3)) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%s", seed)) seed = "oak";
    if (!$value$plusargs("events=%d", events)) events = 40;
    rng_state = seed_hash(seed);
    cycle = 0;
    errors = 0;
    compared = 0;
    ties = 0;
    evcfg = '0;
    cfg_bank = 1'b0;
    proj_valid = '0;
    proj = '0;
    clear = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned number = 0; number < events; number++) begin
      run_event(number);
    end
    repeat (4) @(posedge clk);

    $display("zsel: %0d events, %0d stream compares, %0d equal-key inserts, %0d errors", events,
             compared, ties, errors);
    if (errors == 0 && ties > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
