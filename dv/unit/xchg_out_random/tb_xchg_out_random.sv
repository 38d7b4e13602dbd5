// Random test of the exchange collector against the sending rules, one event after the other.
module tb_xchg_out_random;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int LAYERS = BUILD.layers;
  localparam int LINKS = 2 * LAYERS;
  localparam int EDGE_SEGS = tt_edge_segs(BUILD);
  localparam int DEPTH = tt_queue_depth(BUILD);
  localparam int NUMBER_W = 4;
  localparam int INCR_W = $clog2(LINKS + 1);
  localparam int EVENTS = 400;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int MAX_DEADLINE = 60;  // cycles after the open
  localparam int MAX_WORDS = 10;  // edge words per link and event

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
      .SIDE (1'b1)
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

  // SEED
  // The seed comes from a readable name (+seed=NAME), hashed with FNV-1a
  function automatic int unsigned seed_from_name(string name);
    int unsigned hash;
    hash = 32'h811c9dc5;
    foreach (name[position]) hash = (hash ^ int'(name[position])) * 32'h01000193;
    return hash;
  endfunction

  // EXPECTED EVENTS
  typedef struct packed {
    logic        half;
    logic [31:0] word;
  } beat_t;

  logic  [EVNUM_W-1:0] evnum           [EVENTS];
  logic  [CFGID_W-1:0] cfg_id          [EVENTS];
  bit                  processed       [EVENTS];
  bit                  active          [EVENTS];
  logic  [  LINKS-1:0] links           [EVENTS];
  int                  open_cycle      [EVENTS];
  int                  deadline_cycle  [EVENTS];  // cycle of the deadline pulse
  bit                  marker_known    [EVENTS];
  logic  [       31:0] marker_word     [EVENTS]                                 [LAYERS];
  logic  [        1:0] status          [EVENTS];
  beat_t               data            [EVENTS]                                 [LAYERS] [$];

  int                  opened;
  int                  done_count;
  int                  errors;
  int                  cycle;
  int                  lane_event      [LAYERS];
  bit                  lane_in_event   [LAYERS];
  int                  forwarded_total;
  int                  truncated_total;
  int                  late_total;
  int                  sent_count;
  int                  truncated_count;
  int                  late_count;

  function automatic logic [31:0] header(logic [EVNUM_W-1:0] number);
    return {1'b0, 6'd0, number[23:12], 1'b1, number[11:0]};
  endfunction

  function automatic logic [31:0] marker(bit not_processed, bit disabled, bit truncated,
                                         bit deadline, logic [CFGID_W-1:0] id, int count);
    return {1'b1, not_processed, disabled, truncated, deadline, 6'd0, id, 1'b1, 4'd0, 8'(count)};
  endfunction

  // MONITOR
  task automatic check_beat(int layer);
    automatic int index = lane_event[layer];
    automatic beat_t seen = '{half: xout_half[layer], word: xout_data[layer]};
    if (^{xout_parity[layer], seen} != 1'b1) begin
      $error("lane %0d: even parity on %h", layer, seen.word);
      errors++;
    end
    if (index >= opened) begin
      $error("lane %0d: beat %h before its event opened", layer, seen.word);
      errors++;
    end else if (!lane_in_event[layer]) begin
      if (seen != {1'b0, header(evnum[index])}) begin
        $error("lane %0d event %0d: header expected, seen %h", layer, index, seen.word);
        errors++;
      end
      lane_in_event[layer] = 1'b1;
    end else if (data[index][layer].size() != 0) begin
      automatic beat_t want = data[index][layer].pop_front();
      if (seen != want) begin
        $error("lane %0d event %0d: expected %0d/%h, seen %0d/%h", layer, index, want.half,
               want.word, seen.half, seen.word);
        errors++;
      end
    end else begin
      if (!marker_known[index] || seen != {1'b0, marker_word[index][layer]}) begin
        $error("lane %0d event %0d: marker %h expected, seen %h", layer, index,
               marker_word[index][layer], seen.word);
        errors++;
      end
      lane_in_event[layer] = 1'b0;
      lane_event[layer]++;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (xout_valid[layer]) check_beat(layer);
        end
        if (xout_done) begin
          if (done_count >= opened || !marker_known[done_count]) begin
            $error("done before the marker of event %0d is known", done_count);
            errors++;
          end else if (xout_status != status[done_count]) begin
            $error("event %0d: status expected %b, seen %b", done_count, status[done_count],
                   xout_status);
            errors++;
          end
          done_count++;
        end
        sent_count += int'(count_sent);
        truncated_count += int'(count_truncated);
        late_count += int'(count_late);
      end
    end
  end

  // STIMULUS
  // Each link closes its events in order. The collecting event gets edge words from its enabled
  // links until each has sent its share, and a processed event opens only after the deadline
  // pulse of the one before.
  int              next_close         [ LINKS];
  int              words_left         [ LINKS];
  int              collecting;
  int              forwarded          [LAYERS];
  bit [LAYERS-1:0] truncated;
  bit              late_close;
  bit              marker_queued;
  bit              closed_at_deadline;
  int              last_deadline;

  task automatic idle();
    ev_open       = 1'b0;
    edge_valid    = '0;
    edge_band     = '0;
    edge_late     = '0;
    edge_deadline = '0;
    close_valid   = '0;
    close_ontime  = '0;
  endtask

  task automatic queue_marker(bit deadline);
    for (int layer = 0; layer < LAYERS; layer++) begin
      marker_word[collecting][layer] =
          marker(1'b0, 1'b0, truncated[layer], deadline, cfg_id[collecting], forwarded[layer]);
    end
    marker_known[collecting] = 1'b1;
    marker_queued = 1'b1;
    closed_at_deadline = deadline;
  endtask

  task automatic open_event();
    automatic int index = opened;
    automatic bit may_process = collecting < 0 && cycle > last_deadline;
    evnum[index]        = 24'h100000 + 24'(index * 7);
    cfg_id[index]       = 8'($urandom);
    processed[index]    = may_process && $urandom_range(2) == 0;
    active[index]       = processed[index] && $urandom_range(5) != 0;
    links[index]        = LINKS'($urandom | $urandom);
    open_cycle[index]   = cycle;
    ev_open             = 1'b1;
    ev_evnum            = evnum[index];
    ev_processed        = processed[index];
    ev_enable           = active[index] || !processed[index] && $urandom_range(5) != 0;
    ev_cfg_id           = cfg_id[index];
    ev_link_enable      = links[index];
    ev_bank             = ^3'(index);
    status[index]       = 2'b00;
    marker_known[index] = 1'b0;
    if (!active[index]) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        marker_word[index][layer] =
            marker(!processed[index], !ev_enable, 1'b0, 1'b0, cfg_id[index], 0);
      end
      marker_known[index] = 1'b1;
    end
    if (processed[index]) begin
      deadline_cycle[index] = cycle + 2 + $urandom_range(MAX_DEADLINE);
      last_deadline = deadline_cycle[index];
    end
    if (active[index]) begin
      collecting = index;
      marker_queued = 1'b0;
      late_close = 1'b0;
      truncated = '0;
      for (int layer = 0; layer < LAYERS; layer++) forwarded[layer] = 0;
      for (int link = 0; link < LINKS; link++) begin
        words_left[link] = links[index][link] ? $urandom_range(MAX_WORDS) : 0;
      end
    end
    opened++;
  endtask

  task automatic drive_links();
    for (int link = 0; link < LINKS; link++) begin
      automatic int index = next_close[link];
      if (index >= opened || cycle < open_cycle[index] + 3) continue;
      if (index == collecting && words_left[link] > 0) begin
        if ($urandom_range(1) == 0) begin
          edge_valid[link] = 1'b1;
          edge_word[link]  = $urandom;
          edge_band[link]  = $urandom_range(3) != 0;
          edge_late[link]  = cycle >= deadline_cycle[index];
          words_left[link]--;
        end
      end else if ($urandom_range(2) == 0) begin
        close_valid[link]  = 1'b1;
        close_ontime[link] = !processed[index] || cycle <= deadline_cycle[index];
        next_close[link]++;
      end
    end
  endtask

  // Half-chamber 0 first, at most EDGE_SEGS words per layer, none after the deadline
  task automatic expect_words();
    for (int link = 0; link < LINKS; link++) begin
      automatic int layer = link / 2;
      if (!edge_valid[link] || !edge_band[link]) continue;
      if (edge_late[link] || marker_queued) begin
        late_total++;
      end else if (forwarded[layer] < EDGE_SEGS) begin
        automatic logic [31:0] word = edge_word[link];
        word[12] = 1'b0;
        data[collecting][layer].push_back('{half: 1'(link % 2), word: word});
        forwarded[layer]++;
        forwarded_total++;
      end else begin
        truncated[layer] = 1'b1;
        truncated_total++;
      end
    end
  endtask

  task automatic expect_close();
    automatic bit all_closed = 1'b1;
    for (int link = 0; link < LINKS; link++) begin
      if (close_valid[link] && next_close[link] - 1 == collecting && links[collecting][link]
          && !close_ontime[link]) begin
        late_close = 1'b1;
      end
      if (links[collecting][link] && next_close[link] <= collecting) all_closed = 1'b0;
    end
    if (!marker_queued && all_closed && !late_close) begin
      queue_marker(1'b0);
    end else if (!marker_queued && (all_closed || cycle == deadline_cycle[collecting])) begin
      queue_marker(1'b1);
    end
    if (all_closed) begin
      status[collecting] = {closed_at_deadline, |truncated};
      collecting = -1;
    end
  endtask

  initial begin
    string seed_name;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "pebble";
    void'($urandom(seed_from_name(seed_name)));
    $display("seed name %s", seed_name);
    opened = 0;
    done_count = 0;
    errors = 0;
    cycle = 0;
    forwarded_total = 0;
    truncated_total = 0;
    late_total = 0;
    sent_count = 0;
    truncated_count = 0;
    late_count = 0;
    collecting = -1;
    last_deadline = -1;
    edge_word = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      lane_event[layer] = 0;
      lane_in_event[layer] = 1'b0;
    end
    for (int link = 0; link < LINKS; link++) next_close[link] = 0;
    idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (done_count < EVENTS && cycle < WATCHDOG_CYCLES) begin
      @(negedge clk);
      idle();
      if (collecting >= 0 && cycle == deadline_cycle[collecting]) begin
        edge_deadline = LINKS'($urandom);
        edge_deadline[0] = 1'b1;
      end
      if (opened < EVENTS && opened - done_count < DEPTH && $urandom_range(3) == 0) open_event();
      drive_links();
      if (collecting >= 0) begin
        expect_words();
        expect_close();
      end
    end
    repeat (50) @(negedge clk);

    if (done_count != EVENTS) begin
      $error("%0d of %0d events done", done_count, EVENTS);
      errors++;
    end
    if (sent_count != forwarded_total || truncated_count != truncated_total
        || late_count != late_total) begin
      $error("counters: sent %0d/%0d, truncated %0d/%0d, late %0d/%0d", sent_count,
             forwarded_total, truncated_count, truncated_total, late_count, late_total);
      errors++;
    end
    $display("forwarded %0d, truncated %0d, late %0d in %0d cycles", forwarded_total,
             truncated_total, late_total, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
