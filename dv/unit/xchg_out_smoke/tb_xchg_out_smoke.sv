// Directed smoke test of the exchange collector with hand-written expected lanes.
module tb_xchg_out_smoke;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned LINKS = 2 * LAYERS;
  localparam int unsigned EDGE_SEGS = tt_edge_segs(BUILD);
  localparam int unsigned NUMBER_W = 4;
  localparam int unsigned INCR_W = $clog2(LINKS + 1);
  localparam int unsigned WATCHDOG_CYCLES = 5000;

  // DUT
  logic                             clk;
  logic                             rst_n;
  logic                             ev_open;
  logic [EVNUM_W-1:0]               ev_evnum;
  logic                             ev_processed;
  logic                             ev_enable;
  logic [CFGID_W-1:0]               ev_cfg_id;
  logic [  LINKS-1:0]               ev_link_enable;
  logic                             ev_bank;
  logic [        1:0]               bank_enable;
  logic [        1:0][ CFGID_W-1:0] bank_cfg_id;
  logic [        1:0][   LINKS-1:0] bank_link_enable;
  logic [  LINKS-1:0]               edge_valid;
  logic [  LINKS-1:0][        31:0] edge_word;
  logic [  LINKS-1:0]               edge_band;
  logic [  LINKS-1:0]               edge_late;
  logic [  LINKS-1:0]               edge_deadline;
  logic [  LINKS-1:0]               close_valid;
  logic [  LINKS-1:0]               close_ontime;
  logic [  LINKS-1:0]               withhold;
  logic [  LINKS-1:0]               fwd_valid;
  logic [  LINKS-1:0][NUMBER_W-1:0] fwd_number;
  logic [ LAYERS-1:0]               xout_valid;
  logic [ LAYERS-1:0][        31:0] xout_data;
  logic [ LAYERS-1:0]               xout_half;
  logic [ LAYERS-1:0]               xout_parity;
  logic                             xout_done;
  logic [        1:0]               xout_status;
  logic [ INCR_W-1:0]               count_sent;
  logic [ INCR_W-1:0]               count_truncated;
  logic [ INCR_W-1:0]               count_late;

  // The other bank holds the complement of the event's settings
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_enable[bank]      = 1'(bank) == ev_bank ? ev_enable : !ev_enable;
    assign bank_cfg_id[bank]      = 1'(bank) == ev_bank ? ev_cfg_id : ~ev_cfg_id;
    assign bank_link_enable[bank] = 1'(bank) == ev_bank ? ev_link_enable : ~ev_link_enable;
  end

  tt_xchg_out #(
      .BUILD(BUILD),
      .SIDE (1'b0)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ev_open_i        (ev_open),
      .ev_evnum_i       (ev_evnum),
      .ev_processed_i   (ev_processed),
      .ev_cfg_bank_i    (ev_bank),
      .ev_enable_i      (bank_enable),
      .ev_cfg_id_i      (bank_cfg_id),
      .ev_link_enable_i (bank_link_enable),
      .edge_valid_i     (edge_valid),
      .edge_word_i      (edge_word),
      .edge_band_i      (edge_band),
      .edge_late_i      (edge_late),
      .edge_deadline_i  (edge_deadline),
      .close_valid_i    (close_valid),
      .close_ontime_i   (close_ontime),
      .withhold_o       (withhold),
      .fwd_valid_o      (fwd_valid),
      .fwd_number_o     (fwd_number),
      .xout_valid_o     (xout_valid),
      .xout_data_o      (xout_data),
      .xout_half_o      (xout_half),
      .xout_parity_o    (xout_parity),
      .xout_done_o      (xout_done),
      .xout_status_o    (xout_status),
      .count_sent_o     (count_sent),
      .count_truncated_o(count_truncated),
      .count_late_o     (count_late)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // EXPECTED BEATS
  typedef struct packed {
    logic        half;
    logic [31:0] word;
  } beat_t;

  beat_t expected[LAYERS][$];
  logic [1:0] expected_status[$];
  int errors;
  int sent_total;
  int truncated_total;
  int late_total;
  int withheld_total;
  int forwarded_total;
  int cycle;
  int open_cycle;
  int marker_cycle;  // last marker on lane 1
  int deadline_cycle;  // deadline pulse of the processed event
  logic [CFGID_W-1:0] cfg_id;  // of the last opened event
  int pending_closes;
  int fill;  // beats in the lane FIFO of lane 0
  int max_fill;

  function automatic logic [31:0] header(logic [23:0] evnum);
    return {1'b0, 6'd0, evnum[23:12], 1'b1, evnum[11:0]};
  endfunction

  function automatic logic [31:0] marker(logic not_processed, logic disabled, logic truncated,
                                         logic deadline, int count);
    return {
      1'b1, not_processed, disabled, truncated, deadline, 6'd0, cfg_id, 1'b1, 4'd0, 8'(count)
    };
  endfunction

  function automatic logic [31:0] edge_data(int layer, int half, int number);
    // bit 12 set, as in a lower-band word
    return {8'(layer), 4'(half), 7'(number), 1'b1, 12'(number * 7 + layer)};
  endfunction

  function automatic beat_t data_beat(int layer, int half, int number);
    logic [31:0] word = edge_data(layer, half, number);
    word[12] = 1'b0;
    return '{half: 1'(half), word: word};
  endfunction

  task automatic expect_event(logic [23:0] evnum, logic [31:0] marker_word, int layer_from,
                              int layer_to);
    for (int layer = layer_from; layer <= layer_to; layer++) begin
      expected[layer].push_back('{half: 1'b0, word: header(evnum)});
    end
    for (int layer = layer_from; layer <= layer_to; layer++) begin
      if (marker_word != '0) expected[layer].push_back('{half: 1'b0, word: marker_word});
    end
  endtask

  // MONITOR
  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      fill = int'(u_dut.g_lane_fifo[0].g_bank[0].bank_count)
          + int'(u_dut.g_lane_fifo[0].g_bank[1].bank_count);
      if (fill > max_fill) max_fill = fill;
      if (xout_valid[1] && xout_data[1][31] && xout_data[1][12]) marker_cycle = cycle - 1;
      if (rst_n) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (xout_valid[layer]) begin
            if (^{xout_parity[layer], xout_half[layer], xout_data[layer]} != 1'b1) begin
              $error("lane %0d: even parity on %h", layer, xout_data[layer]);
              errors++;
            end
            if (expected[layer].size() == 0) begin
              $error("lane %0d: unexpected beat %h", layer, xout_data[layer]);
              errors++;
            end else begin
              automatic beat_t want = expected[layer].pop_front();
              if (want != {xout_half[layer], xout_data[layer]}) begin
                $error("lane %0d: expected %0d/%h, seen %0d/%h", layer, want.half, want.word,
                       xout_half[layer], xout_data[layer]);
                errors++;
              end
            end
          end
        end
        if (xout_done) begin
          if (expected_status.size() == 0) begin
            $error("unexpected done");
            errors++;
          end else begin
            automatic logic [1:0] want = expected_status.pop_front();
            if (want != xout_status) begin
              $error("done status expected %b, seen %b", want, xout_status);
              errors++;
            end
          end
        end
        sent_total <= sent_total + int'(count_sent);
        truncated_total = truncated_total + int'(count_truncated);
        late_total     <= late_total + int'(count_late);
        withheld_total <= withheld_total + $countones(withhold);
        forwarded_total = forwarded_total + $countones(fwd_valid);
      end
    end
  end

  // STIMULUS
  task automatic idle();
    ev_open       = 1'b0;
    edge_valid    = '0;
    edge_band     = '0;
    edge_late     = '0;
    edge_deadline = '0;
    close_valid   = '0;
    close_ontime  = '0;
  endtask

  task automatic tick();
    @(negedge clk);
    idle();
    if (cycle == deadline_cycle) edge_deadline = '1;
  endtask

  task automatic open(logic [23:0] evnum, logic processed, logic enable, int deadline,
                      logic [LINKS-1:0] links);
    ev_open      = 1'b1;
    ev_evnum     = evnum;
    ev_processed = processed;
    ev_enable    = enable;
    ev_cfg_id    = evnum[7:0] ^ 8'h5a;
    cfg_id       = ev_cfg_id;
    // The link inputs delay the deadline pulse by three cycles, and the open comes a cycle after
    // the pretrigger.
    if (processed) deadline_cycle = cycle + deadline + 2;
    ev_link_enable = links;
    ev_bank        = ^evnum[2:0];
  endtask

  task automatic give(int link, int number, logic band, logic late);
    edge_valid[link] = 1'b1;
    edge_word[link]  = edge_data(link / 2, link % 2, number);
    edge_band[link]  = band;
    edge_late[link]  = late;
  endtask

  // Closes the oldest event that every link still owes
  task automatic close_one();
    if (pending_closes > 0) begin
      close('1, 1'b1);
      pending_closes--;
    end
  endtask

  task automatic close(logic [LINKS-1:0] links, logic ontime);
    close_valid  = links;
    close_ontime = ontime ? links : '0;
  endtask

  task automatic check_reply(int link, logic want_withhold, logic want_forward, int number);
    if (withhold[link] != want_withhold || fwd_valid[link] != want_forward
        || (want_forward && int'(fwd_number[link]) != number)) begin
      $error("link %0d: reply %b/%b/%0d, expected %b/%b/%0d", link, withhold[link],
             fwd_valid[link], fwd_number[link], want_withhold, want_forward, number);
      errors++;
    end
  endtask

  initial begin
    int watchdog;
    errors = 0;
    max_fill = 0;
    cycle = 0;
    marker_cycle = 0;
    sent_total = 0;
    truncated_total = 0;
    late_total = 0;
    withheld_total = 0;
    forwarded_total = 0;
    edge_word = '0;
    ev_evnum = '0;
    ev_processed = 1'b0;
    ev_enable = 1'b0;
    ev_cfg_id = '0;
    deadline_cycle = -1;
    ev_link_enable = '0;
    ev_bank = 1'b0;
    idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tick();

    // Not processed: header and marker on every lane
    open(24'h000010, 1'b0, 1'b1, 1000, '1);
    expect_event(24'h000010, marker(1'b1, 1'b0, 1'b0, 1'b0, 0), 0, LAYERS - 1);
    expected_status.push_back(2'b00);
    tick();
    repeat (3) tick();
    close('1, 1'b1);
    tick();

    // Processed: layer 0 truncated, layer 1 partly out of the band
    open(24'h123456, 1'b1, 1'b1, 1000, '1);
    expected_status.push_back(2'b01);
    for (int layer = 0; layer < LAYERS; layer++) begin
      expected[layer].push_back('{half: 1'b0, word: header(24'h123456)});
    end
    tick();
    repeat (4) tick();
    for (int step = 0; step < 6; step++) begin
      give(0, step, 1'b1, 1'b0);
      give(1, step, 1'b1, 1'b0);
      for (int half = 0; half < 2; half++) begin
        if (2 * step + half < int'(EDGE_SEGS)) expected[0].push_back(data_beat(0, half, step));
      end
      if (step < 5) give(3, step, step % 2 == 0, 1'b0);
      if (step < 5 && step % 2 == 0) expected[1].push_back(data_beat(1, 1, step));
      tick();
      check_reply(0, 2 * step >= int'(EDGE_SEGS), 2 * step < int'(EDGE_SEGS), 2 * step);
      check_reply(1, 2 * step + 1 >= int'(EDGE_SEGS), 2 * step + 1 < int'(EDGE_SEGS), 2 * step + 1);
      check_reply(3, 1'b0, step < 5 && step % 2 == 0, step / 2);
    end
    expected[0].push_back('{half: 1'b0, word: marker(1'b0, 1'b0, 1'b1, 1'b0, EDGE_SEGS)});
    expected[1].push_back('{half: 1'b0, word: marker(1'b0, 1'b0, 1'b0, 1'b0, 3)});
    for (int layer = 2; layer < LAYERS; layer++) begin
      expected[layer].push_back('{half: 1'b0, word: marker(1'b0, 1'b0, 1'b0, 1'b0, 0)});
    end
    close('1, 1'b1);
    tick();
    repeat (30) tick();

    // Processed with a short deadline: links 0 and 2 stay open past it. A word of the cycle
    // before the deadline goes ahead of the marker, and one of the deadline cycle is left out.
    open(24'h123457, 1'b1, 1'b1, 12, 12'h00f);
    open_cycle = cycle;
    expected_status.push_back(2'b10);
    for (int layer = 0; layer < LAYERS; layer++) begin
      expected[layer].push_back('{half: 1'b0, word: header(24'h123457)});
    end
    tick();
    repeat (3) tick();
    give(0, 0, 1'b1, 1'b0);
    expected[0].push_back(data_beat(0, 0, 0));
    tick();
    close(12'hffa, 1'b1);
    tick();
    repeat (7) tick();
    give(2, 0, 1'b1, 1'b0);
    expected[1].push_back(data_beat(1, 0, 0));
    tick();
    check_reply(2, 1'b0, 1'b1, 0);
    if (edge_deadline == '0) begin
      $error("deadline pulse not in the expected cycle");
      errors++;
    end
    give(0, 1, 1'b1, 1'b1);
    expected[0].push_back('{half: 1'b0, word: marker(1'b0, 1'b0, 1'b0, 1'b1, 1)});
    expected[1].push_back('{half: 1'b0, word: marker(1'b0, 1'b0, 1'b0, 1'b1, 1)});
    for (int layer = 2; layer < LAYERS; layer++) begin
      expected[layer].push_back('{half: 1'b0, word: marker(1'b0, 1'b0, 1'b0, 1'b1, 0)});
    end
    tick();
    check_reply(0, 1'b1, 1'b0, 0);
    repeat (6) tick();
    close(12'h005, 1'b0);
    tick();
    repeat (10) tick();
    // The marker leaves at the deadline stage plus three, with the lane FIFO empty.
    if (marker_cycle - open_cycle != 18) begin
      $error("deadline marker %0d cycles after the open, expected 18", marker_cycle - open_cycle);
      errors++;
    end

    // Last link marker in the deadline cycle: no deadline flag
    open(24'h123459, 1'b1, 1'b1, 12, '1);
    open_cycle = cycle;
    expect_event(24'h123459, marker(1'b0, 1'b0, 1'b0, 1'b0, 0), 0, LAYERS - 1);
    expected_status.push_back(2'b00);
    tick();
    repeat (13) tick();
    close('1, 1'b1);
    tick();
    repeat (10) tick();
    if (marker_cycle - open_cycle != 18) begin
      $error("closing marker %0d cycles after the open, expected 18", marker_cycle - open_cycle);
      errors++;
    end

    // A word that arrives with the close of its link goes ahead of the marker
    open(24'h12345a, 1'b1, 1'b1, 1000, '1);
    expected_status.push_back(2'b00);
    for (int layer = 0; layer < LAYERS; layer++) begin
      expected[layer].push_back('{half: 1'b0, word: header(24'h12345a)});
    end
    expected[2].push_back(data_beat(2, 1, 0));
    for (int layer = 0; layer < LAYERS; layer++) begin
      expected[layer].push_back('{half: 1'b0,
                                word: marker(1'b0, 1'b0, 1'b0, 1'b0, layer == 2 ? 1 : 0)});
    end
    tick();
    repeat (5) tick();
    close('1, 1'b1);
    give(5, 0, 1'b1, 1'b0);
    tick();
    check_reply(5, 1'b0, 1'b1, 0);
    repeat (10) tick();

    // Backlog: a processed event's data waits behind 25 control pairs, and the next processed
    // event fills the lane FIFO to its last place. The links close each event four cycles after
    // it opens, one event per cycle.
    pending_closes = 0;
    for (int event_index = 0; event_index < 25; event_index++) begin
      open(24'h200000 + 24'(event_index), 1'b0, 1'b1, 1000, '1);
      expect_event(24'h200000 + 24'(event_index), marker(1'b1, 1'b0, 1'b0, 1'b0, 0), 0, LAYERS - 1);
      expected_status.push_back(2'b00);
      if (event_index >= 4) close_one();
      pending_closes++;
      tick();
    end
    for (int round = 0; round < 2; round++) begin
      automatic logic [23:0] evnum = 24'h300000 + 24'(round);
      open(evnum, 1'b1, 1'b1, 1000, '1);
      expected_status.push_back(2'b00);
      for (int layer = 0; layer < LAYERS; layer++) begin
        expected[layer].push_back('{half: 1'b0, word: header(evnum)});
      end
      close_one();
      tick();
      repeat (3) begin
        close_one();
        tick();
      end
      // EDGE_SEGS words per lane, in pairs, with a single half-chamber 0 word last when it is odd
      for (int step = 0; step < (int'(EDGE_SEGS) + 1) / 2; step++) begin
        for (int link = 0; link < LINKS; link++) begin
          if (2 * step + link % 2 < int'(EDGE_SEGS)) give(link, 10 * round + step, 1'b1, 1'b0);
        end
        for (int layer = 0; layer < LAYERS; layer++) begin
          for (int half = 0; half < 2; half++) begin
            if (2 * step + half < int'(EDGE_SEGS)) begin
              expected[layer].push_back(data_beat(layer, half, 10 * round + step));
            end
          end
        end
        tick();
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        expected[layer].push_back('{half: 1'b0, word: marker(1'b0, 1'b0, 1'b0, 1'b0, EDGE_SEGS)});
      end
      pending_closes++;
      close_one();
      tick();
    end
    repeat (100) tick();
    if (max_fill != 2 * EDGE_SEGS + 2) begin
      $error("lane FIFO of lane 0 reached %0d beats, expected %0d", max_fill, 2 * EDGE_SEGS + 2);
      errors++;
    end

    // Processed with the output disabled: nothing withheld
    open(24'h123458, 1'b1, 1'b0, 1000, '1);
    expect_event(24'h123458, marker(1'b0, 1'b1, 1'b0, 1'b0, 0), 0, LAYERS - 1);
    expected_status.push_back(2'b00);
    tick();
    repeat (4) tick();
    give(2, 0, 1'b1, 1'b0);
    tick();
    check_reply(2, 1'b0, 1'b0, 0);
    close('1, 1'b1);
    tick();

    watchdog = 0;
    while (watchdog < 100) begin
      tick();
      watchdog++;
    end

    for (int layer = 0; layer < LAYERS; layer++) begin
      if (expected[layer].size() != 0) begin
        $error("lane %0d: %0d beats missing, next %h", layer, expected[layer].size(),
               expected[layer][0].word);
        errors++;
      end
    end
    if (expected_status.size() != 0) begin
      $error("%0d done pulses missing", expected_status.size());
      errors++;
    end
    // Lane 0 of the first processed event is offered 12 words, so 12 - EDGE_SEGS are truncated
    if (sent_total != EDGE_SEGS + 3 + 2 + 1 + 2 * LAYERS * EDGE_SEGS
        || truncated_total != 12 - EDGE_SEGS || late_total != 1
        || forwarded_total != sent_total || withheld_total != 13 - EDGE_SEGS) begin
      $error("counters: sent %0d, truncated %0d, late %0d, forwarded %0d, withheld %0d",
             sent_total, truncated_total, late_total, forwarded_total, withheld_total);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog");
    $finish;
  end

endmodule
