// HELPERS
function automatic int plusarg_int(string name, int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic int test_link();
  return LINKS > 7 ? 7 : LINKS - 1;
endfunction

task automatic wait_cycles(int n);
  repeat (n) @(negedge clk_i);
endtask

task automatic traffic(int n, bit honour_busy);
  for (int e = 0; e < n; e++) random_event(honour_busy);
endtask

task automatic set_timers(int timeout, int limit);
  apb_write(ADDR_CFG_ID, take_cfg_id());
  apb_write(ADDR_TIMEOUT, timeout);
  apb_write(ADDR_EVENT_LIMIT, limit);
  apb_write(ADDR_COMMIT, 1);
endtask

// Writes a random subset of windows, coefficients, conditions and link masks, then commits.
task automatic rewrite(bit on_pretrigger);
  tt_apb_write_t writes[$];
  tt_apb_write_t all[$];
  generator.make_config(all, 0, 0, knobs.saturate_pt);
  foreach (all[n]) begin
    int unsigned a = all[n].addr;
    bit window = a >= ADDR_WINDOW && a < ADDR_WINDOW + 32;
    bit proj = a >= ADDR_PROJ && a < ADDR_PROJ + 32;
    bit cond = a >= ADDR_COND && a < ADDR_COND + 128;
    bit fit = a >= ADDR_FIT && chance(15);
    if ((window && chance(60)) || (proj && chance(40)) || (cond && chance(50)) || fit)
      writes.push_back(all[n]);
  end
  if (chance(40)) begin
    tt_apb_write_t w;
    w.addr = ADDR_LINK_ENABLE;
    w.data = ((32'd1 << LINKS) - 1) & ~(32'd1 << urange(0, LINKS - 1)) & ~(
        chance(30) ? 32'd1 << urange(0, LINKS - 1) : 0);
    if (chance(30)) w.data = (32'd1 << LINKS) - 1;
    writes.push_back(w);
  end
  begin
    tt_apb_write_t w;
    w.addr = ADDR_CFG_ID;
    w.data = take_cfg_id();
    writes.push_back(w);
  end
  foreach (writes[n]) apb_write(writes[n].addr, writes[n].data);
  if (on_pretrigger) begin
    longint target;
    do @(negedge clk_i); while (busy || cycle + 3 < next_pretrigger_cycle);
    // With the shadow free, a pretrigger two cycles after the setup phase is the first to see the
    // new bank.
    target = cycle + 3 + longint'(urange(0, 1));
    pinned_pretrigger_cycle = target;
    apb_write(ADDR_COMMIT, 1, target - 2);
  end else apb_write(ADDR_COMMIT, 1);
endtask

function automatic void expect_some(bit condition, string what);
  if (!condition) fail($sformatf("the test did not reach its target: %s", what));
endfunction

// TESTS
task automatic test_smoke();
  knobs.events = plusarg_int("events", 20);
  generated_config();
  traffic(knobs.events, 1);
endtask

task automatic test_random();
  knobs.events = plusarg_int("events", 200);
  knobs.max_segments = 24;
  knobs.tracks_max = 4;
  knobs.merger_ready_percent = 60;
  knobs.daq_ready_percent = 50;
  knobs.l1_accept_percent = 80;
  knobs.l2_accept_percent = 70;
  knobs.l1_skip_percent = 3;
  knobs.l2_skip_percent = 3;
  knobs.stray_percent = 1;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 120;
  knobs.ignore_busy_percent = 10;
  generated_config();
  traffic(knobs.events, 1);
endtask

task automatic test_reconfig();
  int rewrites = plusarg_int("rewrites", 10);
  knobs.events = plusarg_int("events", 300);
  knobs.max_segments = 16;
  knobs.tracks_max = 3;
  knobs.merger_ready_percent = 80;
  knobs.daq_ready_percent = 70;
  knobs.l2_accept_percent = 60;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 60;
  generated_config();
  fork
    traffic(knobs.events, 1);
    for (int r = 0; r < rewrites; r++) begin
      wait_cycles(int'(urange(50, 2 * 110 * knobs.events / rewrites)));
      rewrite(chance(knobs.commit_on_pretrigger_percent));
    end
  join
  $display("commits pinned to a pretrigger: %0d landed", pretrigger_on_commit);
endtask

task automatic test_broken_links();
  knobs.events = plusarg_int("events", 120);
  knobs.max_segments = 12;
  knobs.parity_error_percent = 3;
  knobs.framing_error_percent = 4;
  knobs.missing_marker_percent = 3;
  knobs.stop_percent = 2;
  knobs.babble_percent = 1;
  knobs.pretrigger_gap_min = 10;
  knobs.pretrigger_gap_max = 200;
  knobs.l2_accept_percent = 60;
  stray_words_expected = 1;
  generated_config();
  set_timers(80, 700);
  traffic(knobs.events, 1);
endtask

// A link falls silent in event A while B is pretriggered, with B's words before and after A's timer.
task automatic test_dr1_silent_link();
  int j = test_link();
  stray_words_expected = 1;
  knobs.max_segments   = 8;
  knobs.min_segments   = 2;
  generated_config();
  set_timers(150, 2000);
  for (int round = 0; round < 4; round++) begin
    tt_tb_event a = new_event();
    tt_tb_event b = new_event();
    tt_tb_event c = new_event();
    generator.make_event(a, shadow, knobs);
    generator.make_event(b, shadow, knobs);
    generator.make_event(c, shadow, knobs);
    while (a.plan[j].size() > 1) void'(a.plan[j].pop_back());
    if (a.plan[j].size() > 0 && is_marker(a.plan[j][0].data)) void'(a.plan[j].pop_back());
    b.force_pretrigger = 1;
    if (round % 2 == 1 && b.plan[j].size() > 0) b.plan[j][0].gap = 300;
    send_event(a, 1);
    wait_cycles(20);
    send_event(b, 0);
    send_event(c, 1);
    wait_cycles(600);
  end
endtask

// A masked link of A is still sending when a commit unmasks it, B is pretriggered after the swap.
task automatic test_dr1_mask_change();
  int j = test_link();
  stray_words_expected = 1;
  knobs.max_segments   = 8;
  knobs.min_segments   = 2;
  generated_config(((32'd1 << LINKS) - 1) & ~(32'd1 << j));
  set_timers(150, 2000);
  for (int round = 0; round < 4; round++) begin
    tt_tb_event a = new_event();
    tt_tb_event b = new_event();
    logic [31:0] mask = round % 2 == 0 ? (32'd1 << LINKS) - 1 : ((32'd1 << LINKS) - 1) & ~(32'd1 << j);
    generator.make_event(a, shadow, knobs);
    generator.make_event(b, shadow, knobs);
    foreach (a.plan[j][k]) a.plan[j][k].gap = 12;
    b.force_pretrigger = round >= 2;
    send_event(a, 1);
    apb_write(ADDR_LINK_ENABLE, mask);
    apb_write(ADDR_CFG_ID, take_cfg_id());
    apb_write(ADDR_COMMIT, 1);
    send_event(b, 1);
    wait_cycles(500);
  end
endtask

// All slots held by events waiting for L2, then events without a slot and their strobes.
task automatic test_dr2_buffer_full();
  int overflowed = 0;
  knobs.max_segments = 6;
  knobs.pretrigger_gap_min = 250;
  knobs.pretrigger_gap_max = 300;
  generated_config();
  apb_write(ADDR_THRESH, 32'h0000_0100);
  l2_hold = 1;
  for (int e = 0; e < EVENTS + 3; e++) begin
    tt_tb_event ev = new_event();
    ev.l1_plan  = STROBE_ACCEPT;
    ev.l2_plan  = e == EVENTS + 1 ? STROBE_REJECT : STROBE_ACCEPT;
    ev.l1_delay = int'(urange(0, 40));
    generator.make_event(ev, shadow, knobs);
    send_event(ev, 0);
  end
  wait_cycles(2000);
  foreach (events[n]) overflowed += int'(events[n].contrib_seen && events[n].contrib[52]);
  expect_some(overflowed >= 3, "events without a buffer slot");
  l2_hold = 0;
endtask

// L1 and L2 strobes before the input of the event has closed.
task automatic test_dr2_early_l1();
  knobs.events = plusarg_int("events", 40);
  knobs.max_segments = 10;
  knobs.word_gap_percent = 60;
  knobs.word_gap_max = 6;
  knobs.strobe_delay_min = 0;
  knobs.strobe_delay_max = 3;
  knobs.l1_accept_percent = 70;
  knobs.l2_accept_percent = 70;
  generated_config();
  traffic(knobs.events, 1);
endtask

task automatic test_dr2_lost_l2();
  knobs.events = plusarg_int("events", 80);
  knobs.l1_skip_percent = 10;
  knobs.l2_skip_percent = 25;
  knobs.stray_percent = 2;
  generated_config();
  traffic(knobs.events, 1);
  wait_cycles(1000);
  expect_some(count_expected[3] > 0 && count_expected[4] > 0, "lost L1 and lost L2 strobes");
endtask

// A dense event followed at once by one-segment events, with a slow merger.
task automatic test_dr3_dense_then_single();
  knobs.merger_ready_percent = 30;
  knobs.pretrigger_gap_min   = 2;
  knobs.pretrigger_gap_max   = 4;
  generated_config();
  for (int round = 0; round < 5; round++) begin
    knobs.max_segments = 32;
    knobs.min_segments = 24;
    knobs.tracks_max   = 30;
    random_event(1);
    knobs.max_segments = 1;
    knobs.min_segments = 1;
    knobs.tracks_max   = 0;
    repeat (3) random_event(1);
    wait_cycles(400);
  end
endtask

// 63 tracks crossing every layer, 32 segments per link.
task automatic test_dr4_dense_tracks();
  generated_config();
  for (int round = 0; round < 3; round++) begin
    tt_tb_event ev = new_event();
    logic [31:0] data[MAX_LINKS][$];
    for (int t = 0; t < 63; t++) generator.add_track(shadow, data, LAYERS, 0, t % 2, 95 * t - 3000);
    for (int j = 0; j < LINKS; j++)
    while (data[j].size() < 32 && data[j].size() < SEGS_PER_LINK)
    data[j].push_back(generator.random_segment());
    generator.plan_links(ev, data, knobs);
    send_event(ev, 1);
    wait_cycles(600);
  end
endtask

// Two events at 32 segments per link back to back, once ignoring busy and once honouring it.
task automatic test_dr5_back_to_back();
  knobs.word_gap_percent = 0;
  knobs.max_segments = 32;
  knobs.min_segments = 32;
  knobs.tracks_max = 10;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 2;
  generated_config();
  for (int round = 0; round < 4; round++) begin
    tt_tb_event a = new_event();
    tt_tb_event b = new_event();
    generator.make_event(a, shadow, knobs);
    generator.make_event(b, shadow, knobs);
    b.force_pretrigger = round % 2 == 0;
    send_event(a, 1);
    send_event(b, 1);
    wait_cycles(800);
  end
endtask

// DAQ readout of a full link while the same link takes the next event.
task automatic test_dr8_daq_rate();
  knobs.word_gap_percent = 0;
  knobs.max_segments = SEGS_PER_LINK;
  knobs.min_segments = SEGS_PER_LINK;
  knobs.tracks_max = 2;
  knobs.strobe_delay_min = 1;
  knobs.strobe_delay_max = 2;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 10;
  generated_config();
  traffic(8, 1);
  wait_cycles(2000);
  $display("DR-8 minimum DAQ rate %0.2f beats per cycle", daq_min_rate);
  expect_some(readouts >= 4, "readouts to measure");
  if (daq_min_rate < 0.8)
    fail($sformatf("DAQ readout rate %0.2f beats per cycle while the link is written", daq_min_rate
         ));
endtask

// The oldest slot waits for L2 while later events are rejected and their slots reused.
task automatic test_dr9_oldest_held();
  tt_tb_event held = new_event();
  int overflowed = 0;
  knobs.max_segments = 6;
  generated_config();
  generator.make_event(held, shadow, knobs);
  held.l1_plan = STROBE_ACCEPT;
  held.l2_plan = STROBE_NONE;
  send_event(held, 1);
  // Stays below the queue depth, because the held event also keeps its queue entry.
  for (int e = 0; e < 2 * EVENTS - 4; e++) begin
    tt_tb_event ev = new_event();
    generator.make_event(ev, shadow, knobs);
    ev.l1_plan = STROBE_REJECT;
    send_event(ev, 1);
  end
  wait_cycles(1000);
  foreach (events[n]) overflowed += int'(events[n].contrib_seen && events[n].contrib[52]);
  if (overflowed > 0)
    fail($sformatf("%0d events got no slot while only the oldest slot was held", overflowed));
  begin
    tt_strobe_item_t item;
    item.event_index = held.index;
    item.kind = STROBE_ACCEPT;
    item.earliest = cycle;
    l2_queue.push_back(item);
  end
endtask

// The merger is stalled across many events, then released.
task automatic test_dr10_merger_stall();
  knobs.max_segments = 8;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 30;
  generated_config();
  traffic(5, 1);
  merger_stall = 1;
  traffic(60, 1);
  wait_cycles(800);
  foreach (events[n])
    if (events[n].pretriggered && !events[n].contrib_seen && cycle - events[n].pre_cycle > 700)
      fail($sformatf("%s: no contribution while the merger is stalled", event_name(events[n])));
  merger_stall = 0;
  traffic(10, 1);
  wait_cycles(2000);
  expect_some(merger_drops > 0, "dropped merger packets");
endtask

task automatic test_busy_ignored();
  int skipped = 0;
  knobs.events = plusarg_int("events", 100);
  knobs.max_segments = 12;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 40;
  generated_config();
  traffic(knobs.events, 0);
  wait_cycles(1000);
  foreach (events[n]) skipped += int'(events[n].contrib_seen && events[n].contrib[53]);
  expect_some(skipped > 0, "events not processed");
endtask

task automatic test_pt_saturation();
  knobs.events = plusarg_int("events", 60);
  knobs.saturate_pt = 1;
  knobs.tracks_max = 6;
  generated_config();
  traffic(knobs.events, 1);
  wait_cycles(1000);
  expect_some(saturated_positive > 0 && saturated_negative > 0, "q/pt saturated at both charges");
endtask

// COMMIT in the same cycle as every end-of-event marker of an event.
task automatic test_commit_at_marker();
  knobs.max_segments = 6;
  generated_config();
  for (int round = 0; round < 8; round++) begin
    tt_tb_event ev = new_event();
    longint target;
    generator.make_event(ev, shadow, knobs);
    apb_write(ADDR_CFG_ID, take_cfg_id());
    apb_write(ADDR_WINDOW, {4'd0, 12'(urange(4, 24)), 4'd0, 12'(urange(2, 60))});
    send_event(ev, 1);
    target = cycle + 40;
    pinned_marker_event = ev.index;
    pinned_marker_cycle = target;
    apb_write(ADDR_COMMIT, 1, target - 1);
    wait_cycles(300);
  end
  expect_some(commit_on_marker > 0, "markers in the commit cycle");
endtask

task automatic test_reset_mid_traffic();
  knobs.events = plusarg_int("events", 120);
  knobs.max_segments = 12;
  knobs.merger_ready_percent = 70;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 40;
  stray_words_expected = 1;
  generated_config();
  fork
    traffic(knobs.events, 1);
    for (int r = 0; r < 3; r++) begin
      wait_cycles(int'(urange(1500, 3000)));
      rst_ni = 0;
      wait_cycles(int'(urange(1, 6)));
      rst_ni = 1;
      generated_config();
    end
  join
endtask

// Pretrigger, link word and APB access in the first cycle after reset, and an APB read started in reset.
task automatic test_reset_first_cycle();
  logic [31:0] value;
  knobs.max_segments = 6;
  generated_config();
  traffic(5, 1);
  wait_cycles(1500);
  for (int round = 0; round < 2; round++) begin
    tt_tb_event ev;
    longint first;
    rst_ni = 0;
    wait_cycles(4);
    if (round == 1)
      fork
        begin
          apb_read(ADDR_ID, value);
          if (value != 32'h5454_5031) fail($sformatf("ID read across reset returned %08h", value));
        end
      join_none
    wait_cycles(2);
    ev = new_event();
    generator.make_event(ev, shadow, knobs);
    ev.force_pretrigger = 1;
    for (int j = 0; j < LINKS; j++) ev.plan[j][0].gap = 0;
    @(negedge clk_i);
    rst_ni = 1;
    first = cycle + 2;
    next_pretrigger_cycle = 0;
    pinned_pretrigger_cycle = first;
    fork
      send_event(ev, 0);
      if (round == 0) apb_write(ADDR_THRESH, 32'h0000_0202, first);
    join
    if (ev.pre_cycle != first)
      fail($sformatf("pretrigger landed in cycle %0d instead of %0d", ev.pre_cycle, first));
    wait_cycles(1000);
    expect_some(ev.contrib_seen, "contribution for the first-cycle event");
    generated_config();
    traffic(5, 1);
    wait_cycles(1000);
  end
endtask

task automatic test_case();
  string path;
  tt_tb_case file = new();
  if (!$value$plusargs("case=%s", path)) path = "dv/tests/cases/hand_small.txt";
  if (!file.load(path)) begin
    fail($sformatf("case file %s not loaded", path));
    return;
  end
  if (file.layers != LAYERS || file.segs_per_link != SEGS_PER_LINK || file.events != EVENTS)
    $fatal(
        1,
        "case file %s is for build %0d %0d %0d",
        path,
        file.layers,
        file.segs_per_link,
        file.events
    );
  configure(file.writes);
  foreach (file.items[n]) begin
    tt_tb_event ev = new(events.size(), file.items[n].evnum);
    events.push_back(ev);
    by_evnum[ev.evnum] = ev;
    for (int j = 0; j < LINKS; j++)
    foreach (file.items[n].words[j][k]) begin
      tt_link_item_t it;
      it.data = file.items[n].words[j][k];
      it.parity = file.items[n].parity[j][k];
      it.gap = chance(knobs.word_gap_percent) ? int'(urange(1, knobs.word_gap_max)) : 0;
      it.event_index = ev.index;
      ev.plan[j].push_back(it);
    end
    ev.truth_tracks = file.items[n].truth.size();
    send_event(ev, 1);
  end
  next_evnum = file.items.size() > 0 ? file.items[file.items.size()-1].evnum + 1 : next_evnum;
endtask

task automatic run_test();
  wait_cycles(5);
  check_identity();
  case (test_name)
    "smoke": test_smoke();
    "random": test_random();
    "reconfig": test_reconfig();
    "broken_links": test_broken_links();
    "dr1_silent_link": test_dr1_silent_link();
    "dr1_mask_change": test_dr1_mask_change();
    "dr2_buffer_full": test_dr2_buffer_full();
    "dr2_early_l1": test_dr2_early_l1();
    "dr2_lost_l2": test_dr2_lost_l2();
    "dr3_dense_then_single": test_dr3_dense_then_single();
    "dr4_dense_tracks": test_dr4_dense_tracks();
    "dr5_back_to_back": test_dr5_back_to_back();
    "dr8_daq_rate": test_dr8_daq_rate();
    "dr9_oldest_held": test_dr9_oldest_held();
    "dr10_merger_stall": test_dr10_merger_stall();
    "busy_ignored": test_busy_ignored();
    "pt_saturation": test_pt_saturation();
    "commit_at_marker": test_commit_at_marker();
    "reset_mid_traffic": test_reset_mid_traffic();
    "reset_first_cycle": test_reset_first_cycle();
    "case": test_case();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
  drain();
endtask
