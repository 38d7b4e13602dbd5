// Every test is a task of its own that Verilator does not inline (no_inline_task), so that each
// becomes a C++ function that --output-split-cfuncs puts in files of its own. Inlined into the one
// initial block, the tests made one coroutine of 38 MB of C++ that Verilator took minutes to write
// and one compiler process took several minutes and 4.8 GB to compile, in every top-level build.
// The tasks read and write the testbench's variables, which Verilator reports as IMPURE
// (tb_waivers.vlt); the SUMMARY lines of every top-level test are the same as with inlined tests.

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

// Writes a random subset of windows, coefficients, conditions and link masks with a new ID.
task automatic write_random_changes();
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
endtask

// Writes a random subset of the exchange settings of the test's build: the output and input
// enables, XCHG_DEADLINE, and the band limits and transform coefficients of some layers. Returns
// the number of registers written.
task automatic write_exchange_changes(output int written);
  tt_apb_write_t writes[$];
  if (chance(60)) generator.add(writes, ADDR_XCHG_ENABLE, urange(0, 15) | (chance(60) ? 4'hC : 4'h0));
  if (chance(60)) generator.add(writes, ADDR_XCHG_DEADLINE, chance(40) ? urange(0, 24) : urange(25, 400));
  for (int i = 0; i < LAYERS; i++) begin
    if (chance(40)) begin
      int lo = -4096 + int'(urange(0, 4 * XCHG_BAND));
      int hi = 4096 - int'(urange(0, 4 * XCHG_BAND));
      generator.add(writes, ADDR_EDGE + 4 * i, {2'b00, 14'(hi), 2'b00, 14'(lo)});
    end
    for (int side = 0; side < 2; side++)
      if (chance(25)) begin
        int k = int'(urange(0, 15));
        int b = chance(80) ? (1 << (k < 12 ? k : 12)) + int'(urange(0, 16)) - 8 : int'(urange(0, 65535)) - 32768;
        int a = int'(urange(0, 16383)) - 8192;
        int c = int'(urange(0, 255)) - 128;
        generator.add(writes, ADDR_XFORM_OFS + 64 * side + 8 * i, {8'd0, 8'(c), 2'b00, 14'(a)});
        generator.add(writes, ADDR_XFORM_MUL + 64 * side + 8 * i, {12'd0, 4'(k), 16'(b)});
      end
  end
  if (writes.size() == 0) generator.add(writes, ADDR_XCHG_ENABLE, urange(0, 15));
  foreach (writes[n]) apb_write(writes[n].addr, writes[n].data);
  written = writes.size();
endtask

// Commits with the next pretrigger pinned to the access cycle of the write (offset 0) or the
// cycle after it (offset 1). A banked write must have completed since the last commit, so that the
// shadow is unlocked and an event pretriggered after the access takes the new bank.
task automatic pinned_commit(int offset);
  tt_tb_pin pin;
  longint setup = cycle + 2;
  pin.cycle = setup + 1 + APB_REGISTER_WAITS + longint'(offset);
  pin.done = -1;
  pin.old_id = commits[commits.size()-1].cfg.cfg_id();
  pin.new_id = shadow.cfg_id();
  pinned_pretrigger_cycle = pin.cycle;
  apb_write(ADDR_COMMIT, 1, setup);
  pin.done = commits[commits.size()-1].done;
  pins.push_back(pin);
endtask

// An event number from lowest to highest steps after the last pretrigger
function automatic int unsigned number_near_last(int lowest, int highest);
  logic [31:0] last = lock_late.last_evnum(cycle + 1);
  int unsigned base = last[31] ? int'(last[23:0]) : next_evnum;
  return (base + lowest + int'(urange(0, highest - lowest))) & 32'hFF_FFFF;
endfunction


// Writes a random subset, or nothing for a repeated commit, and schedules the swap at a random
// number around the last pretrigger. The host then polls STATUS until the swap, because banked
// writes are refused while it is pending. The test repeats a quarter of the commits at once, one or
// two numbers ahead, so that the number comes up while the previous swap still holds the shadow.
// swapped is clear when the traffic ended with the swap still pending. A share of the rewrites,
// exchange_percent, also changes the exchange settings.
task automatic scheduled_rewrite(bit repeat_commit, int exchange_percent, output bit swapped,
                                 output int exchange_writes);
  logic [31:0] value;
  exchange_writes = 0;
  if (!repeat_commit) begin
    write_random_changes();
    if (exchange_percent > 0 && chance(exchange_percent)) write_exchange_changes(exchange_writes);
  end
  apb_write(ADDR_COMMIT_AT, repeat_commit ? number_near_last(1, 2) : number_near_last(-3, 8));
  expect_last_evnum("after a scheduled rewrite");
  wait_for_swap(swapped);
endtask

// Polls STATUS until the scheduled commit has swapped or the traffic has ended
task automatic wait_for_swap(output bit swapped);
  logic [31:0] value;
  do begin
    wait_cycles(16);
    apb_read(ADDR_STATUS, value);
    check_status_model(value, apb_cycle - APB_REGISTER_WAITS, "while polling for the swap");
  end while (value[STATUS_SCHEDULED] && !traffic_finished);
  swapped = !value[STATUS_SCHEDULED];
endtask

// HELD SCHEDULED COMMIT
bit hold_next;  // the traffic pauses the marker of the test link in its next event
tt_tb_event holder;
int hold_pause;

task automatic held_traffic(int n);
  int j = test_link();
  for (int e = 0; e < n; e++) begin
    tt_tb_event ev = new_event();
    generator.make_event(ev, commits[commits.size()-1].cfg, knobs);
    if (hold_next) begin
      ev.plan[j][ev.plan[j].size()-1].gap = hold_pause;
      holder = ev;
      hold_next = 0;
    end
    send_event(ev, 1);
  end
endtask

// Writes COMMIT_AT with the number of the next event of the traffic. Pretriggers are held back
// from before the number is taken until after the access cycle, so the write is on time and that
// event is the first one compared.
task automatic commit_at_next_event(output int unsigned number);
  tt_tb_event last;
  pinned_pretrigger_cycle = LOCK_NEVER;
  @(negedge clk_i);
  last = events[events.size()-1];
  number = last.pretriggered ? next_evnum : last.evnum;
  apb_write(ADDR_COMMIT_AT, number);
  pinned_pretrigger_cycle = -1;
  expect_last_evnum("after a scheduled rewrite");
endtask

// Polls STATUS until the shadow is neither locked nor waiting for its copy
task automatic wait_for_free_shadow();
  logic [31:0] value;
  do begin
    wait_cycles(16);
    apb_read(ADDR_STATUS, value);
    check_status_model(value, apb_cycle - APB_REGISTER_WAITS, "while polling for the copy");
  end while (value[1] || value[2]);
endtask

// The rewrite also disables the test link and lands on time. With the shadow free again, the
// traffic pauses the marker of that link in its next event, the holder, and a second COMMIT_AT
// lands on time on the event after it, which leaves the holder's bank as the locked shadow. A third
// COMMIT_AT then names the next event at once, so its number comes up with the shadow locked and
// the swap waits for the holder to drain. The link is disabled in both banks because an enabled
// one would keep the front end busy and hold back the pretriggers instead. reached is set when the
// early bound of the lock model has the third swap after its ready pretrigger.
task automatic held_rewrite(int exchange_percent, output bit swapped, output bit reached,
                            output int commit_writes, output int exchange_writes);
  int j = test_link();
  int unsigned number;
  int request;
  exchange_writes = 0;
  commit_writes = 0;
  swapped = 0;
  reached = 0;
  write_random_changes();
  if (exchange_percent > 0 && chance(exchange_percent)) write_exchange_changes(exchange_writes);
  apb_write(ADDR_LINK_ENABLE, shadow.read(ADDR_LINK_ENABLE) & ~(32'd1 << j));
  commit_at_next_event(number);
  commit_writes++;
  wait_for_swap(swapped);
  if (!swapped) return;
  wait_for_free_shadow();

  // holder
  holder = null;
  hold_next = 1;
  while (!(holder != null && holder.pretriggered) && !traffic_finished) @(negedge clk_i);
  hold_next = 0;
  if (traffic_finished) begin
    swapped = 0;
    return;
  end

  // swap that leaves the holder in the shadow
  commit_at_next_event(number);
  commit_writes++;
  wait_for_swap(swapped);
  if (!swapped) return;

  // commit held by the lock
  commit_at_next_event(number);
  commit_writes++;
  request = lock_early.requests.size() - 1;
  wait_for_swap(swapped);
  if (!swapped) return;
  update_lock_releases();
  lock_early.schedule(cycle);
  reached = lock_early.late_lock[request];
  if (!reached)
    fail($sformatf("COMMIT_AT of event %0d was not held by the lock, the holder %s closed link %0d in cycle %0d",
                   number, event_name(holder), j, holder.close_cycle[j]));
endtask

task automatic rewrite(bit on_pretrigger, int exchange_percent, output int exchange_writes);
  exchange_writes = 0;
  write_random_changes();
  if (exchange_percent > 0 && chance(exchange_percent)) write_exchange_changes(exchange_writes);
  if (on_pretrigger) begin
    do @(negedge clk_i); while (busy || cycle + 3 < next_pretrigger_cycle);
    pinned_commit(int'(urange(0, 1)));
  end else apb_write(ADDR_COMMIT, 1);
endtask

function automatic void expect_some(bit condition, string what);
  if (!condition) fail($sformatf("the test did not reach its target: %s", what));
endfunction

// TESTS
task automatic test_smoke();
  /* verilator no_inline_task */
  knobs.events = plusarg_int("events", 20);
  generated_config();
  traffic(knobs.events, 1);
endtask

task automatic test_random();
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
  int rewrites = plusarg_int("rewrites", 10);
  int scheduled_percent = exchange_map ? plusarg_int("commit_at", 0) : 0;
  int exchange_percent = exchange_map ? plusarg_int("exchange_rewrites", 50) : 0;
  int held_every = scheduled_percent > 0 ? plusarg_int("held_every", 4) : 0;
  int scheduled = 0;
  int scheduled_rounds = 0;
  int held_rounds = 0;
  int held_reached = 0;
  int exchange_rewrites = 0;
  int exchange_writes = 0;
  knobs.events = plusarg_int("events", 300);
  knobs.max_segments = 16;
  knobs.tracks_max = 3;
  knobs.merger_ready_percent = 80;
  knobs.daq_ready_percent = 70;
  knobs.l2_accept_percent = 60;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 60;
  // Rewritten exchange settings change the lanes and the words left out of tracking, so the
  // lanes are checked and both neighbour models send, whatever the inputs' enables.
  if (exchange_percent > 0) begin
    xchg_checks  = 1;
    neighbour_on = '{1, 1};
  end
  generated_config();
  // The held marker must not reach the inactivity timer
  if (held_every > 0) begin
    hold_pause = plusarg_int("hold_pause", 400);
    set_timers(hold_pause + 600, 4096);
  end
  fork
    begin
      if (held_every > 0) held_traffic(knobs.events);
      else traffic(knobs.events, 1);
      traffic_finished = 1;
    end
    for (int r = 0; r < rewrites; r++) begin
      bit swapped = 1;
      int written;
      wait_cycles(int'(urange(50, 2 * 110 * knobs.events / rewrites)));
      if (chance(scheduled_percent)) begin
        bit held = held_every > 0 && scheduled_rounds % held_every == 0;
        scheduled_rounds++;
        if (held) begin
          bit reached;
          int commit_writes;
          held_rewrite(exchange_percent, swapped, reached, commit_writes, written);
          scheduled += commit_writes;
          held_rounds += int'(swapped);
          held_reached += int'(reached);
        end else begin
          scheduled++;
          scheduled_rewrite(0, exchange_percent, swapped, written);
          if (swapped && chance(25)) begin
            int repeat_written;
            scheduled++;
            scheduled_rewrite(1, 0, swapped, repeat_written);
          end
        end
        exchange_rewrites += int'(written > 0);
        exchange_writes += written;
      end else begin
        rewrite(chance(knobs.commit_on_pretrigger_percent), exchange_percent, written);
        exchange_rewrites += int'(written > 0);
        exchange_writes += written;
      end
      if (!swapped) break;
    end
  join
  $display("commits pinned to a pretrigger: %0d landed, %0d in the access cycle, %0d in the cycle after",
           pretrigger_on_commit, pins_old_bank, pins_new_bank);
  if (scheduled_percent > 0) begin
    $display("scheduled commits: %0d rewrites, %0d late writes, %0d late commits, %0d events with xchg_error, %0d left open by the bounds, %0d banked writes refused",
             scheduled, late_writes, lock_late.late_commits(cycle), flagged[6], xchg_error_open,
             apb_refused_writes);
    expect_some(late_writes > 0, "a COMMIT_AT write naming a sampled number");
    expect_some(lock_early.late_commits(cycle) > late_writes, "a scheduled commit held by the lock");
    if (held_every > 0) begin
      $display("held rewrites: %0d of %0d completed, %0d with the third commit held by the lock",
               held_rounds, (scheduled_rounds + held_every - 1) / held_every, held_reached);
      expect_some(held_reached > 0, "a held rewrite whose third commit waited for the lock");
    end
    expect_some(flagged[6] > 0, "events with xchg_error");
  end
  if (exchange_percent > 0) begin
    $display("exchange rewrites: %0d of %0d rewrites, %0d registers, data beats sent %0d/%0d, left out %0d past EDGE_SEGS and %0d after the deadline",
             exchange_rewrites, rewrites, exchange_writes, xsend_counts[0][0], xsend_counts[1][0],
             xsend_counts[0][1] + xsend_counts[1][1], xsend_counts[0][2] + xsend_counts[1][2]);
    expect_some(exchange_rewrites > 0, "a rewrite of the exchange settings");
    expect_some(xsend_counts[0][0] > 0 && xsend_counts[1][0] > 0, "data beats on both outputs");
    expect_some(xsend_counts[0][1] + xsend_counts[1][1] > 0, "edge words left out past EDGE_SEGS");
    expect_some(xsend_counts[0][2] + xsend_counts[1][2] > 0, "edge words left out after the deadline");
  end
endtask

task automatic test_broken_links();
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  drain();
  $display("DR-8 DAQ rate %0d beats in %0d ready cycles over %0d packets, lowest %0.4f beats per cycle",
           daq_rate_beats, daq_ready_cycles, daq_rate_packets, daq_min_rate);
  expect_some(readouts >= 4, "readouts to measure");
  expect_some(daq_rate_packets >= 4, "packets of 32 beats or more");
  if (daq_rate_beats < daq_ready_cycles)
    fail($sformatf(
         "DAQ readout took %0d beats in %0d ready cycles while the link is written",
         daq_rate_beats,
         daq_ready_cycles
         ));
endtask

// The oldest slot waits for L2 while later events are rejected and their slots reused.
task automatic test_dr9_oldest_held();
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
  knobs.max_segments = 8;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 30;
  generated_config();
  traffic(5, 1);
  merger_stall = 1;
  // Every packet has at least three beats, so 120 packets overflow the merger queue whatever the
  // track counts are
  traffic(120, 1);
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
  /* verilator no_inline_task */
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

// BUSY AND THRESHOLDS
// An event with the next number of the test's own series, held until the test sends its L1
function automatic tt_tb_event numbered_event(int unsigned number, tt_strobe_e l1_plan);
  tt_tb_event ev;
  next_evnum = number;
  ev = new_event();
  generator.make_event(ev, commits[commits.size()-1].cfg, knobs);
  ev.l1_plan = l1_plan;
  ev.l2_plan = STROBE_ACCEPT;
  ev.force_pretrigger = 0;
  return ev;
endfunction

// Pretriggers as a trigger processor that honours busy_o would, in the first cycle with busy_o low
task automatic pretrigger_when_free(tt_tb_event ev);
  do @(negedge clk_i); while (in_reset || busy);
  issue_pretrigger(ev);
  @(negedge clk_i);
  pretrigger = 0;
  pretrigger_evnum = 24'($urandom);
endtask

// Pretriggers first in the first cycle with busy_o low, and second in the next cycle when busy_o
// is low there or always_send is set. Taking a slot, a queue entry or the front end in cycle p must show
// on busy_o in cycle p+1.
task automatic pretrigger_pair(tt_tb_event first, tt_tb_event second, bit always_send, output bit sent);
  longint at;
  do @(negedge clk_i); while (in_reset || busy);
  issue_pretrigger(first);
  at = cycle;
  @(negedge clk_i);
  if (!busy)
    fail($sformatf("%s: busy_o low in cycle %0d, the cycle after its processed pretrigger in cycle %0d",
                   event_name(first), cycle, at));
  sent = always_send || !busy;
  if (sent) begin
    issue_pretrigger(second);
    @(negedge clk_i);
  end
  pretrigger = 0;
  pretrigger_evnum = 24'($urandom);
endtask

// Takes back an event that the test planned and did not pretrigger
function automatic void forget_event(tt_tb_event ev);
  by_evnum.delete(ev.evnum);
  void'(events.pop_back());
endfunction

function automatic void push_l1(tt_tb_event ev, tt_strobe_e kind);
  tt_strobe_item_t item;
  item.event_index = ev.index;
  item.kind = kind;
  item.earliest = cycle;
  l1_queue.push_back(item);
endfunction

task automatic wait_strobes_sent(int limit);
  for (int n = 0; n < limit && (l1_queue.size() > 0 || l2_queue.size() > 0); n++) @(negedge clk_i);
  if (l1_queue.size() > 0 || l2_queue.size() > 0) fail("strobes still queued");
endtask

// busy_o must be high in the cycle after a processed pretrigger, so that a second pretrigger in
// that cycle is one that the trigger processor sent against busy.
task automatic test_busy_next_cycle();
  /* verilator no_inline_task */
  int rounds = plusarg_int("rounds", 4);
  knobs.max_segments = 6;
  generated_config();
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event first = numbered_event(24'h10 + 2 * round, STROBE_REJECT);
    tt_tb_event second = numbered_event(24'h11 + 2 * round, STROBE_REJECT);
    bit sent;
    wait_settled();
    pretrigger_pair(first, second, 1, sent);
    wait_for_contribution(first, 5000);
    wait_for_contribution(second, 5000);
  end
endtask

// The slot and queue thresholds at the last slot or entry above them, then eager traffic that
// pretriggers in every cycle in which busy_o is low.
task automatic test_busy_thresholds();
  /* verilator no_inline_task */
  int unsigned slot_levels[2] = '{1, 3};
  int unsigned queue_levels[2] = '{1, 4};
  knobs.max_segments = 4;
  knobs.tracks_max = 1;
  generated_config();

  // Slot threshold
  foreach (slot_levels[k]) begin
    int unsigned level = slot_levels[k];
    tt_tb_event held[$];
    tt_tb_event first, second;
    logic [31:0] free;
    bit sent;
    wait_settled();
    apb_write(ADDR_THRESH, {17'd0, 7'd1, 2'd0, 6'(level)});
    for (int e = 0; e < EVENTS - int'(level); e++) begin
      held.push_back(numbered_event(next_evnum, STROBE_NONE));
      pretrigger_when_free(held[e]);
    end
    apb_read(ADDR_FREE, free);
    if (free[5:0] != 6'(level)) fail($sformatf("FREE %08h with %0d of %0d slots held", free, held.size(), EVENTS));
    first = numbered_event(next_evnum, STROBE_NONE);
    second = numbered_event(next_evnum, STROBE_NONE);
    pretrigger_pair(first, second, 0, sent);
    held.push_back(first);
    if (sent) held.push_back(second);
    else forget_event(second);
    // Fewer slots are free than SLOT_THRESH until the strobes come
    for (int n = 0; n < 300; n++) begin
      @(negedge clk_i);
      if (!busy) begin
        fail($sformatf("busy_o low in cycle %0d with %0d slots free and SLOT_THRESH %0d", cycle, level - 1, level));
        break;
      end
    end
    foreach (held[n]) push_l1(held[n], STROBE_REJECT);
    wait_strobes_sent(200);
  end

  // Queue threshold, with the slot term off
  foreach (queue_levels[k]) begin
    int unsigned level = queue_levels[k];
    int depth = 2 * EVENTS;
    tt_tb_event held[$];
    tt_tb_event first, second;
    logic [31:0] free;
    logic [31:0] dropped_before;
    logic [31:0] dropped;
    bit sent;
    wait_settled();
    apb_write(ADDR_THRESH, {17'd0, 7'(level), 8'd0});
    apb_read(ADDR_EVENT_COUNTERS + 4 * 11, dropped_before);
    for (int e = 0; e < depth - int'(level); e++) begin
      held.push_back(numbered_event(next_evnum, STROBE_NONE));
      pretrigger_when_free(held[e]);
    end
    apb_read(ADDR_FREE, free);
    if (free[14:8] != 7'(level))
      fail($sformatf("FREE %08h with %0d of %0d queue entries held", free, held.size(), depth));
    first = numbered_event(next_evnum, STROBE_NONE);
    second = numbered_event(next_evnum, STROBE_NONE);
    // A dropped pretrigger opens no event, so the second sends no word and a timer closes it here
    for (int j = 0; j < LINKS; j++) second.plan[j].delete();
    pretrigger_pair(first, second, 0, sent);
    held.push_back(first);
    if (sent) held.push_back(second);
    else forget_event(second);
    wait_cycles(20);
    apb_read(ADDR_EVENT_COUNTERS + 4 * 11, dropped);
    if (dropped != dropped_before) begin
      fail($sformatf("%s: pretrigger in cycle %0d with busy_o %b dropped for a full event queue",
                     event_name(second), second.pre_cycle, second.busy_seen));
      second.discarded = 1;
      void'(held.pop_back());
      foreach (l1_waiting[n])
        if (l1_waiting[n] == second.index) begin
          l1_waiting.delete(n);
          break;
        end
    end
    for (int n = 0; n < 300; n++) begin
      @(negedge clk_i);
      if (!busy) begin
        fail($sformatf("busy_o low in cycle %0d with %0d queue entries free and QUEUE_THRESH %0d", cycle,
                       level - 1, level));
        break;
      end
    end
    foreach (held[n]) push_l1(held[n], STROBE_REJECT);
    wait_strobes_sent(400);
  end

  // Eager traffic, with random strobes and a slow DAQ sink holding slots and entries
  knobs.l1_accept_percent = 80;
  knobs.l2_accept_percent = 70;
  knobs.strobe_delay_min = 20;
  knobs.strobe_delay_max = 400;
  knobs.daq_ready_percent = 30;
  for (int round = 0; round < 4; round++) begin
    wait_settled();
    apb_write(ADDR_THRESH, {17'd0, 7'(urange(1, 4)), 2'd0, 6'(urange(0, 3))});
    for (int e = 0; e < 3 * EVENTS; e++) begin
      tt_tb_event ev = new_event();
      generator.make_event(ev, commits[commits.size()-1].cfg, knobs);
      ev.force_pretrigger = 0;
      forever begin
        @(negedge clk_i);
        pretrigger = 0;
        if (!in_reset && !busy) break;
      end
      issue_pretrigger(ev);
    end
    @(negedge clk_i);
    pretrigger = 0;
  end
  knobs.daq_ready_percent = 100;
endtask

// A reject's free must not wait for the DAQ sink. Every slot is taken, then more readouts wait
// than the buffer has slots while the sink stalls, and a later event is rejected.
task automatic test_free_behind_readouts();
  /* verilator no_inline_task */
  // The specification bounds the free by the event's writes only. 40 cycles covers the reject's
  // path through the sequencer and the buffer and lies far below the stall of the sink.
  int bound = plusarg_int("free_bound", 40);
  tt_tb_event slotted[$];
  tt_tb_event unslotted[$];
  tt_tb_event late_event;
  logic [31:0] free;
  longint seen_at;
  bit freed = 0;
  knobs.max_segments = 6;
  knobs.tracks_max = 2;
  generated_config();
  apb_write(ADDR_THRESH, 32'h0000_0100);

  // E0 to E(N-1) take the slots, X1 and X2 find none
  for (int e = 0; e < EVENTS + 2; e++) begin
    tt_tb_event ev = numbered_event(next_evnum, STROBE_NONE);
    send_event(ev, 1);
    if (e < EVENTS) slotted.push_back(ev);
    else unslotted.push_back(ev);
  end
  foreach (slotted[n]) wait_for_contribution(slotted[n], 5000);
  foreach (unslotted[n]) wait_for_contribution(unslotted[n], 5000);
  foreach (slotted[n])
    if (slotted[n].contrib[52]) fail($sformatf("%s: no slot with a free slot left", event_name(slotted[n])));
  foreach (unslotted[n])
    if (!unslotted[n].contrib[52]) fail($sformatf("%s: a slot after every slot was taken", event_name(unslotted[n])));

  // E0 is read out until the sink stalls after three beats
  daq_budget = 3;
  push_l1(slotted[0], STROBE_ACCEPT);
  for (int n = 0; n < 2000 && daq_budget > 0; n++) @(negedge clk_i);
  if (daq_budget > 0) fail("the DAQ sink did not take three beats of the first readout");

  // Readouts of every other slotted event but the last, which is rejected, then of X1 and X2
  for (int n = 1; n < EVENTS; n++) push_l1(slotted[n], n == EVENTS - 1 ? STROBE_REJECT : STROBE_ACCEPT);
  foreach (unslotted[n]) push_l1(unslotted[n], STROBE_ACCEPT);
  wait_strobes_sent(400);
  wait_cycles(20);

  // Y takes the slot of the rejected event and is rejected 60 cycles after its input closed
  late_event = numbered_event(next_evnum, STROBE_NONE);
  send_event(late_event, 1);
  wait_for_contribution(late_event, 5000);
  if (!late_event.contrib_seen) return;
  if (late_event.contrib[52])
    fail($sformatf("%s: no slot after the reject of %s", event_name(late_event), event_name(slotted[EVENTS-1])));
  wait_cycles(60);
  push_l1(late_event, STROBE_REJECT);
  wait_strobes_sent(100);

  // FREE returns the content of the first cycle of the access phase
  do begin
    apb_read(ADDR_FREE, free);
    seen_at = apb_cycle - APB_REGISTER_WAITS;
    freed = free[5:0] == 6'd1;
  end while (!freed && seen_at <= late_event.l1_cycle + bound);
  if (!freed) begin
    fail($sformatf("%s: FREE %08h in cycle %0d, %0d cycles after its L1 reject, expected one free slot",
                   event_name(late_event), free, seen_at, seen_at - late_event.l1_cycle));
    // How long the slot stays held while the sink still stalls
    while (!freed && seen_at <= late_event.l1_cycle + 600) begin
      wait_cycles(20);
      apb_read(ADDR_FREE, free);
      seen_at = apb_cycle - APB_REGISTER_WAITS;
      freed = free[5:0] == 6'd1;
    end
    $display("FREE %08h in cycle %0d, %0d cycles after the L1 reject, with the sink stalled", free, seen_at,
             seen_at - late_event.l1_cycle);
  end else
    $display("slot of %s free %0d cycles after its L1 reject", event_name(late_event),
             seen_at - late_event.l1_cycle);
  daq_budget = -1;
endtask

task automatic test_pt_saturation();
  /* verilator no_inline_task */
  knobs.events = plusarg_int("events", 60);
  knobs.saturate_pt = 1;
  knobs.tracks_max = 6;
  generated_config();
  traffic(knobs.events, 1);
  wait_cycles(1000);
  expect_some(saturated_positive > 0 && saturated_negative > 0, "q/pt saturated at both charges");
endtask

// Budgets below the latency of ordinary events, so that the late flag is set and clear.
task automatic test_late_budget();
  /* verilator no_inline_task */
  int budgets[4] = '{192, 10, 40, 80};
  int late = 0;
  int on_time = 0;
  knobs.events = plusarg_int("events", 30);
  knobs.max_segments = 16;
  generated_config();
  foreach (budgets[n]) begin
    apb_write(ADDR_CFG_ID, take_cfg_id());
    apb_write(ADDR_BUDGET, budgets[n]);
    apb_write(ADDR_COMMIT, 1);
    traffic(knobs.events, 1);
  end
  wait_cycles(1000);
  foreach (events[n])
    if (events[n].contrib_seen && !events[n].contrib[53]) begin
      if (events[n].contrib[49]) late++;
      else on_time++;
    end
  $display("late flag set on %0d processed events and clear on %0d", late, on_time);
  expect_some(late > 0 && on_time > 0, "processed events on both sides of the budget");
endtask

// COMMIT in the same cycle as every end-of-event marker of an event.
task automatic test_commit_at_marker();
  /* verilator no_inline_task */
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
    apb_write(ADDR_COMMIT, 1, target - 1 - APB_REGISTER_WAITS);
    wait_cycles(300);
  end
  expect_some(commit_on_marker > 0, "markers in the commit cycle");
endtask

// PRETRIGGER in the access cycle of every even commit and in the cycle after every odd one
task automatic test_commit_at_pretrigger();
  /* verilator no_inline_task */
  int rounds = plusarg_int("rounds", 10);
  tt_tb_event pinned[$];
  knobs.max_segments = 16;
  knobs.tracks_max = 3;
  knobs.merger_ready_percent = 80;
  knobs.daq_ready_percent = 70;
  knobs.l2_accept_percent = 60;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 60;
  generated_config();
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event ev;
    tt_tb_pin pin;
    int offset = round % 2;
    traffic(int'(urange(1, 3)), 1);
    write_random_changes();

    // Busy may rise after the wait, and the pinned event is sent all the same
    ev = new_event();
    generator.make_event(ev, commits[commits.size()-1].cfg, knobs);
    ev.force_pretrigger = 1;
    do @(negedge clk_i); while (busy || cycle < next_pretrigger_cycle);
    fork
      send_event(ev, 1);
      pinned_commit(offset);
    join
    pin = pins[pins.size()-1];
    pinned.push_back(ev);
    if (ev.pre_cycle != pin.cycle || pin.done != pin.cycle - offset)
      fail($sformatf("%s: pretrigger in cycle %0d, commit access in cycle %0d, offset %0d planned",
                     event_name(ev), ev.pre_cycle, pin.done, offset));
  end
  foreach (pinned[n]) wait_for_contribution(pinned[n], 20000);
  $display("pinned commits: %0d rounds, %0d pretriggers in the access cycle and %0d after it",
           rounds, pins_old_bank, pins_new_bank);
  expect_some(pins_old_bank == (rounds + 1) / 2,
              "a pretrigger in the access cycle of every even commit");
  expect_some(pins_new_bank == rounds / 2, "a pretrigger in the cycle after every odd commit");
endtask

task automatic test_reset_mid_traffic();
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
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

// DIRECTED PATTERNS
// Projection constants of zero make yproj equal to y and alpha equal to the deflection.
task automatic flat_config(int dy[$], int da[$]);
  tt_apb_write_t writes[$];
  generator.make_config(writes, take_cfg_id(), 32'hFFFF, 0);
  for (int i = 0; i < LAYERS; i++) begin
    generator.add(writes, ADDR_PROJ + 4 * i, 0);
    generator.add(writes, ADDR_WINDOW + 4 * i, {4'd0, 12'(da[i]), 4'd0, 12'(dy[i])});
  end
  configure(writes);
endtask

// Pad row 0 joins channel 0 with subchannel 0 only.
function automatic logic [31:0] flat_segment(int y, int alpha);
  return make_segment(int'(urange(20, 200)), 0, alpha, y);
endfunction

function automatic bit is_reference_layer(int layer);
  foreach (generator.lanes[l]) if (generator.lanes[l] == layer) return 1;
  return 0;
endfunction

task automatic send_pattern(tt_tb_event ev, ref logic [31:0] data[MAX_LINKS][$], input bit honour_busy);
  tt_tb_knobs steady = new();
  steady.word_gap_percent = 0;
  generator.plan_links(ev, data, steady);
  send_event(ev, honour_busy);
endtask

task automatic wait_for_contribution(tt_tb_event ev, int limit);
  for (int n = 0; n < limit && !ev.contrib_seen; n++) @(negedge clk_i);
  if (!ev.contrib_seen) fail($sformatf("%s: no contribution within %0d cycles", event_name(ev), limit));
endtask

// R2-2: a five-layer track without a segment on the lane-0 reference layer, and a noise segment there.
task automatic test_r2_lane_noise();
  /* verilator no_inline_task */
  int dy[$];
  int da[$];
  int rounds = plusarg_int("events", 8);
  int track_mask = 0;
  for (int i = 0; i < LAYERS; i++) begin
    dy.push_back(10);
    da.push_back(2047);
    if (i != generator.lanes[0]) track_mask |= 1 << i;
  end
  flat_config(dy, da);
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event ev = new_event();
    logic [31:0] data[MAX_LINKS][$];
    int base = int'(urange(0, 6000)) - 3000;
    int sign = round % 2 == 0 ? 1 : -1;
    bit found = 0;
    for (int i = 0; i < LAYERS; i++) begin
      int link = 2 * i + int'(urange(0, 1));
      if (i == generator.lanes[0]) data[link].push_back(flat_segment(base + 9 * sign, 0));
      else if (is_reference_layer(i)) data[link].push_back(flat_segment(base + 3 * sign, 0));
      else data[link].push_back(flat_segment(base - 3 * sign, 0));
    end
    send_pattern(ev, data, 1);
    wait_for_contribution(ev, 2000);
    if (!ev.contrib_seen) continue;
    foreach (ev.result.records[n]) if ((int'(ev.result.records[n][34:27]) & track_mask) == track_mask) found = 1;
    if (!found || ev.contrib[63:56] == 0)
      fail($sformatf("%s: the five-layer track was not reported (%0d tracks, model found it: %0d)",
                     event_name(ev), ev.contrib[63:56], found));
    wait_cycles(200);
  end
endtask

// R2-5: 64 separated clusters in one subchannel, each reported by every lane. The first three lanes
// move their reference segment to a window corner so that each finds its own candidate, later lanes
// stay in the middle.
task automatic test_r2_dense_lanes();
  /* verilator no_inline_task */
  int dy[$];
  int da[$];
  int per_link = SEGS_PER_LINK < 32 ? SEGS_PER_LINK : 32;
  int clusters = 2 * per_link;
  int lanes = generator.lanes.size();
  int rounds = plusarg_int("events", 2);
  int worst = 0;
  // Offsets in eighths of (DY, DA) = (10, 10), lanes 0, 1 and 2
  int lane_dy[3] = '{-8, 8, -8};
  int lane_da[3] = '{-8, 8, 8};
  for (int i = 0; i < LAYERS; i++) begin
    dy.push_back(10);
    da.push_back(10);
  end
  flat_config(dy, da);
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event ev = new_event();
    logic [31:0] data[MAX_LINKS][$];
    int base = -2000 + 7 * round;
    for (int c = 0; c < clusters; c++) begin
      int half = (c + round) % 2;
      for (int i = 0; i < LAYERS; i++) begin
        int y = base + 60 * c;
        int alpha = 0;
        foreach (generator.lanes[l])
          if (generator.lanes[l] == i && l < 3) begin
            y += lane_dy[l];
            alpha += lane_da[l];
          end
        data[2*i+half].push_back(flat_segment(y, alpha));
      end
    end
    for (int j = 0; j < LINKS; j++) data[j].shuffle();
    send_pattern(ev, data, 1);
    wait_for_contribution(ev, 5000);
    if (!ev.contrib_seen) continue;
    $display("R2-5 event %0d: %0d lanes, %0d candidates, %0d tracks, latency %0d cycles", ev.evnum,
             lanes, ev.result.candidates, ev.result.survivors, ev.latency);
    if (ev.latency > worst) worst = ev.latency;
    if (ev.result.candidates != lanes * clusters || ev.result.survivors != clusters)
      fail($sformatf("%s: the pattern gives %0d candidates and %0d tracks, meant %0d and %0d",
                     event_name(ev), ev.result.candidates, ev.result.survivors, lanes * clusters,
                     clusters));
    if (ev.latency > 192)
      fail($sformatf("%s: latency %0d cycles for %0d candidates in one channel, limit 192",
                     event_name(ev), ev.latency, ev.result.candidates));
    wait_cycles(600);
  end
  $display("R2-5 max latency %0d cycles at %0d layers, %0d segments per link", worst, LAYERS, per_link);
endtask

// DR-6: a non-reference layer puts its entries between two consecutive reference windows while two
// other layers hit every reference entry.
task automatic test_dr6_turn();
  /* verilator no_inline_task */
  int dy[$];
  int da[$];
  int others[$];
  int per_link = SEGS_PER_LINK < 32 ? SEGS_PER_LINK : 32;
  int entries = 2 * per_link;
  int tracks = 3;
  int walk = entries - tracks;
  int lanes = generator.lanes.size();
  int worst = 0;
  for (int i = 0; i < LAYERS; i++) if (!is_reference_layer(i)) others.push_back(i);
  // Reference layers never hit each other (DA 0, alphas 10 apart) and reach the hitting layers (DA 30).
  for (int i = 0; i < LAYERS; i++) begin
    dy.push_back(10);
    da.push_back(i == others[1] || i == others[2] ? 30 : 0);
  end
  flat_config(dy, da);
  for (int round = 0; round < 3; round++) begin
    tt_tb_event ev = new_event();
    logic [31:0] data[MAX_LINKS][$];
    int turn_at = round == 0 ? 0 : round == 1 ? walk / 2 : walk - 2;
    int gap = 2 * (entries - tracks) + 40;
    int position[$];
    int y = -1200;
    for (int k = 0; k < walk; k++) begin
      position.push_back(y);
      y += k == turn_at ? gap : 30;
    end
    for (int i = 0; i < LAYERS; i++) begin
      int count = 0;
      if (i == others[0]) begin
        for (int m = 0; m < walk; m++) begin
          data[2*i+count%2].push_back(flat_segment(position[turn_at] + 20 + 2 * m, 40));
          count++;
        end
      end else begin
        int alpha = 0;
        foreach (generator.lanes[l]) if (generator.lanes[l] == i) alpha = 10 * l - 5 * (lanes - 1);
        foreach (position[k]) begin
          data[2*i+count%2].push_back(flat_segment(position[k], alpha));
          count++;
        end
      end
      for (int t = 0; t < tracks; t++) begin
        data[2*i+count%2].push_back(flat_segment(y + 100 * (t + 1), 0));
        count++;
      end
    end
    for (int j = 0; j < LINKS; j++) data[j].shuffle();
    send_pattern(ev, data, 1);
    wait_for_contribution(ev, 5000);
    if (!ev.contrib_seen) continue;
    $display("DR-6 event %0d: turn after reference entry %0d, %0d entries per stream, %0d tracks, latency %0d cycles",
             ev.evnum, turn_at, entries, ev.result.survivors, ev.latency);
    if (ev.latency > worst) worst = ev.latency;
    if (ev.result.candidates != tracks * lanes)
      fail($sformatf("%s: the pattern gives %0d candidates, meant %0d", event_name(ev),
                     ev.result.candidates, tracks * lanes));
    if (ev.latency > 192)
      fail($sformatf("%s: latency %0d cycles at %0d segments per link, limit 192", event_name(ev),
                     ev.latency, per_link));
    wait_cycles(600);
  end
  $display("DR-6 maximum latency %0d cycles", worst);
endtask

// DR-7: a not-processed event keeps its bank while one of its links stays open across a commit.
// Even rounds pause the link past the new timeout and then send its marker, odd rounds let the old
// timeout close it while the next event's words arrive before the new timeout would expire.
task automatic test_dr7_unprocessed_commit();
  /* verilator no_inline_task */
  int j = test_link();
  tt_tb_knobs dense = new();
  tt_tb_knobs sparse = new();
  dense.max_segments = 24;
  dense.min_segments = 24;
  dense.tracks_max = 4;
  dense.word_gap_percent = 0;
  sparse.max_segments = 6;
  sparse.min_segments = 4;
  sparse.word_gap_percent = 0;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 3;
  generated_config();
  for (int round = 0; round < 4; round++) begin
    bit by_timer = round % 2 == 1;
    int old_timeout = by_timer ? 100 : 300;
    int new_timeout = by_timer ? 300 : 100;
    int old_id;
    int new_id;
    int before_pause;
    longint last;
    longint start;
    longint commit_cycle;
    logic [31:0] value;
    tt_tb_event a = new_event();
    tt_tb_event held = new_event();
    tt_tb_event later[$];

    set_timers(old_timeout, 4000);
    old_id = shadow.cfg_id();
    wait_cycles(50);

    // A is processed, the held event follows while the front end is busy
    generator.make_event(a, shadow, dense);
    generator.make_event(held, shadow, sparse);
    held.force_pretrigger = 1;
    held.l1_plan = STROBE_ACCEPT;
    held.l2_plan = STROBE_ACCEPT;
    held.plan[j].delete();
    before_pause = 4;
    for (int k = 0; k < 6; k++) begin
      tt_link_item_t it;
      it.data = generator.random_segment();
      it.parity = ~^it.data;
      it.gap = k == before_pause ? 200 : 0;
      it.event_index = held.index;
      if (by_timer && k >= before_pause) break;
      held.plan[j].push_back(it);
    end
    if (!by_timer) begin
      tt_link_item_t it;
      it.data = make_marker(held.plan[j].size());
      it.parity = ~^it.data;
      it.gap = 0;
      it.event_index = held.index;
      held.plan[j].push_back(it);
    end
    send_event(a, 1);
    send_event(held, 0);

    // Wait until only the paused link keeps the held event open
    start = cycle;
    forever begin
      bit others_closed = 1;
      @(negedge clk_i);
      for (int k = 0; k < LINKS; k++) if (k != j && !held.closed[k]) others_closed = 0;
      if (others_closed && held.words[j].size() >= before_pause) break;
      if (cycle - start > 2000) break;
    end
    last = cycle;
    wait_cycles(10);

    // Commit while the link is open
    new_id = take_cfg_id();
    apb_write(ADDR_CFG_ID, new_id);
    apb_write(ADDR_TIMEOUT, new_timeout);
    apb_write(ADDR_COMMIT, 1);
    commit_cycle = commits[commits.size()-1].done;
    if (commit_cycle - last >= 80) fail("the commit did not land within 80 cycles of the pause");
    if (held.closed[j]) fail($sformatf("%s: link %0d closed before the commit", event_name(held), j));

    fork
      begin
        longint issued;
        apb_read(ADDR_STATUS, value);
        if (value[15:8] != 8'(new_id) || !value[1])
          fail($sformatf("STATUS %08h after the commit, expected configuration %0d and the shadow locked",
                         value, new_id));
        apb_read(ADDR_TIMEOUT, value);
        if (value != 32'(old_timeout))
          fail($sformatf("TIMEOUT reads %0d while the old bank is held, expected the old value %0d",
                         value, old_timeout));
        // The banked write must wait until the held event has left
        issued = cycle;
        apb_write(ADDR_CFG_ID, take_cfg_id());
        $display("DR-7 round %0d: banked write waited %0d cycles, held event contribution %0d cycles after the commit",
                 round, apb_cycle - issued, held.contrib_cycle - commit_cycle);
        if (!held.contrib_seen || apb_cycle <= held.contrib_cycle || apb_cycle <= held.close_cycle[j])
          fail($sformatf("%s: banked write completed in cycle %0d, before the held event left (link %0d closed %0d, contribution %0d)",
                         event_name(held), apb_cycle, j, held.close_cycle[j], held.contrib_cycle));
        else if (apb_cycle > held.contrib_cycle + 32)
          fail($sformatf("%s: banked write completed %0d cycles after the held event left",
                         event_name(held), apb_cycle - held.contrib_cycle));
        apb_read(ADDR_TIMEOUT, value);
        if (value != 32'(new_timeout))
          fail($sformatf("TIMEOUT reads %0d after the copy, expected %0d", value, new_timeout));
      end
      for (int e = 0; e < 2; e++) begin
        tt_tb_event ev = new_event();
        generator.make_event(ev, shadow, sparse);
        // Lands between the two timeouts of the held event's link. With the short new timeout the
        // gap would let this event's own timer close the link first.
        if (by_timer && e == 0 && ev.plan[j].size() > 0) ev.plan[j][0].gap = 110;
        later.push_back(ev);
        send_event(ev, 1);
      end
    join

    wait_cycles(1500);
    if (!held.contrib_seen) continue;
    if (!held.contrib[53]) fail($sformatf("%s: processed although the front end was busy", event_name(held)));
    if (held.contrib[31:24] != 8'(old_id))
      fail($sformatf("%s: configuration %0d, expected its own %0d", event_name(held),
                     held.contrib[31:24], old_id));
    if (held.contrib[51] != by_timer || held.timer_close[j] != by_timer)
      fail($sformatf("%s: timeout flag %0d, link %0d closed by its timer %0d, expected %0d",
                     event_name(held), held.contrib[51], j, held.timer_close[j], by_timer));
    if (!held.daq_done) fail($sformatf("%s: no readout", event_name(held)));
    foreach (later[n])
      if (later[n].contrib_seen && later[n].contrib[31:24] != 8'(new_id))
        fail($sformatf("%s: pretriggered after the commit with configuration %0d, expected %0d",
                       event_name(later[n]), later[n].contrib[31:24], new_id));
  end
endtask

task automatic plan_word(tt_tb_event ev, int link, logic [31:0] data, bit bad_parity, int gap);
  tt_link_item_t it;
  it.data = data;
  it.parity = ~^data ^ bad_parity;
  it.gap = gap;
  it.event_index = ev.index;
  ev.plan[link].push_back(it);
endtask

// Disabled links of one half stay silent, babble past the event limit, send bad parity, miscount
// their marker or overrun SEGS_PER_LINK, while the other half carries clean tracks. Odd rounds
// send L2 after every disabled link has closed, even rounds before the timers expire.
task automatic test_disabled_link_errors();
  /* verilator no_inline_task */
  int timeout = 100;
  int limit = 400;
  int rounds = plusarg_int("events", 8);
  int reached[4] = '{0, 0, 0, 0};
  int tracks_found = 0;
  tt_tb_knobs clean = new();
  stray_words_expected = 1;
  generated_config();
  set_timers(timeout, limit);
  for (int round = 0; round < rounds; round++) begin
    int half = round % 2;
    int roles[4];  // timer, parity, framing, overrun
    logic [31:0] enable = (32'd1 << LINKS) - 1;
    logic [31:0] data[MAX_LINKS][$];
    tt_tb_event ev = new_event();
    int tracks = int'(urange(1, 3));

    // Disabled links, one per layer
    for (int r = 0; r < 4; r++) begin
      roles[r] = 2 * ((r + round) % LAYERS) + half;
      enable &= ~(32'd1 << roles[r]);
    end
    apb_write(ADDR_LINK_ENABLE, enable);
    apb_write(ADDR_CFG_ID, take_cfg_id());
    apb_write(ADDR_COMMIT, 1);

    // Tracks and noise on the enabled half
    for (int t = 0; t < tracks; t++) generator.add_track(shadow, data, int'(urange(4, LAYERS)), 0, 1 - half);
    for (int j = 0; j < LINKS; j++)
      if (enable[j])
        repeat (urange(0, 3)) data[j].insert(urange(0, data[j].size()), generator.random_segment());
    generator.plan_links(ev, data, clean);

    // Silent link closed by the inactivity timer, or a babbling one closed by the event limit
    ev.plan[roles[0]].delete();
    if (round % 4 >= 2)
      for (int k = 0; k < limit / 8 + 4; k++) plan_word(ev, roles[0], generator.random_segment(), 0, 8);

    // Bad parity on two words, the marker count is right
    ev.plan[roles[1]].delete();
    for (int k = 0; k < 6; k++) plan_word(ev, roles[1], generator.random_segment(), k == 1 || k == 4, 1);
    plan_word(ev, roles[1], make_marker(6), 0, 1);

    // Marker count one above or below the words sent
    ev.plan[roles[2]].delete();
    for (int k = 0; k < 5; k++) plan_word(ev, roles[2], generator.random_segment(), 0, 2);
    plan_word(ev, roles[2], make_marker(round % 4 < 2 ? 6 : 4), 0, 2);

    // More words than SEGS_PER_LINK, none of them accepted
    ev.plan[roles[3]].delete();
    for (int k = 0; k < SEGS_PER_LINK + 3; k++) plan_word(ev, roles[3], generator.random_segment(), 0, 0);
    plan_word(ev, roles[3], make_marker(SEGS_PER_LINK + 3), 0, 0);

    ev.l1_plan = STROBE_ACCEPT;
    ev.l2_plan = STROBE_ACCEPT;
    ev.l1_delay = 20;
    ev.l2_delay = half == 1 ? limit + 100 : 20;
    send_event(ev, 1);
    wait_cycles(limit + 1200);

    // The stimulus must give the close errors it was written for
    if (!ev.daq_done) begin
      fail($sformatf("%s: no readout", event_name(ev)));
      continue;
    end
    if (ev.result.link_errors[roles[0]] == 4'b1000) reached[0]++;
    if (ev.result.link_errors[roles[1]] == 4'b0010) reached[1]++;
    if (ev.result.link_errors[roles[2]] == 4'b0100) reached[2]++;
    if (ev.result.link_errors[roles[3]] == 4'b0000 && ev.words[roles[3]].size() == SEGS_PER_LINK + 4)
      reached[3]++;
    tracks_found += ev.result.survivors;
  end
  $display("disabled links: %0d rounds, %0d tracks on the enabled links", rounds, tracks_found);
  expect_some(tracks_found > 0, "tracks on the enabled links");
  expect_some(reached[0] == rounds, "timer close on a disabled link in every round");
  expect_some(reached[1] == rounds, "parity error on a disabled link in every round");
  expect_some(reached[2] == rounds, "framing error on a disabled link in every round");
  expect_some(reached[3] == rounds, "overrun of a disabled link in every round");
endtask

// Events with every link disabled. The budget sits around the latency of the first one, so the
// late flag is both set and clear. Every third event leaves its links silent, so that their
// timers close it after its contribution word.
task automatic test_no_links();
  /* verilator no_inline_task */
  int rounds = plusarg_int("events", 12);
  int first_latency = -1;
  int late = 0;
  int on_time = 0;
  knobs.max_segments = 6;
  generated_config(0);
  set_timers(60, 400);
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event ev = new_event();
    if (round > 0) begin
      int budget = first_latency + round % 5 - 2;
      apb_write(ADDR_CFG_ID, take_cfg_id());
      apb_write(ADDR_BUDGET, budget < 0 ? 0 : budget);
      apb_write(ADDR_COMMIT, 1);
    end
    generator.make_event(ev, shadow, knobs);
    if (round % 3 == 2) for (int j = 0; j < LINKS; j++) ev.plan[j].delete();
    ev.l1_plan = STROBE_ACCEPT;
    ev.l2_plan = STROBE_ACCEPT;
    send_event(ev, 1);
    wait_cycles(600);

    if (!ev.contrib_seen || !ev.daq_done) begin
      fail($sformatf("%s: no contribution word or readout", event_name(ev)));
      continue;
    end
    if (round == 0) first_latency = ev.latency;
    else if (ev.contrib[49]) late++;
    else on_time++;
  end
  $display("no links enabled: latency %0d cycles from the pretrigger, late flag set on %0d events and clear on %0d",
           first_latency, late, on_time);
  expect_some(late > 0 && on_time > 0, "events without links on both sides of the budget");
endtask

// TIMER EXPIRY
// Queues a word for an exact cycle, behind what the link already has queued
function automatic void queue_word_at(tt_tb_event owner, int link, logic [31:0] data, longint at);
  tt_link_item_t item;
  item.data = data;
  item.parity = ~^data;
  item.gap = 0;
  item.event_index = owner.index;
  item.pin = int'(at - owner.pre_cycle);
  if (link_queue[link].size() == 0) link_hold[link] = 0;
  link_queue[link].push_back(item);
endfunction

// Event A gets a word in the expiry cycle of its inactivity timer on the test link and in the
// expiry cycle of its event limit on the other half-chamber of the layer. B, pretriggered behind
// it, gets a word on each link in the cycle after A's close there, then its marker. Odd rounds
// send an earlier word of A first, so the timer runs from a word and not from the pretrigger.
task automatic test_timer_expiry_word();
  /* verilator no_inline_task */
  int timeout = 40;
  int limit = 200;
  int rounds = plusarg_int("events", 4);
  int j = test_link();
  int k = j ^ 1;
  knobs.max_segments = 4;
  knobs.pretrigger_gap_min = 3;
  knobs.pretrigger_gap_max = 3;
  generated_config();
  set_timers(timeout, limit);
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event a = new_event();
    tt_tb_event b = new_event();
    longint p;
    longint restart;
    logic [31:0] next_j = generator.random_segment();
    logic [31:0] next_k = generator.random_segment();
    int expected_words = round % 2 == 1 ? 2 : 1;
    generator.make_event(a, shadow, knobs);
    generator.make_event(b, shadow, knobs);
    a.plan[j].delete();
    a.plan[k].delete();
    b.plan[j].delete();
    b.plan[k].delete();
    a.l1_plan = STROBE_ACCEPT;
    a.l2_plan = STROBE_ACCEPT;
    b.l1_plan = STROBE_ACCEPT;
    b.l2_plan = STROBE_ACCEPT;
    if (open_events[j].size() != 0 || open_events[k].size() != 0)
      fail($sformatf("round %0d: links %0d and %0d are not idle before the pretrigger", round, j, k));
    send_event(a, 0);
    send_event(b, 0);
    p = a.pre_cycle;

    // Inactivity timer on link j
    restart = p + timeout;
    if (round % 2 == 1) begin
      queue_word_at(a, j, generator.random_segment(), p + 7);
      restart = p + 7 + timeout;
    end
    queue_word_at(a, j, generator.random_segment(), restart);
    queue_word_at(b, j, next_j, restart + timeout + 1);
    queue_word_at(b, j, make_marker(1), restart + timeout + 5);

    // Event limit on link k, with words often enough to keep the inactivity timer running
    for (int at = 20; at <= limit; at += 20) queue_word_at(a, k, generator.random_segment(), p + at);
    queue_word_at(b, k, next_k, p + limit + 1);
    queue_word_at(b, k, make_marker(1), p + limit + 5);
    wait_cycles(limit + 600);

    // Attribution at the ports
    if (a.words[j].size() != expected_words || !a.timer_close[j] || a.close_cycle[j] != restart + timeout)
      fail($sformatf("%s: link %0d has %0d words and closed in cycle %0d (timer %0d), expected %0d words and the timer in cycle %0d",
                     event_name(a), j, a.words[j].size(), a.close_cycle[j], a.timer_close[j], expected_words,
                     restart + timeout));
    if (a.words[k].size() != limit / 20 || !a.timer_close[k] || a.close_cycle[k] != p + limit)
      fail($sformatf("%s: link %0d has %0d words and closed in cycle %0d (timer %0d), expected %0d words and the limit in cycle %0d",
                     event_name(a), k, a.words[k].size(), a.close_cycle[k], a.timer_close[k], limit / 20, p + limit));
    if (b.words[j].size() != 2 || b.words[j][0] !== next_j || b.words[k].size() != 2 || b.words[k][0] !== next_k)
      fail($sformatf("%s: the words after the close of the previous event on links %0d and %0d are not its own",
                     event_name(b), j, k));

    // Flags at the outputs
    if (!a.contrib_seen || !b.contrib_seen || !a.daq_done || !b.daq_done) begin
      fail($sformatf("round %0d: events %0d and %0d without a contribution word or readout", round, a.evnum, b.evnum));
      continue;
    end
    if (!a.contrib[51]) fail($sformatf("%s: no timeout flag", event_name(a)));
    for (int n = 0; n < 2; n++) begin
      int link = n == 0 ? j : k;
      if (a.daq_trailer[3*link+:3] !== 3'b100)
        fail($sformatf("%s: trailer errors of link %0d are %03b, expected the timeout alone", event_name(a),
                       link, a.daq_trailer[3*link+:3]));
      if (b.daq_trailer[3*link+:3] !== 3'b000)
        fail($sformatf("%s: trailer errors of link %0d are %03b, expected none", event_name(b), link,
                       b.daq_trailer[3*link+:3]));
    end
  end
endtask

// APB ACCESS TIMING
// An event whose marker on the test link follows its last word after a pause, so it holds its bank
function automatic tt_tb_event paused_event(int pause);
  tt_tb_event ev = new_event();
  int j = test_link();
  generator.make_event(ev, commits[commits.size()-1].cfg, knobs);
  ev.plan[j][ev.plan[j].size()-1].gap = pause;
  return ev;
endfunction

function automatic tt_apb_item_t apb_item(bit write, int unsigned addr, logic [31:0] data = 0);
  tt_apb_item_t item;
  item.write = write;
  item.addr = addr;
  item.data = data;
  return item;
endfunction

task automatic check_status(bit locked, bit pending, int cfg_id);
  logic [31:0] value;
  logic [31:0] expected = '0;
  apb_read(ADDR_STATUS, value);
  expected[0] = 1'(lock_late.active_bank(cycle));
  expected[1] = locked;
  expected[2] = pending;
  expected[15:8] = 8'(cfg_id);
  if ((value & 32'hFFFF_FFF7) != expected)
    fail($sformatf("STATUS %08h, expected %08h apart from busy", value, expected));
  if (lock_early.active_bank(cycle) != lock_late.active_bank(cycle))
    fail("the bank models disagree on the active bank, the test waited too little");
endtask

task automatic check_unmapped(bit write, int unsigned addr);
  logic [31:0] value;
  bit slverr;
  apb_access(write, addr, $urandom, value, slverr);
  if (!slverr) fail($sformatf("no PSLVERR on the %s of %04h", write ? "write" : "read", addr));
endtask

task automatic expect_read(int unsigned addr, logic [31:0] expected);
  logic [31:0] value;
  apb_read(addr, value);
  if (value != expected) fail($sformatf("%04h reads %08h, expected %08h", addr, value, expected));
endtask

// A held write must complete after the event that held the shadow has left
task automatic expect_held_write(int unsigned addr, logic [31:0] data, tt_tb_event holder);
  longint issued = cycle;
  apb_write(addr, data);
  $display("write of %04h issued in cycle %0d completed in cycle %0d, event %0d left in cycle %0d",
           addr, issued, apb_cycle, holder.evnum, holder.contrib_cycle);
  if (!holder.contrib_seen || apb_cycle <= holder.contrib_cycle)
    fail($sformatf("%s: write of %04h completed in cycle %0d while the event held the shadow",
                   event_name(holder), addr, apb_cycle));
endtask

task automatic test_apb_wait_states();
  /* verilator no_inline_task */
  int unsigned beyond = LAYERS < MAX_LAYERS ? LAYERS : MAX_LAYERS - 1;
  int unsigned tilt = ADDR_TILT + 64 * 1 + 4 * 5;
  int unsigned fit = ADDR_FIT + 128 * 15 + 4 * FIT_C2;
  int unsigned fit_beyond = ADDR_FIT + 128 * 255 + 4 * 3;
  // Unmapped in the released map and in the map with the exchange registers
  int unsigned unmapped[$] = '{32'h0028, 32'h007C, 32'h0118, 32'h101C, 32'h110C, 32'h2000, 32'h3FFC,
                               ADDR_FIT + 4 * 18, ADDR_FIT + 128 * 3 + 4 * 31};
  int burst_start;
  tt_apb_item_t items[$];
  logic [31:0] rdata[$];
  bit slverr[$];
  longint done[$];
  logic [31:0] value;
  knobs.max_segments = 6;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 12;
  generated_config();
  wait_cycles(20);

  // Direct registers and counters
  for (int unsigned a = 0; a <= ADDR_VERSION; a += 4) apb_read(a, value);
  check_status(0, 0, commits[commits.size()-1].cfg.cfg_id());
  expect_read(ADDR_FREE, {17'd0, 7'(2 * EVENTS), 2'd0, 6'(EVENTS)});
  for (int n = 0; n < EVENT_COUNTERS; n++) expect_read(ADDR_EVENT_COUNTERS + 4 * n, 0);
  for (int n = 0; n < LINK_COUNTERS; n++) expect_read(ADDR_LINK_COUNTERS + 4 * n, 0);
  expect_read(ADDR_LINK_COUNTERS + 32 * (MAX_LINKS - 1), 0);
  apb_write(ADDR_THRESH, 32'hFFFF_FFFF);
  expect_read(ADDR_THRESH, 32'h0000_7F3F);
  apb_write(ADDR_THRESH, 32'h0000_0101);
  apb_write(ADDR_CNT_CLEAR, 1);
  apb_write(ADDR_ID, 0);
  apb_write(ADDR_VERSION, 0);
  check_identity();

  // Banked registers and table entries with the shadow free
  apb_write(ADDR_WINDOW + 4, {4'd0, 12'd20, 4'd0, 12'd40});
  expect_read(ADDR_WINDOW + 4, shadow.read(ADDR_WINDOW + 4));
  apb_write(ADDR_PROJ + 4 * beyond, 32'h0123_0456);
  expect_read(ADDR_PROJ + 4 * beyond, shadow.read(ADDR_PROJ + 4 * beyond));
  apb_write(ADDR_COND + 16 * 3 + 4, 32'h0000_1234);
  expect_read(ADDR_COND + 16 * 3 + 4, shadow.read(ADDR_COND + 16 * 3 + 4));
  apb_write(tilt, 32'hFFFF_FFF3);
  expect_read(tilt, shadow.read(tilt));
  apb_write(fit, 32'h0000_0321);
  expect_read(fit, shadow.read(fit));
  apb_write(fit_beyond, 32'h0000_0555);
  expect_read(fit_beyond, shadow.read(fit_beyond));

  // Unmapped addresses, below and inside the tables
  foreach (unmapped[n]) begin
    check_unmapped(0, unmapped[n]);
    check_unmapped(1, unmapped[n]);
  end

  // Back to back, with a banked write in the swap and copy cycles of a commit
  items.push_back(apb_item(0, ADDR_ID));
  items.push_back(apb_item(1, ADDR_THRESH, 32'h0000_0101));
  items.push_back(apb_item(0, ADDR_THRESH));
  items.push_back(apb_item(1, ADDR_WINDOW + 8, {4'd0, 12'd18, 4'd0, 12'd30}));
  items.push_back(apb_item(0, ADDR_WINDOW + 8));
  items.push_back(apb_item(0, tilt));
  items.push_back(apb_item(1, tilt, 32'h0000_0007));
  items.push_back(apb_item(0, tilt));
  items.push_back(apb_item(1, ADDR_FIT + 4 * 18, 32'h0000_0001));
  items.push_back(apb_item(0, 32'h2000));
  items.push_back(apb_item(0, ADDR_EVENT_COUNTERS));
  items.push_back(apb_item(1, ADDR_CFG_ID, take_cfg_id()));
  items.push_back(apb_item(1, ADDR_COMMIT, 1));
  items.push_back(apb_item(1, ADDR_WINDOW + 12, {4'd0, 12'd16, 4'd0, 12'd24}));
  items.push_back(apb_item(0, ADDR_WINDOW + 12));
  items.push_back(apb_item(0, ADDR_CFG_ID));
  items.push_back(apb_item(0, ADDR_VERSION));
  burst_start = apb_back_to_back;
  apb_burst(items, rdata, slverr, done);
  if (apb_back_to_back - burst_start != items.size() - 1)
    fail($sformatf("%0d of %0d transfers of the burst followed the previous one at once",
                   apb_back_to_back - burst_start, items.size() - 1));
  foreach (items[n]) begin
    bit error = access_kind(items[n].addr) == ACCESS_UNMAPPED;
    if (slverr[n] != error) fail($sformatf("burst transfer %0d to %04h: PSLVERR %0d", n, items[n].addr, slverr[n]));
  end
  if (rdata[4] != {4'd0, 12'd18, 4'd0, 12'd30} || rdata[7] != 32'h0000_0007 || rdata[14] != {4'd0, 12'd16, 4'd0, 12'd24})
    fail($sformatf("burst read back %08h %08h %08h", rdata[4], rdata[7], rdata[14]));
  wait_cycles(10);
  check_status(0, 0, shadow.cfg_id());

  // Writes held by an event in flight after a commit: banked register, table entry, unmapped table address
  for (int round = 0; round < 3; round++) begin
    int unsigned addr = round == 0 ? ADDR_WINDOW : round == 1 ? tilt : ADDR_FIT + 4 * 20;
    int old_id = commits[commits.size()-1].cfg.cfg_id();
    tt_tb_event holder = paused_event(150);
    int new_id = take_cfg_id();
    wait_cycles(LOCK_SLACK + 4);
    apb_write(ADDR_CFG_ID, new_id);
    send_event(holder, 1);
    wait_cycles(4);
    apb_write(ADDR_COMMIT, 1);
    check_status(1, 0, new_id);
    expect_read(ADDR_CFG_ID, old_id);
    apb_read(tilt, value);
    apb_read(ADDR_WINDOW + 4, value);
    if (round < 2) expect_held_write(addr, 32'h0000_0C1A + round, holder);
    else begin
      check_unmapped(1, addr);
      if (!holder.contrib_seen || apb_cycle <= holder.contrib_cycle)
        fail($sformatf("%s: unmapped table write completed while the event held the shadow",
                       event_name(holder)));
    end
    expect_read(ADDR_CFG_ID, new_id);
  end

  // A second commit while the first one's old bank is held, then a banked write. The write waits
  // for the first event, the copy, the pending swap, the second event and its copy.
  begin
    tt_tb_event first = paused_event(200);
    tt_tb_event second = paused_event(240);
    int first_id = take_cfg_id();
    wait_cycles(LOCK_SLACK + 4);
    apb_write(ADDR_CFG_ID, first_id);
    send_event(first, 1);
    wait_cycles(4);
    apb_write(ADDR_COMMIT, 1);
    send_event(second, 0);
    wait_cycles(4);
    apb_write(ADDR_COMMIT, 1);
    check_status(1, 1, first_id);
    expect_held_write(ADDR_BUDGET, 150, second);
    if (!first.contrib_seen) fail($sformatf("%s: no contribution before the held write", event_name(first)));
    expect_read(ADDR_BUDGET, 150);
    wait_cycles(LOCK_SLACK + 4);
    check_status(0, 0, first_id);
  end

  // Read back against the model, then events
  items.delete();
  items.push_back(apb_item(0, ADDR_WINDOW));
  items.push_back(apb_item(0, ADDR_WINDOW + 4));
  items.push_back(apb_item(0, ADDR_PROJ + 4 * beyond));
  items.push_back(apb_item(0, ADDR_COND + 16 * 3 + 4));
  items.push_back(apb_item(0, tilt));
  items.push_back(apb_item(0, fit));
  items.push_back(apb_item(0, fit_beyond));
  items.push_back(apb_item(0, ADDR_BUDGET));
  apb_burst(items, rdata, slverr, done);
  foreach (items[n])
    if (rdata[n] != shadow.read(items[n].addr))
      fail($sformatf("%04h reads %08h, model %08h", items[n].addr, rdata[n], shadow.read(items[n].addr)));
  traffic(6, 1);
  wait_cycles(1500);
  expect_read(ADDR_FREE, {17'd0, 7'(2 * EVENTS), 2'd0, 6'(EVENTS)});

  $display("APB: %0d transfers, %0d back to back, %0d writes held by the shadow", apb_transfers,
           apb_back_to_back, apb_held_writes);
  for (int k = 0; k < 4; k++)
    for (int w = 0; w < 2; w++)
      expect_some(apb_classes[k][w] > 0, $sformatf("%s of %s", w != 0 ? "write" : "read",
                  k == 0 ? "a direct register" : k == 1 ? "a banked register" : k == 2 ? "a table entry" :
                  "an unmapped address"));
  expect_some(apb_held_writes >= 5, "five writes held by the shadow");
endtask

// Reset falls in the next negedge and rises after a few cycles. Returns the first cycle after reset.
task automatic pulse_reset(output longint first);
  @(negedge clk_i);
  rst_ni = 0;
  wait_cycles(int'(urange(2, 6)));
  rst_ni = 1;
  first = cycle + 2;
endtask

task automatic test_apb_after_reset();
  /* verilator no_inline_task */
  logic [31:0] value;
  longint first;
  tt_apb_item_t items[$];
  logic [31:0] rdata[$];
  bit slverr[$];
  longint done[$];
  knobs.max_segments = 8;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 20;
  stray_words_expected = 1;

  // A banked write held by the shadow when reset falls
  generated_config();
  begin
    tt_tb_event holder = paused_event(200);
    send_event(holder, 1);
    traffic(2, 0);
    apb_write(ADDR_CFG_ID, take_cfg_id());
    apb_write(ADDR_COMMIT, 1);
    fork
      apb_write(ADDR_TIMEOUT, 300);
      begin
        wait_cycles(20);
        if (!(psel && penable) || holder.contrib_seen)
          fail("the banked write was not held when reset fell");
        pulse_reset(first);
      end
    join
    if (apb_cycle != first + 1 + access_waits(ADDR_TIMEOUT))
      fail($sformatf("write held across reset completed in cycle %0d, first cycle after reset %0d",
                     apb_cycle, first));
    expect_read(ADDR_TIMEOUT, 300);
    expect_read(ADDR_CFG_ID, 0);
    check_status(0, 0, 0);
  end

  // A table read in its access phase when reset falls
  generated_config();
  send_event(paused_event(200), 1);
  traffic(2, 0);
  fork
    apb_read(ADDR_TILT + 4, value);
    begin
      do @(negedge clk_i); while (!(psel && penable));
      pulse_reset(first);
    end
  join
  if (apb_cycle != first + 1 + access_waits(ADDR_TILT))
    fail($sformatf("table read across reset completed in cycle %0d, first cycle after reset %0d",
                   apb_cycle, first));
  if (value != 0) fail($sformatf("table entry reads %08h after reset", value));

  // Transfers from the first cycle after reset, back to back
  generated_config();
  send_event(paused_event(200), 1);
  traffic(2, 0);
  wait_cycles(10);
  pulse_reset(first);
  items.push_back(apb_item(0, ADDR_BUDGET));
  items.push_back(apb_item(1, ADDR_WINDOW, {4'd0, 12'd9, 4'd0, 12'd33}));
  items.push_back(apb_item(0, ADDR_WINDOW));
  items.push_back(apb_item(1, ADDR_TILT + 8, 32'h0000_FFF0));
  items.push_back(apb_item(0, ADDR_TILT + 8));
  items.push_back(apb_item(0, ADDR_STATUS));
  items.push_back(apb_item(0, ADDR_ID));
  apb_burst(items, rdata, slverr, done, first);
  if (done[0] != first + 1 + access_waits(ADDR_BUDGET))
    fail($sformatf("first transfer after reset completed in cycle %0d, setup planned in cycle %0d",
                   done[0], first));
  if (rdata[0] != 192 || rdata[2] != {4'd0, 12'd9, 4'd0, 12'd33} || rdata[4] != 32'h0000_FFF0 ||
      rdata[5][2:0] != 3'b000 || rdata[5][15:8] != 0 || rdata[6] != ID_VALUE)
    fail($sformatf("reads after reset: BUDGET %08h WINDOW %08h TILT %08h STATUS %08h ID %08h",
                   rdata[0], rdata[2], rdata[4], rdata[5], rdata[6]));

  // Events against the model
  generated_config();
  traffic(5, 1);
  expect_some(apb_after_reset >= 2, "two transfers under way across reset");
endtask

// SCHEDULED COMMIT HELPERS
function automatic int status_model(int index, tt_shadow_lock lock, longint at);
  case (index)
    0: return lock.active_bank(at);
    2: return lock.pending(at, 0);
    STATUS_SCHEDULED: return lock.pending(at, 1);
    default: return lock.status_late(at);
  endcase
endfunction

// STATUS bits 0, 2, 4 and 5 against the lock bounds, where both agree on the first cycle of the
// access phase and on the cycles either side of it
function automatic void check_status_model(logic [31:0] value, longint first, string where);
  int bits[4] = '{0, 2, STATUS_SCHEDULED, STATUS_LATE};
  update_lock_releases();
  foreach (bits[n]) begin
    int expected = status_model(bits[n], lock_early, first);
    bit open = expected > 1;
    for (longint at = first - 1; at <= first + 1; at++)
      if (status_model(bits[n], lock_early, at) != expected || status_model(bits[n], lock_late, at) != expected)
        open = 1;
    if (!open && value[bits[n]] != expected[0])
      fail($sformatf("%s: STATUS %08h, bit %0d expected %0d", where, value, bits[n], expected));
  end
endfunction

task automatic expect_schedule(bit pending, bit late, string where);
  logic [31:0] value;
  apb_read(ADDR_STATUS, value);
  if (value[STATUS_SCHEDULED] != pending || value[STATUS_LATE] != late)
    fail($sformatf("%s: STATUS %08h, expected scheduled commit pending %0d and late commit %0d",
                   where, value, pending, late));
  check_status_model(value, apb_cycle - APB_REGISTER_WAITS, where);
endtask

// A pretrigger next to the read may or may not be in the value
task automatic expect_last_evnum(string where);
  logic [31:0] value;
  longint first;
  bit ok = 0;
  apb_read(ADDR_LAST_EVNUM, value);
  first = apb_cycle - APB_REGISTER_WAITS;
  for (longint at = first - 1; at <= first + 2; at++) if (value == lock_late.last_evnum(at)) ok = 1;
  if (!ok)
    fail($sformatf("%s: LAST_EVNUM %08h, expected %08h", where, value, lock_late.last_evnum(first)));
endtask

// Waits until every event has left and every link has closed it, and the shadow is free
task automatic wait_settled();
  forever begin
    bit open = 0;
    foreach (events[n])
      if (events[n].pretriggered && !events[n].discarded) begin
        if (!events[n].contrib_seen) open = 1;
        for (int j = 0; j < LINKS; j++) if (!events[n].closed[j]) open = 1;
      end
    if (!open) break;
    wait_cycles(10);
  end
  wait_cycles(LOCK_SLACK + 8);
endtask

function automatic tt_tb_event planned_event();
  tt_tb_event ev = new_event();
  generator.make_event(ev, commits[commits.size()-1].cfg, knobs);
  return ev;
endfunction

// Checks the configuration ID and xchg_error of an event once its contribution word has left
task automatic expect_event(tt_tb_event ev, int cfg_id, bit flagged, string where);
  wait_for_contribution(ev, 20000);
  if (!ev.contrib_seen) return;
  if (int'(ev.contrib[31:24]) != cfg_id)
    fail($sformatf("%s: %s took configuration %0d, expected %0d", where, event_name(ev),
                   ev.contrib[31:24], cfg_id));
  if (ev.contrib[CONTRIB_XCHG_ERROR] != (flagged && !ev.contrib[53]))
    fail($sformatf("%s: %s has xchg_error %0d, processed %0d", where, event_name(ev),
                   ev.contrib[CONTRIB_XCHG_ERROR], !ev.contrib[53]));
endtask

// A banked write and a table write while a scheduled commit is pending are refused at once
task automatic expect_refused_writes(string where);
  int unsigned targets[3] = '{ADDR_XCHG_DEADLINE, ADDR_WINDOW + 4, ADDR_TILT + 64 + 8};
  foreach (targets[n]) begin
    logic [31:0] value;
    bit slverr;
    logic [31:0] kept = shadow.read(targets[n]);
    apb_access(1, targets[n], ~kept, value, slverr);
    if (!slverr) fail($sformatf("%s: write of %04h completed without PSLVERR", where, targets[n]));
    expect_read(targets[n], kept);
  end
endtask

// Every new banked address, beyond the build included
function automatic void exchange_addresses(ref int unsigned list[$]);
  list.delete();
  list.push_back(ADDR_XCHG_ENABLE);
  list.push_back(ADDR_XCHG_DEADLINE);
  for (int i = 0; i < MAX_LAYERS; i++) list.push_back(ADDR_EDGE + 4 * i);
  for (int side = 0; side < 2; side++)
    for (int i = 0; i < MAX_LAYERS; i++) begin
      list.push_back(ADDR_XFORM_OFS + 64 * side + 8 * i);
      list.push_back(ADDR_XFORM_MUL + 64 * side + 8 * i);
    end
endfunction

task automatic expect_exchange_resets(string where);
  tt_config fresh = new(LAYERS);
  int unsigned list[$];
  exchange_addresses(list);
  expect_read(ADDR_COMMIT_AT, 0);
  expect_read(ADDR_LAST_EVNUM, 0);
  expect_schedule(0, 0, where);
  for (int n = 12; n < EXCHANGE_EVENT_COUNTERS; n++) expect_read(ADDR_EVENT_COUNTERS + 4 * n, 0);
  for (int side = 0; side < 2; side++)
    for (int n = 0; n < XCHG_SIDE_COUNTERS; n++) expect_read(ADDR_XCHG_COUNTERS + 64 * side + 4 * n, 0);
  foreach (list[n]) expect_read(list[n], fresh.read(list[n]));
  expect_read(ADDR_XCHG_DEADLINE, 1024);
  expect_read(ADDR_EDGE, 32'h1000_3000);
  expect_read(ADDR_EDGE + 4 * (LAYERS - 1), 32'h1000_3000);
endtask

// NEW REGISTERS
task automatic test_xchg_registers();
  /* verilator no_inline_task */
  int unsigned list[$];
  int unsigned beyond = LAYERS < MAX_LAYERS ? LAYERS : MAX_LAYERS - 1;
  int unsigned unmapped[$] = '{32'h0028, 32'h007C, 32'h033C, 32'h037C, 32'h0380, 32'h101C, 32'h1280};
  longint first;
  knobs.max_segments = 6;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 12;
  exchange_addresses(list);

  // Reset values before the first pretrigger
  expect_exchange_resets("after reset");
  foreach (unmapped[n]) begin
    check_unmapped(0, unmapped[n]);
    check_unmapped(1, unmapped[n]);
  end

  // Field masks, then random values
  foreach (list[n]) begin
    apb_write(list[n], 32'hFFFF_FFFF);
    expect_read(list[n], shadow.read(list[n]));
  end
  expect_read(ADDR_XCHG_ENABLE, 32'h0000_000F);
  expect_read(ADDR_XCHG_DEADLINE, 32'h0000_FFFF);
  expect_read(ADDR_EDGE, 32'h3FFF_3FFF);
  expect_read(ADDR_XFORM_OFS + 64 + 8 * (LAYERS - 1), 32'h00FF_3FFF);
  expect_read(ADDR_XFORM_MUL + 8, 32'h000F_FFFF);
  if (LAYERS < MAX_LAYERS) begin
    expect_read(ADDR_EDGE + 4 * beyond, 0);
    expect_read(ADDR_XFORM_OFS + 8 * beyond, 0);
    expect_read(ADDR_XFORM_MUL + 64 + 8 * beyond, 0);
  end
  foreach (list[n]) begin
    apb_write(list[n], $urandom);
    expect_read(list[n], shadow.read(list[n]));
  end
  // No neighbour answers in this test, so the exchange stays off for its traffic. An enabled input
  // would hold every processed event until its receiver timeout, up to 65,535 cycles and D_MAX.
  apb_write(ADDR_XCHG_ENABLE, 0);
  expect_read(ADDR_XCHG_ENABLE, 0);

  // COMMIT_AT holds 24 bits. With no pretrigger sampled since reset the write is not late.
  apb_write(ADDR_CFG_ID, take_cfg_id());
  apb_write(ADDR_COMMIT_AT, 32'hFFFF_FFFF);
  expect_read(ADDR_COMMIT_AT, 32'h00FF_FFFF);
  expect_schedule(1, 0, "COMMIT_AT before the first pretrigger");
  expect_refused_writes("COMMIT_AT before the first pretrigger");
  apb_write(ADDR_COMMIT, 1);
  wait_cycles(LOCK_SLACK + 4);
  expect_schedule(0, 0, "COMMIT after COMMIT_AT");
  expect_read(ADDR_CFG_ID, shadow.cfg_id());

  // Events on the committed values, then the new registers held in the old bank by an event
  traffic(4, 1);
  wait_settled();
  expect_last_evnum("after four events");
  begin
    tt_tb_event holder = paused_event(200);
    logic [31:0] old_deadline = shadow.read(ADDR_XCHG_DEADLINE);
    logic [31:0] old_edge = shadow.read(ADDR_EDGE + 4);
    apb_write(ADDR_CFG_ID, take_cfg_id());
    apb_write(ADDR_XCHG_DEADLINE, 321);
    apb_write(ADDR_EDGE + 4, 32'h0ABC_3123);
    send_event(holder, 1);
    wait_cycles(4);
    apb_write(ADDR_COMMIT, 1);
    check_status(1, 0, shadow.cfg_id());
    expect_read(ADDR_XCHG_DEADLINE, old_deadline);
    expect_read(ADDR_EDGE + 4, old_edge);
    expect_held_write(ADDR_XFORM_MUL + 64, 32'h0003_8001, holder);
    expect_read(ADDR_XCHG_DEADLINE, 321);
    expect_read(ADDR_EDGE + 4, 32'h0ABC_3123);
    expect_read(ADDR_XFORM_MUL + 64, 32'h0003_8001);
  end
  wait_settled();
  expect_last_evnum("after the held event");

  // Reset with a scheduled commit pending takes every new register to its reset value
  apb_write(ADDR_COMMIT_AT, next_evnum + 40);
  expect_schedule(1, 0, "COMMIT_AT before reset");
  pulse_reset(first);
  wait_cycles(3);
  expect_exchange_resets("after a reset in operation");
  generated_config();
  traffic(4, 1);
  wait_settled();
  expect_last_evnum("after reset and four events");
endtask

// ON TIME
// The shadow is free at the first pretrigger at or after the number, so that event takes the new
// bank. Odd rounds name a number between two events.
task automatic test_commit_at_on_time();
  /* verilator no_inline_task */
  int rounds = plusarg_int("rounds", 6);
  knobs.max_segments = 10;
  knobs.tracks_max = 3;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 40;
  generated_config();
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event planned[$];
    int old_id = commits[commits.size()-1].cfg.cfg_id();
    int first_new = int'(urange(1, 3));
    int unsigned target;
    traffic(int'(urange(1, 3)), 1);
    wait_settled();
    write_random_changes();
    for (int n = 0; n < 5; n++) planned.push_back(planned_event());
    target = round % 2 == 0 ? planned[first_new].evnum : (planned[first_new-1].evnum + 1) & 32'hFF_FFFF;
    // Bits above the number are ignored
    apb_write(ADDR_COMMIT_AT, target | (round % 3 == 0 ? 32'hA500_0000 : 0));
    expect_read(ADDR_COMMIT_AT, target);
    expect_schedule(1, 0, "on-time COMMIT_AT");
    expect_refused_writes("on-time COMMIT_AT");
    foreach (planned[n]) send_event(planned[n], 1);
    foreach (planned[n])
      expect_event(planned[n], n < first_new ? old_id : shadow.cfg_id(), 0, "on-time COMMIT_AT");
    expect_schedule(0, 0, "after an on-time swap");
  end
  expect_some(apb_refused_writes >= 3 * rounds, "banked writes refused while pending");
endtask

// LATE WRITE
// The number has been sampled when COMMIT_AT is written. Even rounds hold a processed event at or
// after the number, odd rounds a processed event before it and a not-processed one at it.
task automatic test_commit_at_late_write();
  /* verilator no_inline_task */
  int rounds = plusarg_int("rounds", 6);
  int flagged_events = 0;
  knobs.max_segments = 8;
  knobs.min_segments = 2;
  generated_config();
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event held = paused_event(150);
    tt_tb_event second;
    tt_tb_event next;
    int old_id = commits[commits.size()-1].cfg.cfg_id();
    int unsigned target;
    wait_settled();
    write_random_changes();
    send_event(held, 1);
    if (round % 2 == 0) target = (held.evnum - urange(0, 3)) & 32'hFF_FFFF;
    else begin
      second = planned_event();
      second.force_pretrigger = 1;
      send_event(second, 0);
      target = (held.evnum + 1) & 32'hFF_FFFF;
    end
    wait_cycles(6);
    apb_write(ADDR_COMMIT_AT, target);
    expect_schedule(1, 1, "late COMMIT_AT write");
    expect_last_evnum("late COMMIT_AT write");
    next = planned_event();
    send_event(next, 1);
    expect_event(held, old_id, round % 2 == 0, "late COMMIT_AT write, held event");
    if (round % 2 == 1) expect_event(second, old_id, 1, "late COMMIT_AT write, second event");
    expect_event(next, shadow.cfg_id(), 0, "event after a late COMMIT_AT write");
    expect_schedule(0, 1, "after a late swap");
    if (held.contrib_seen && held.contrib[CONTRIB_XCHG_ERROR]) flagged_events++;
  end

  // The next commit write clears the late flag
  wait_settled();
  write_random_changes();
  apb_write(ADDR_COMMIT, 1);
  expect_schedule(0, 0, "COMMIT after a late commit");
  expect_some(flagged_events > 0, "a processed event flagged by a late write");
endtask

// LOCKED AT THE PRETRIGGER
// The first scheduled commit lands on time while an event of the old bank keeps a disabled link
// open, so the shadow is locked when the number of the second comes up. The events from that
// pretrigger to the swap take the old bank with xchg_error. No setting can change between the two,
// because the shadow does not take writes while it is locked, so the flag tells the banks apart.
task automatic test_commit_at_locked();
  /* verilator no_inline_task */
  int j = test_link();
  int rounds = plusarg_int("rounds", 3);
  int flagged_events = 0;
  knobs.max_segments = 8;
  knobs.min_segments = 2;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 20;
  generated_config(((32'd1 << LINKS) - 1) & ~(32'd1 << j));
  set_timers(1000, 4000);
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event holder;
    tt_tb_event lander;
    tt_tb_event late[$];
    tt_tb_event later;
    int new_id;
    wait_settled();
    new_id = take_cfg_id();
    apb_write(ADDR_CFG_ID, new_id);
    holder = paused_event(600);
    lander = planned_event();
    apb_write(ADDR_COMMIT_AT, lander.evnum);
    send_event(holder, 1);
    send_event(lander, 1);
    wait_cycles(8);
    expect_schedule(0, 0, "first scheduled commit");
    apb_write(ADDR_COMMIT_AT, next_evnum);
    expect_schedule(1, 0, "second COMMIT_AT with the shadow locked");
    for (int n = 0; n < 3; n++) begin
      late.push_back(planned_event());
      send_event(late[n], 1);
    end
    if (holder.closed[j]) fail("the held link closed before the late events were sent");
    wait_settled();
    expect_schedule(0, 1, "after the late swap");
    later = planned_event();
    send_event(later, 1);
    expect_event(lander, new_id, 0, "lander of the first scheduled commit");
    foreach (late[n]) begin
      expect_event(late[n], new_id, 1, "event between the locked pretrigger and the swap");
      if (late[n].contrib[CONTRIB_XCHG_ERROR]) flagged_events++;
    end
    expect_event(later, new_id, 0, "event after the late swap");
  end
  expect_some(flagged_events >= rounds, "processed events in the late window");
endtask

// PRETRIGGER IN THE ACCESS CYCLE
// It is not compared. In even rounds its number is the one written, so the write is late and it
// carries xchg_error, in odd rounds it is one below and the next event lands on time.
task automatic test_commit_at_access_cycle();
  /* verilator no_inline_task */
  int rounds = plusarg_int("rounds", 6);
  knobs.max_segments = 10;
  knobs.tracks_max = 3;
  generated_config();
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event pinned;
    tt_tb_event next;
    int old_id = commits[commits.size()-1].cfg.cfg_id();
    bit late = round % 2 == 0;
    longint setup;
    traffic(int'(urange(1, 2)), 1);
    wait_settled();
    write_random_changes();
    pinned = planned_event();
    pinned.force_pretrigger = 1;
    next = planned_event();
    do @(negedge clk_i); while (busy || cycle < next_pretrigger_cycle);
    setup = cycle + 2;
    pinned_pretrigger_cycle = setup + 1 + APB_REGISTER_WAITS;
    fork
      send_event(pinned, 1);
      apb_write(ADDR_COMMIT_AT, late ? pinned.evnum : (pinned.evnum + 1) & 32'hFF_FFFF, setup);
    join
    if (pinned.pre_cycle != apb_cycle)
      fail($sformatf("%s: pretrigger in cycle %0d, COMMIT_AT access in cycle %0d", event_name(pinned),
                     pinned.pre_cycle, apb_cycle));
    expect_schedule(1, late, "pretrigger in the access cycle of COMMIT_AT");
    send_event(next, 1);
    expect_event(pinned, old_id, late, "pretrigger in the access cycle");
    expect_event(next, shadow.cfg_id(), 0, "event after the access cycle");
    expect_schedule(0, late, "after the swap");
  end
endtask

// WHERE COMMIT AND COMMIT_AT MEET
task automatic test_commit_at_interplay();
  /* verilator no_inline_task */
  int j = test_link();
  logic [31:0] value;
  knobs.max_segments = 8;
  knobs.min_segments = 2;
  generated_config();
  for (int round = 0; round < 2; round++) begin
    tt_tb_event planned[$];
    int old_id;
    int bank;
    longint setup;

    // COMMIT while a scheduled commit is pending cancels it and swaps at once
    wait_settled();
    write_random_changes();
    for (int n = 0; n < 4; n++) planned.push_back(planned_event());
    apb_write(ADDR_COMMIT_AT, planned[2].evnum);
    expect_schedule(1, 0, "COMMIT_AT before a COMMIT");
    apb_write(ADDR_COMMIT, 1);
    wait_cycles(4);
    expect_schedule(0, 0, "COMMIT cancelling COMMIT_AT");
    apb_read(ADDR_STATUS, value);
    bank = value[0];
    foreach (planned[n]) send_event(planned[n], 1);
    foreach (planned[n]) expect_event(planned[n], shadow.cfg_id(), 0, "after the cancelling COMMIT");
    wait_settled();
    expect_schedule(0, 0, "number of the cancelled COMMIT_AT passed");
    apb_read(ADDR_STATUS, value);
    if (value[0] != bank) fail("the cancelled scheduled commit swapped the banks at its number");
    planned.delete();

    // COMMIT in the cycle the scheduled commit lands swaps again after the copy
    write_random_changes();
    old_id = commits[commits.size()-1].cfg.cfg_id();
    planned.push_back(planned_event());
    planned[0].force_pretrigger = 1;
    planned.push_back(planned_event());
    apb_write(ADDR_COMMIT_AT, planned[0].evnum);
    apb_read(ADDR_STATUS, value);
    bank = value[0];
    do @(negedge clk_i); while (busy || cycle < next_pretrigger_cycle);
    setup = cycle + 2;
    pinned_pretrigger_cycle = setup + 1 + APB_REGISTER_WAITS;
    fork
      send_event(planned[0], 1);
      apb_write(ADDR_COMMIT, 1, setup);
    join
    if (planned[0].pre_cycle != apb_cycle)
      fail($sformatf("%s: pretrigger in cycle %0d, COMMIT access in cycle %0d", event_name(planned[0]),
                     planned[0].pre_cycle, apb_cycle));
    send_event(planned[1], 1);
    expect_event(planned[0], shadow.cfg_id(), 0, "scheduled commit landing with a COMMIT");
    expect_event(planned[1], shadow.cfg_id(), 0, "after the second swap");
    if (shadow.cfg_id() == old_id) fail("the landing round did not change the configuration");
    wait_settled();
    expect_schedule(0, 0, "after the second swap");
    apb_read(ADDR_STATUS, value);
    if (value[0] != bank) fail("the COMMIT in the landing cycle did not swap a second time");
    planned.delete();

    // COMMIT_AT while a scheduled commit is pending replaces the number
    write_random_changes();
    old_id = commits[commits.size()-1].cfg.cfg_id();
    for (int n = 0; n < 4; n++) planned.push_back(planned_event());
    apb_write(ADDR_COMMIT_AT, round == 0 ? planned[1].evnum : planned[3].evnum);
    apb_write(ADDR_COMMIT_AT, planned[2].evnum);
    expect_read(ADDR_COMMIT_AT, planned[2].evnum);
    expect_schedule(1, 0, "second COMMIT_AT");
    foreach (planned[n]) send_event(planned[n], 1);
    foreach (planned[n])
      expect_event(planned[n], n < 2 ? old_id : shadow.cfg_id(), 0, "replaced COMMIT_AT number");
    planned.delete();

    // COMMIT_AT with an immediate commit pending cancels the commit. The second COMMIT waits for
    // the held event, which keeps the old bank locked after the first.
    wait_settled();
    begin
      tt_tb_event holder = paused_event(200);
      apb_write(ADDR_CFG_ID, take_cfg_id());
      send_event(holder, 1);
      wait_cycles(4);
      apb_write(ADDR_COMMIT, 1);
      apb_write(ADDR_COMMIT, 1);
      check_status(1, 1, shadow.cfg_id());
      apb_read(ADDR_STATUS, value);
      bank = value[0];
      for (int n = 0; n < 3; n++) planned.push_back(new_event());
      apb_write(ADDR_COMMIT_AT, planned[1].evnum);
      expect_schedule(1, 0, "COMMIT_AT with a commit pending");
      apb_read(ADDR_STATUS, value);
      if (value[2]) fail($sformatf("STATUS %08h: the pending commit survived COMMIT_AT", value));
      wait_settled();
      apb_read(ADDR_STATUS, value);
      if (value[0] != bank) fail("the cancelled commit swapped the banks after the held event");
      foreach (planned[n]) begin
        generator.make_event(planned[n], commits[commits.size()-1].cfg, knobs);
        send_event(planned[n], 1);
      end
      foreach (planned[n]) expect_event(planned[n], shadow.cfg_id(), 0, "COMMIT_AT after a pending commit");
      wait_settled();
      expect_schedule(0, 0, "after the scheduled swap");
      apb_read(ADDR_STATUS, value);
      if (value[0] == bank) fail("the scheduled commit that replaced a pending commit did not swap");
    end
    planned.delete();
  end
endtask

`ifndef TB_NO_LANE_TESTS
// The exchange lane tests run at the default build only. The other builds leave them out, because
// every test task is inlined into the testbench's initial process, and that one C++ file then
// needs several GB to compile in each build.
// SEGMENT EXCHANGE
// Both transforms move a neighbour's band next to this sector's own, with the slope and offset
// drawn per layer. With saturate set, the odd layers push y' and defl' past their ranges.
task automatic xchg_config(int unsigned enable, int deadline, int timeout = 256, int limit = 4096,
                           bit saturate = 0);
  tt_apb_write_t writes[$];
  int lo = -4096 + XCHG_BAND;
  int hi = 4096 - XCHG_BAND;
  generator.make_config(writes, take_cfg_id(), 32'hFFFF, 0);
  generator.add(writes, ADDR_TIMEOUT, timeout);
  generator.add(writes, ADDR_EVENT_LIMIT, limit);
  generator.add(writes, ADDR_XCHG_ENABLE, enable);
  generator.add(writes, ADDR_XCHG_DEADLINE, deadline);
  for (int i = 0; i < LAYERS; i++) begin
    // A small ALPHA_C, so that tracks can be placed in the bands, where y is large
    int yc = int'(urange(0, 400)) - 200;
    int ac = int'(urange(0, 16)) - 8;
    generator.add(writes, ADDR_PROJ + 4 * i, {4'd0, 12'(ac), 4'd0, 12'(yc)});
    generator.add(writes, ADDR_EDGE + 4 * i, {2'b00, 14'(hi), 2'b00, 14'(lo)});
    for (int side = 0; side < 2; side++) begin
      int k = int'(urange(8, 12));
      int b = (1 << k) + int'(urange(0, 16)) - 8;
      int a = (side == SIDE_LOWER ? -8170 : 8170) + int'(urange(0, 20)) - 10;
      int c = int'(urange(0, 12)) - 6;
      if (saturate && i % 2 == 1) begin
        b = 2 << k;
        a = side == SIDE_LOWER ? 5000 : -5000;
        c = side == SIDE_LOWER ? 90 : -90;
      end
      generator.add(writes, ADDR_XFORM_OFS + 64 * side + 8 * i, {8'd0, 8'(c), 2'b00, 14'(a)});
      generator.add(writes, ADDR_XFORM_MUL + 64 * side + 8 * i, {12'd0, 4'(k), 16'(b)});
    end
  end
  configure(writes);
endtask

function automatic int current_cfg_id();
  return commits[commits.size()-1].cfg.cfg_id();
endfunction

// A local word in the lower (side 0) or upper (side 1) band, on any pad row
function automatic logic [31:0] band_segment(int side);
  int y = int'(urange(4096 - XCHG_BAND + 100, 4095));
  return make_segment(int'(urange(0, 255)), int'(urange(0, 15)), int'(urange(0, 127)) - 64,
                      side == SIDE_LOWER ? -y : y);
endfunction

// Tracks and noise inside the bands, so that words left out of tracking change the tracks
function automatic tt_tb_event band_event(int band_words);
  tt_tb_event ev = new_event();
  logic [31:0] data[MAX_LINKS][$];
  tt_config cfg = commits[commits.size()-1].cfg;
  int tracks = int'(urange(1, knobs.tracks_max));
  for (int t = 0; t < tracks; t++) begin
    int at = int'(urange(4096 - XCHG_BAND + 500, 3900));
    generator.add_track(cfg, data, int'(urange(4, LAYERS)), 0, -1, chance(50) ? at : -at);
  end
  ev.truth_tracks = tracks;
  for (int j = 0; j < LINKS; j++) begin
    int noise = int'(urange(0, knobs.max_segments));
    repeat (urange(0, band_words)) data[j].insert(urange(0, data[j].size()), band_segment(int'(urange(0, 1))));
    while (data[j].size() < noise) data[j].insert(urange(0, data[j].size()), generator.random_segment());
  end
  generator.plan_links(ev, data, knobs);
  return ev;
endfunction

function automatic void pinned_word(tt_tb_event ev, int link, logic [31:0] data, int pin);
  tt_link_item_t item;
  item.data = data;
  item.parity = ~^data;
  item.gap = 0;
  item.event_index = ev.index;
  item.pin = pin;
  ev.plan[link].push_back(item);
endfunction

function automatic int left_out_total(int n);
  return xsend_counts[0][n] + xsend_counts[1][n];
endfunction

// SENDING
// Rounds cycle through both outputs, each output alone and none, with not-processed events among
// the processed ones.
task automatic test_xsend_bands();
  /* verilator no_inline_task */
  int rounds = plusarg_int("rounds", 4);
  int per_round = plusarg_int("events", 15);
  int unsigned enables[4] = '{4'hC, 4'h4, 4'h8, 4'h0};
  int survivors = 0;
  int not_processed = 0;
  xchg_checks = 1;
  knobs.max_segments = 8;
  knobs.tracks_max = 3;
  knobs.merger_ready_percent = 70;
  knobs.daq_ready_percent = 60;
  knobs.ignore_busy_percent = 15;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 60;
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event sent[$];
    wait_settled();
    xchg_config(enables[round % 4], 1024);
    for (int e = 0; e < per_round; e++) begin
      tt_tb_event ev = band_event(5);
      send_event(ev, 1);
      sent.push_back(ev);
    end
    foreach (sent[n]) begin
      wait_for_contribution(sent[n], 5000);
      survivors += sent[n].result == null ? 0 : sent[n].result.survivors;
      not_processed += int'(sent[n].contrib[53]);
    end
  end
  expect_some(xsend_counts[0][0] > 0 && xsend_counts[1][0] > 0, "data beats on both outputs");
  expect_some(left_out_total(1) > 0, "edge words left out past EDGE_SEGS");
  expect_some(survivors > 0, "tracks in the bands");
  expect_some(not_processed > 0, "not-processed events");
endtask

// XR-1: both links of one layer send band words in the same cycles, so the last forward place
// falls on a cycle with a word of each half-chamber. The last round disables the output.
task automatic test_xsend_full_band();
  /* verilator no_inline_task */
  int rounds = plusarg_int("rounds", 8);
  int same_cycle = 0;
  xchg_checks = 1;
  knobs.max_segments = 6;
  knobs.tracks_max = 2;
  for (int round = 0; round < rounds; round++) begin
    int side = round % 2;
    int layer = (round / 2) % LAYERS;
    bit enabled = round != rounds - 1;
    tt_tb_event ev;
    wait_settled();
    if (round == 0 || !enabled) xchg_config(enabled ? 4'hC : 4'h0, 1024);
    ev = band_event(2);
    for (int h = 0; h < 2; h++) begin
      ev.plan[2*layer+h].delete();
      for (int k = 0; k < edge_segs(LAYERS) + 2; k++)
        pinned_word(ev, 2 * layer + h, band_segment(side), k == 0 ? 4 : 0);
      pinned_word(ev, 2 * layer + h, make_marker(edge_segs(LAYERS) + 2), 0);
    end
    send_event(ev, 1);
    wait_for_contribution(ev, 5000);
    if (!ev.contrib_seen || !xout_model[side].exists(ev.index)) continue;
    // The half-chamber 1 word of the cycle of the last forwarded half-chamber 0 word is truncated
    foreach (xout_model[side][ev.index].cut[n]) begin
      tt_xchg_cut_t cut = xout_model[side][ev.index].cut[n];
      if (cut.link == 2 * layer + 1 && !cut.deadline &&
          ev.word_cycles[cut.link][cut.index] == ev.word_cycles[2*layer][edge_segs(LAYERS)/2])
        same_cycle++;
    end
    if (enabled && !ev.xstatus[side][5]) fail($sformatf("%s: no truncation on the full band", event_name(ev)));
    if (!enabled && ev.left_out[2*layer].size() + ev.left_out[2*layer+1].size() > 0)
      fail($sformatf("%s: words left out with the output disabled", event_name(ev)));
  end
  expect_some(same_cycle >= rounds - 1, "a truncated half-chamber 1 word in the cycle of the last forwarded one");
endtask

// XR-9 and the rows of the deadline: words in the cycle before and in the deadline cycle, a word
// past EDGE_SEGS after the deadline, a last marker in the deadline cycle, a link open at the
// deadline with no later word, a babbling link, and a zero deadline.
task automatic test_xsend_deadline();
  /* verilator no_inline_task */
  int deadline = 150;
  int flagged_markers = 0;
  int unflagged = 0;
  int rounds = 5;
  xchg_checks = 1;
  knobs.max_segments = 4;
  knobs.tracks_max = 1;
  knobs.word_gap_percent = 0;
  for (int round = 0; round < rounds; round++) begin
    tt_tb_event ev;
    int side = round % 2;
    wait_settled();
    if (round == 0) xchg_config(4'hC, deadline, 400, 2000);
    if (round == 4) xchg_config(4'hC, 0, 400, 2000);
    ev = planned_event();
    case (round)
      0: begin
        ev.plan[2].delete();
        pinned_word(ev, 2, band_segment(side), deadline - 2);
        pinned_word(ev, 2, band_segment(side), deadline - 1);
        pinned_word(ev, 2, band_segment(side), deadline);
        pinned_word(ev, 2, band_segment(side), deadline + 4);
        pinned_word(ev, 2, make_marker(4), deadline + 30);
        ev.plan[4].delete();
        ev.plan[5].delete();
        for (int k = 0; k < edge_segs(LAYERS); k++) pinned_word(ev, 4, band_segment(side), 10 + k);
        pinned_word(ev, 4, make_marker(edge_segs(LAYERS)), 10 + edge_segs(LAYERS));
        pinned_word(ev, 5, band_segment(side), deadline + 2);
        pinned_word(ev, 5, make_marker(1), deadline + 5);
      end
      1: begin
        ev.plan[3].delete();
        pinned_word(ev, 3, band_segment(side), deadline - 1);
        pinned_word(ev, 3, make_marker(1), deadline);
      end
      2: begin
        ev.plan[3].delete();
        pinned_word(ev, 3, band_segment(side), deadline - 10);
        pinned_word(ev, 3, make_marker(1), deadline + 1);
      end
      3: begin
        // Babbles past the deadline and closes by the inactivity timer
        ev.plan[6].delete();
        for (int k = 0; k < (deadline + 60) / 6; k++) pinned_word(ev, 6, band_segment(side), 6 + 6 * k);
      end
      default: begin
        ev.plan[0].delete();
        pinned_word(ev, 0, band_segment(side), 3);
        pinned_word(ev, 0, make_marker(1), 6);
      end
    endcase
    send_event(ev, 1);
    wait_for_contribution(ev, 5000);
    if (!ev.contrib_seen || !xout_model[side].exists(ev.index)) continue;
    if (xout_model[side][ev.index].closed_at_deadline) flagged_markers++;
    else unflagged++;
    case (round)
      0: expect_some(xout_model[side][ev.index].left_deadline >= 3 && xout_model[side][ev.index].sent >= 2 + edge_segs(LAYERS) - 1,
                     "words cut in and after the deadline cycle, those before it forwarded");
      1: expect_some(!xout_model[side][ev.index].closed_at_deadline && xout_model[side][ev.index].sent >= 1,
                     "last marker in the deadline cycle without the flag");
      2: expect_some(xout_model[side][ev.index].closed_at_deadline && xout_model[side][ev.index].left_deadline == 0,
                     "deadline flag with nothing left out");
      3: expect_some(xout_model[side][ev.index].left_deadline > 0 && ev.timer_close[6], "babbling link cut at the deadline");
      default: expect_some(xout_model[side][ev.index].sent == 0 && xout_model[side][ev.index].left_deadline > 0 &&
                           xout_model[side][ev.index].closed_at_deadline,
                           "zero deadline, nothing forwarded");
    endcase
  end
  expect_some(flagged_markers >= 3 && unflagged >= 1, "markers with and without the deadline flag");
endtask

// Both outputs with the last enabled link closing around the deadline cycle, by its inactivity
// timer or by its marker, while every other link sends its marker right after the pretrigger.
// The marker flag, status bit +6 of both sides, xchg_error and counter 14 must agree.
task automatic test_xsend_deadline_status();
  /* verilator no_inline_task */
  int deadline = 30;
  int timeouts[6] = '{30, 29, 31, 100, 100, 100};
  int markers[6] = '{-1, -1, -1, 29, 30, 31};  // cycle of the last link's marker after the pretrigger
  int last = LINKS - 1;
  int flagged_cases = 0;
  xchg_checks = 1;
  foreach (timeouts[c]) begin
    tt_tb_event ev;
    logic [31:0] count_before;
    logic [31:0] count_after;
    bit expected;
    int offset = markers[c] >= 0 ? markers[c] : timeouts[c];
    string closer = markers[c] >= 0 ? "marker" : "timer";
    string where;
    wait_settled();
    xchg_config(4'hC, deadline, timeouts[c], 0);
    apb_read(ADDR_EVENT_COUNTERS + 4 * 14, count_before);
    ev = new_event();
    ev.force_pretrigger = 0;
    ev.l1_plan = STROBE_ACCEPT;
    ev.l2_plan = STROBE_ACCEPT;
    ev.l1_delay = deadline + 80;
    for (int j = 0; j < LINKS; j++) begin
      ev.plan[j].delete();
      if (j != last) pinned_word(ev, j, make_marker(0), 1);
    end
    if (markers[c] >= 0) pinned_word(ev, last, make_marker(0), markers[c]);
    send_event(ev, 1);
    while (!ev.daq_done && cycle < ev.pre_cycle + 3000) @(negedge clk_i);
    if (!ev.daq_done) begin
      fail($sformatf("%s: no readout", event_name(ev)));
      continue;
    end

    // A marker in the deadline cycle closes the link in time, a timer expiring there does not
    expected = markers[c] >= 0 ? markers[c] > deadline : timeouts[c] >= deadline;
    flagged_cases += int'(expected);
    where = $sformatf("%s (TIMEOUT %0d, last link closed %0d cycles after the pretrigger by its %s, deadline %0d)",
                      event_name(ev), timeouts[c], offset, closer, deadline);
    if (ev.contrib[53]) begin
      fail($sformatf("%s: not processed", where));
      continue;
    end
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LAYERS; i++) begin
        tt_lane_beat_t marker;
        if (ev.xsent[s][i].size() == 0) begin
          fail($sformatf("%s: no beats on %s output lane %0d", where, side_name(s), i));
          continue;
        end
        marker = ev.xsent[s][i][ev.xsent[s][i].size()-1];
        if (!marker.data[31] || marker.data[27] != expected)
          fail($sformatf("%s: %s output lane %0d ended with %08h, expected a marker with deadline flag %0d",
                         where, side_name(s), i, marker.data, expected));
      end
    if (ev.daq_trailer[54] != expected || ev.daq_trailer[61] != expected)
      fail($sformatf("%s: DAQ trailer %016h has bits 54 and 61 at %0d%0d, expected %0d", where,
                     ev.daq_trailer, ev.daq_trailer[61], ev.daq_trailer[54], expected));
    if (ev.contrib[CONTRIB_XCHG_ERROR] != expected)
      fail($sformatf("%s: contribution %016h has xchg_error %0d, expected %0d", where, ev.contrib,
                     ev.contrib[CONTRIB_XCHG_ERROR], expected));
    if (ev.contrib[51] != (markers[c] < 0))
      fail($sformatf("%s: contribution %016h has timeout %0d", where, ev.contrib, ev.contrib[51]));
    apb_read(ADDR_EVENT_COUNTERS + 4 * 14, count_after);
    if (count_after - count_before != 32'(expected))
      fail($sformatf("%s: event counter 14 went from %0d to %0d, expected %0d more", where, count_before, count_after,
                     expected));

    // The reference model must give the same answer
    for (int s = 0; s < 2; s++)
      if (xout_model[s][ev.index].closed_at_deadline != expected || ev.xstatus[s][6] != expected)
        fail($sformatf("%s: the model closes the %s output at the deadline %0d with status %07b", where,
                       side_name(s), xout_model[s][ev.index].closed_at_deadline, ev.xstatus[s]));
    if (ev.result.contrib[CONTRIB_XCHG_ERROR] != expected || ev.result.daq_trailer[54] != expected ||
        ev.result.daq_trailer[61] != expected)
      fail($sformatf("%s: the model gives contribution %016h and trailer %016h", where, ev.result.contrib,
                     ev.result.daq_trailer));
  end
  expect_some(flagged_cases == 3, "three cases closed at the deadline");
endtask

// RECEIVING
function automatic tt_lane_beat_t remarked(tt_lane_beat_t beat, logic [31:0] data);
  beat.data = data;
  beat.parity = beat_parity(data, beat.half);
  return beat;
endfunction

// Changes the exchange event of one lane from the clean one that clean_exchange planned
task automatic change_lane(tt_tb_event ev, string kind, int side, int layer, int cfg_id,
                           int deadline);
  tt_lane_beat_t lane[$] = ev.xplan[side][layer];
  int last = lane.size() - 1;
  int max_delay = deadline + queue_bound(LAYERS, EVENTS);
  logic [31:0] marker = lane[last].data;
  case (kind)
    "parity_data": lane[2].parity ^= 1;
    "parity_header": lane[0].parity ^= 1;
    "parity_marker": lane[last].parity ^= 1;
    "bit12_header": lane[0] = remarked(lane[0], lane[0].data ^ 32'h1000);
    "bit12_marker": lane[last] = remarked(lane[last], marker ^ 32'h1000);
    "stray_data": begin
      lane[0].cycle = 3;
      lane.push_front(lane_beat(import_word(side), 0, 1));
    end
    "stray_marker": begin
      lane[0].cycle = 3;
      lane.push_front(lane_beat(marker_word(0, 0, 0, 0, 0, cfg_id), 0, 1));
    end
    "header_inside": lane.insert(3, lane[0]);
    "count": begin
      marker[7:0] = marker[7:0] + 1;
      lane[last] = remarked(lane[last], marker);
    end
    "capacity": begin
      tt_lane_beat_t end_beat = lane.pop_back();
      while (lane.size() < edge_segs(LAYERS) + 3)
        lane.push_back(lane_beat(import_word(side), 1, end_beat.cycle));
      marker[7:0] = 8'(edge_segs(LAYERS) + 2);
      end_beat.cycle += 1;
      end_beat = remarked(end_beat, marker);
      lane.push_back(end_beat);
    end
    "stale": begin
      int unsigned older = (ev.evnum - urange(1, 3)) & 32'hFF_FFFF;
      lane[0].cycle = 4;
      lane.push_front(lane_beat(marker_word(1, 0, 0, 0, 0, cfg_id), 0, 3));
      lane.push_front(lane_beat(import_word(side), 0, 2));
      lane.push_front(lane_beat(header_word(older), 0, 1));
    end
    "newer": lane[0] = remarked(lane[0], header_word((ev.evnum + urange(1, 5)) & 32'hFF_FFFF));
    "dead": lane.delete();
    "stopped": while (lane.size() > 3) void'(lane.pop_back());
    "flag_not_processed": lane[last] = remarked(lane[last], marker | 32'h4000_0000);
    "flag_disabled": lane[last] = remarked(lane[last], marker | 32'h2000_0000);
    "flag_truncated": lane[last] = remarked(lane[last], marker | 32'h1000_0000);
    "flag_deadline": lane[last] = remarked(lane[last], marker | 32'h0800_0000);
    "mismatch": begin
      marker[20:13] = 8'(cfg_id ^ 8'h5A);
      lane[last] = remarked(lane[last], marker);
    end
    "marker_at_timeout": lane[last].cycle = max_delay;
    "data_at_timeout": begin
      void'(lane.pop_back());
      lane[lane.size()-1].cycle = max_delay;
    end
    "newer_at_timeout": begin
      lane.delete();
      lane.push_back(lane_beat(header_word((ev.evnum + 1) & 32'hFF_FFFF), 0, max_delay));
    end
    "late_legal": begin
      // The last data beat after this block's deadline and the marker just before the timeout
      lane[last].cycle = max_delay - 2;
      if (last > 1) lane[last-1].cycle = deadline + 20;
    end
    default: $fatal(1, "unknown lane change %s", kind);
  endcase
  ev.xplan[side][layer] = lane;
endtask

// The status bit of the lane close that a change must give, or -1 for none
function automatic int expected_close(string kind);
  case (kind)
    "parity_data", "parity_header", "parity_marker": return 0;
    "bit12_header", "stray_data", "stray_marker", "header_inside": return 1;
    "count": return 2;
    "capacity": return 3;
    "newer", "missing", "newer_at_timeout": return 4;
    "dead", "bit12_marker", "stopped", "data_at_timeout": return 5;
    "flag_not_processed": return 6;
    "flag_disabled": return 7;
    "flag_truncated": return 8;
    "flag_deadline": return 9;
    "mismatch": return 10;
    "stopped_header": return 1;
    default: return -1;
  endcase
endfunction

function automatic bit close_bit(tt_xchg_close_t status, int n);
  logic [10:0] bits = {status.mismatch, status.deadline, status.truncated, status.disabled,
                       status.not_processed, status.timeout, status.missing, status.capacity,
                       status.count, status.framing, status.parity};
  return n >= 0 ? bits[n] : status == '0;
endfunction

// One processed event with clean exchange events on both inputs except one lane. A follower
// pretriggered while the event holds the front end is not processed, and its header closes
// the event on a lane that sent nothing ("missing") or stopped ("stopped_header").
task automatic receive_round(string kind, int side, int layer, int deadline);
  tt_tb_event ev = planned_event();
  tt_tb_event follower;
  int cfg_id = current_cfg_id();
  string change = kind == "missing" ? "dead" : kind == "stopped_header" ? "stopped" : kind;
  int base[5];
  wait_settled();
  for (int s = 0; s < 2; s++) clean_exchange(ev, s, cfg_id, s == side ? 4 : -1);
  if (kind != "clean" && kind != "unawaited") change_lane(ev, change, side, layer, cfg_id, deadline);
  foreach (base[n]) base[n] = int'(xlanes[side][layer].counters[n + XCNT_STALE]);
  send_event(ev, 1);
  if (kind == "missing" || kind == "stopped_header") begin
    wait_cycles(60);
    follower = planned_event();
    follower.force_pretrigger = 1;
    send_event(follower, 0);
  end
  wait_for_contribution(ev, 5000);
  if (follower != null) wait_for_contribution(follower, 5000);
  // Nothing else is in flight, so the model's lanes can take every beat up to now
  wait_cycles(200);
  step_lanes(cycle, 0);
  if (!ev.contrib_seen) return;
  if (kind == "stale") expect_some(xlanes[side][layer].counters[XCNT_STALE] > base[0], "a stale exchange event");
  if (kind == "newer") expect_some(xlanes[side][layer].counters[XCNT_NEWER] > base[1], "a newer exchange event");
  if (kind == "unawaited")
    expect_some(xlanes[side][layer].counters[XCNT_UNAWAITED] > base[2], "an unawaited exchange event");
  if (kind == "unawaited" || ev.contrib[53]) return;
  if (!xlane_status[side][layer].exists(ev.index)) begin
    fail($sformatf("%s: no close of %s lane %0d in the model", event_name(ev), side_name(side), layer));
    return;
  end
  if (!close_bit(xlane_status[side][layer][ev.index], expected_close(kind)))
    fail($sformatf("%s: the %s change of %s lane %0d closed with status %011b", event_name(ev), kind,
                   side_name(side), layer, xlane_status[side][layer][ev.index]));
  if (ev.contrib[CONTRIB_XCHG_ERROR] != (expected_close(kind) >= 0))
    fail($sformatf("%s: xchg_error %0d after the %s change", event_name(ev), ev.contrib[CONTRIB_XCHG_ERROR],
                   kind));
endtask

task automatic receive_rounds(string kinds[$], int deadline, bit saturate = 0);
  xchg_checks = 1;
  neighbour_on = '{1, 1};
  knobs.max_segments = 6;
  knobs.tracks_max = 2;
  xchg_config(4'hF, deadline, 256, 4096, saturate);
  foreach (kinds[n]) receive_round(kinds[n], n % 2, (3 * n + 1) % LAYERS, deadline);
endtask

task automatic test_xrecv_clean();
  /* verilator no_inline_task */
  xchg_checks = 1;
  neighbour_on = '{1, 1};
  knobs.max_segments = 8;
  knobs.tracks_max = 3;
  knobs.ignore_busy_percent = 10;
  knobs.pretrigger_gap_min = 4;
  knobs.pretrigger_gap_max = 80;
  xchg_config(4'h3, 300, 256, 4096, 1);
  traffic(plusarg_int("events", 30), 1);
  receive_rounds('{"clean", "clean"}, 300, 1);
  expect_some(xlanes[0][1].counters[XCNT_SATURATED] + xlanes[1][1].counters[XCNT_SATURATED] > 0,
              "saturating transforms");
endtask

task automatic test_xrecv_parity();
  /* verilator no_inline_task */
  receive_rounds('{"parity_data", "parity_header", "parity_marker", "bit12_header", "bit12_marker",
                   "parity_data"}, 200);
endtask

task automatic test_xrecv_framing();
  /* verilator no_inline_task */
  receive_rounds('{"stray_data", "stray_marker", "header_inside", "count", "capacity", "count"}, 200);
endtask

// Stale, newer, missing at a newer header, missing at the timeout, and an unawaited exchange
// event on a disabled input
task automatic test_xrecv_order();
  /* verilator no_inline_task */
  receive_rounds('{"stale", "newer", "missing", "dead", "stale", "newer"}, 200);
  wait_settled();
  xchg_config(4'hE, 200);
  receive_round("unawaited", SIDE_LOWER, 2, 200);
  xchg_config(4'hD, 200);
  receive_round("unawaited", SIDE_UPPER, 3, 200);
endtask

task automatic test_xrecv_flags();
  /* verilator no_inline_task */
  receive_rounds('{"flag_not_processed", "flag_disabled", "flag_truncated", "flag_deadline", "mismatch",
                   "mismatch"}, 300);
endtask

// XR-5: neighbour beats after this block's deadline and before the receiver timeout. XM-4: a
// marker, a data beat and a newer header in the timeout cycle are handled before the timeout.
task automatic test_xrecv_late_legal();
  /* verilator no_inline_task */
  receive_rounds('{"late_legal", "late_legal", "marker_at_timeout", "data_at_timeout", "newer_at_timeout",
                   "late_legal"}, 150);
endtask

// XR-3: the neighbour stops in mid-event, then sends the next header or nothing
task automatic test_xrecv_neighbour_reset();
  /* verilator no_inline_task */
  receive_rounds('{"stopped_header", "stopped", "stopped_header", "stopped"}, 200);
endtask

// BOTH SIDES UNDER TRAFFIC
task automatic test_xboth_traffic();
  /* verilator no_inline_task */
  xchg_checks = 1;
  neighbour_on = '{1, 1};
  knobs.events = plusarg_int("events", 150);
  knobs.max_segments = 24;
  knobs.tracks_max = 4;
  knobs.merger_ready_percent = 60;
  knobs.daq_ready_percent = 50;
  knobs.l1_accept_percent = 80;
  knobs.l2_accept_percent = 70;
  knobs.ignore_busy_percent = 10;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 120;
  xchg_config(4'hF, 1024);
  for (int e = 0; e < knobs.events; e++) begin
    if (chance(50)) random_event(1);
    else send_event(band_event(3), 1);
  end
  wait_settled();
  $display("exchange latency %0d cycles over %0d processed events", max_ring_latency, ring_latency_checked);
  expect_some(ring_latency_checked >= 10, "processed events with both neighbours in bound");
  if (max_ring_latency > 192)
    fail($sformatf("contribution word %0d cycles after the last link word here or in a neighbour",
                   max_ring_latency));
endtask

// RESET WITH THE NEIGHBOURS RUNNING
// Each round resets the block in the middle of its traffic. The first transfers after reset start
// in its first cycle and read the exchange registers at their reset values, while the lanes still
// carry the neighbours' exchange events. The rest of the round runs with the exchange disabled.
task automatic test_xreset_traffic();
  /* verilator no_inline_task */
  int resets = plusarg_int("resets", 3);
  xchg_checks = 1;
  neighbour_on = '{1, 1};
  stray_words_expected = 1;
  knobs.max_segments = 10;
  knobs.merger_ready_percent = 70;
  knobs.pretrigger_gap_min = 2;
  knobs.pretrigger_gap_max = 40;
  for (int r = 0; r < resets; r++) begin
    xchg_config(4'hF, 400);
    fork
      traffic(40, 1);
      begin
        longint first;
        tt_apb_item_t items[$];
        logic [31:0] rdata[$];
        bit slverr[$];
        longint done[$];
        wait_cycles(int'(urange(300, 900)));
        pulse_reset(first);
        items.push_back(apb_item(0, ADDR_XCHG_ENABLE));
        items.push_back(apb_item(0, ADDR_EDGE + 4));
        items.push_back(apb_item(0, ADDR_XCHG_DEADLINE));
        items.push_back(apb_item(0, ADDR_COMMIT_AT));
        apb_burst(items, rdata, slverr, done, first);
        if (done[0] != first + 1 + access_waits(ADDR_XCHG_ENABLE))
          fail($sformatf("first transfer after reset completed in cycle %0d, setup planned in cycle %0d",
                         done[0], first));
        if (rdata[0] != 0 || rdata[1] != 32'h1000_3000 || rdata[2] != 1024 || rdata[3] != 0)
          fail($sformatf("exchange registers after reset: XCHG_ENABLE %08h EDGE %08h XCHG_DEADLINE %08h COMMIT_AT %08h",
                         rdata[0], rdata[1], rdata[2], rdata[3]));
      end
    join
    wait_settled();
  end
  xchg_config(4'hF, 400);
  traffic(20, 1);
endtask

// SECTOR REPLAY
// Each sector of a three-sector case runs through the block in turn, with a reset in between. The
// links replay the sector's words at their cycles from the pretrigger, and the inputs replay the
// lanes that the case's neighbours send. With the exchange off, every sector is configured with
// XCHG_ENABLE zero, and the neighbours send the disabled exchange events of the sending model.
function automatic tt_tb_event ring_event(tt_ring_case ring, int e, int s, int mode);
  tt_ring_event item = ring.items[e];
  tt_tb_event ev = new(events.size(), item.evnum & 32'hFF_FFFF);
  events.push_back(ev);
  by_evnum[ev.evnum] = ev;
  foreach (item.sectors[s].port[n]) begin
    tt_xchg_port_t word = item.sectors[s].port[n];
    tt_link_item_t it;
    it.data = word.data;
    it.parity = word.parity;
    it.gap = 0;
    it.event_index = ev.index;
    it.pin = int'(word.cycle - item.pretrigger);
    ev.plan[word.link].push_back(it);
  end
  for (int side = 0; side < 2; side++) begin
    int neighbour = side == SIDE_LOWER ? s - 1 : s + 1;
    tt_ring_sector sender;
    tt_xchg_output off;
    if (neighbour < 0 || neighbour >= RING_SECTORS) continue;
    sender = item.sectors[neighbour];
    ev.xplanned[side] = 1;
    ev.neighbour_last[side] = int'(ring.last_word(e, neighbour) - item.pretrigger);
    if (mode == MODE_OFF)
      off = send(ring.cfg[MODE_OFF][neighbour], SEGS_PER_LINK, 1 - side, item.evnum, sender.processed,
                 item.pretrigger, item.pretrigger, sender.port);
    for (int i = 0; i < LAYERS; i++) begin
      ev.xplan[side][i].delete();
      if (mode == MODE_ON)
        foreach (sender.beats[1-side][i][n]) begin
          tt_lane_beat_t beat = sender.beats[1-side][i][n];
          beat.cycle -= item.pretrigger;
          ev.xplan[side][i].push_back(beat);
        end
      else
        foreach (off.lanes[i][n])
          ev.xplan[side][i].push_back(lane_beat(off.lanes[i][n].data, off.lanes[i][n].half, 2 + n));
    end
  end
  return ev;
endfunction

// The block's lanes and imports against the case, where the block processed the event as the
// case's sector did
function automatic int ring_case_checks(tt_ring_case ring, int e, int s, tt_tb_event ev);
  tt_ring_sector item = ring.items[e].sectors[s];
  string where = $sformatf("%s sector %0d", event_name(ev), s);
  if (item.processed == ev.contrib[53]) return 0;
  for (int side = 0; side < 2; side++)
    for (int i = 0; i < LAYERS; i++) begin
      tt_lane_beat_t got[$] = ev.xsent[side][i];
      tt_lane_beat_t want[$] = item.beats[side][i];
      tt_ring_import_t expected[$];
      tt_xchg_import_t taken[$];
      if (got.size() != want.size())
        fail($sformatf("%s: %s output lane %0d sent %0d beats, the case has %0d", where,
                       side_name(side), i, got.size(), want.size()));
      else
        foreach (got[n])
          if ({got[n].data, got[n].half, got[n].parity} !== {want[n].data, want[n].half, want[n].parity})
            fail($sformatf("%s: %s output lane %0d beat %0d is %08h half %0d parity %0d, the case has %08h %0d %0d",
                           where, side_name(side), i, n, got[n].data, got[n].half, got[n].parity,
                           want[n].data, want[n].half, want[n].parity));
      foreach (item.imports[n])
        if (item.imports[n].side == side && item.imports[n].layer == i) expected.push_back(item.imports[n]);
      if (xevents.exists(ev.index)) taken = xevents[ev.index].imports[side][i];
      if (taken.size() != expected.size())
        fail($sformatf("%s: the %s input lane %0d model imported %0d words, the case has %0d", where,
                       side_name(side), i, taken.size(), expected.size()));
      else
        foreach (taken[n])
          if (taken[n].index != expected[n].index || taken[n].data !== expected[n].data ||
              taken[n].half !== expected[n].half || taken[n].y != expected[n].y ||
              taken[n].defl != expected[n].defl || taken[n].saturated != expected[n].saturated)
            fail($sformatf("%s: the %s input lane %0d model imported %08h at %0d, the case has %08h at %0d",
                           where, side_name(side), i, taken[n].data, taken[n].index, expected[n].data,
                           expected[n].index));
    end
  if (int'(ev.contrib[CONTRIB_XCHG_ERROR]) != item.status[2] || int'(ev.xstatus[0]) != item.status[0] ||
      int'(ev.xstatus[1]) != item.status[1])
    fail($sformatf("%s: xchg_error %0d and status %02h %02h, the case has %0d and %02h %02h", where,
                   ev.contrib[CONTRIB_XCHG_ERROR], ev.xstatus[0], ev.xstatus[1], item.status[2],
                   item.status[0], item.status[1]));
  return 1;
endfunction

function automatic string mode_name(int mode);
  if (mode == MODE_ON) return "on";
  return "off";
endfunction

task automatic ring_sector(tt_ring_case ring, int s, int mode);
  tt_apb_write_t writes[$];
  tt_tb_event sent[$];
  longint base;
  logic [31:0] ceded;
  int compared = 0;
  ring.writes(s, mode, writes);
  neighbour_on = '{s > 0, s < RING_SECTORS - 1};
  configure(writes);
  wait_cycles(20);
  base = cycle;
  foreach (ring.items[e]) begin
    tt_tb_event ev = ring_event(ring, e, s, mode);
    next_pretrigger_cycle = base + ring.items[e].pretrigger - ring.items[0].pretrigger;
    send_event(ev, 0);
    sent.push_back(ev);
  end
  foreach (sent[e]) wait_for_contribution(sent[e], 20000);
  wait_settled();
  drain(600);
  check_counters();
  check_exchange();
  apb_read(ADDR_EVENT_COUNTERS + 4 * 12, ceded);
  ring.ceded_read[mode][s] = int'(ceded);

  foreach (sent[e]) begin
    tt_ring_sector item = ring.items[e].sectors[s];
    item.replayed[mode] = sent[e].contrib_seen;
    item.contrib[mode] = sent[e].contrib;
    item.records[mode] = sent[e].merger_records;
    if (!$cast(item.tracked[mode], sent[e].result)) item.tracked[mode] = null;
    ring.attribute(e, s, mode);
    if (mode == MODE_ON && sent[e].contrib_seen) compared += ring_case_checks(ring, e, s, sent[e]);
  end
  $display("SUMMARY ring case=%s exchange=%s sector=%0d events=%0d case_compared=%0d ceded=%0d",
           ring.name, mode_name(mode), s, sent.size(), compared, ring.ceded_read[mode][s]);
  if (mode == MODE_ON && compared < sent.size())
    $display("  %0d events of sector %0d were processed here and not in the case, or the other way round; their lanes and imports are checked against the models only",
             sent.size() - compared, s);
endtask

task automatic test_xsector_ring();
  /* verilator no_inline_task */
  tt_ring_case ring = new();
  string path;
  string modes;
  int order[$];
  tt_ring_efficiency_t figures[2];
  tt_ring_once_t once;
  if (!$value$plusargs("case=%s", path)) path = "dv/tests/cases/exchange_ring.txt";
  if (!$value$plusargs("modes=%s", modes)) modes = "on";
  if (!ring.load(path)) begin
    fail($sformatf("case file %s not loaded", path));
    return;
  end
  if (ring.layers != LAYERS || ring.segs_per_link != SEGS_PER_LINK || ring.events != EVENTS)
    $fatal(1, "case file %s is for build %0d %0d %0d", path, ring.layers, ring.segs_per_link, ring.events);
  case (modes)
    "on": order = '{MODE_ON};
    "off": order = '{MODE_OFF};
    "both": order = '{MODE_OFF, MODE_ON};
    default: $fatal(1, "modes must be on, off or both, not %s", modes);
  endcase
  xchg_checks = 1;
  knobs.word_gap_percent = 0;

  foreach (order[m])
    for (int s = 0; s < RING_SECTORS; s++) begin
      if (m > 0 || s > 0) begin
        longint first;
        pulse_reset(first);
        wait_cycles(10);
      end
      ring_sector(ring, s, order[m]);
    end

  // Figures from the records of all three sectors
  foreach (order[m]) figures[order[m]] = ring.efficiency(order[m]);
  foreach (order[m]) begin
    tt_ring_efficiency_t figure = figures[order[m]];
    real value = ring.percent(figure.found, figure.eligible);
    $display("SUMMARY ring case=%s exchange=%s efficiency=%.2f found=%0d eligible=%0d ceded=%0d unmatched_records=%0d",
             ring.name, mode_name(order[m]), value, figure.found, figure.eligible,
             figure.ceded, ring.unmatched[order[m]]);
    if (figure.eligible > 0 && value < EFFICIENCY_TARGET)
      $display("  the efficiency with the exchange %s is below the %.0f%% target, which this test reports and does not fail on",
               mode_name(order[m]), EFFICIENCY_TARGET);
  end
  if (order.size() == 2)
    $display("SUMMARY ring case=%s efficiency off %0d of %0d (%.2f%%), on %0d of %0d (%.2f%%)", ring.name,
             figures[MODE_OFF].found, figures[MODE_OFF].eligible,
             ring.percent(figures[MODE_OFF].found, figures[MODE_OFF].eligible), figures[MODE_ON].found,
             figures[MODE_ON].eligible, ring.percent(figures[MODE_ON].found, figures[MODE_ON].eligible));
  if (order[order.size()-1] == MODE_ON) begin
    once = ring.exactly_once();
    $display("SUMMARY ring case=%s exactly_once counted=%0d once=%0d lost=%0d doubled=%0d unfound=%0d flagged=%0d off_band=%0d explained=%0d outside=%0d unexplained=%0d",
             ring.name, once.counted, once.once, once.lost, once.doubled, once.unfound, once.flagged,
             once.off_band, once.explained, once.outside, once.unexplained);
    foreach (ring.notes[n]) fail(ring.notes[n]);
  end
  $display("SUMMARY ring case=%s ownership ceded=%0d tie_kept=%0d tie_ceded=%0d", ring.name,
           ownership_seen[0], ownership_seen[1], ownership_seen[2]);
endtask
`endif

// A build whose file list defines TB_SELECTED_TESTS compiles only the tests that its lines of
// dv/tests.txt run, for which dv/run_tests.py defines TB_TEST_<name> (the +test= plusarg). The
// sweep builds run four to six of the tests, and the code of the others took most of their
// compile time. Every other build compiles every test.
`ifndef TB_SELECTED_TESTS
`define TB_TEST_smoke
`define TB_TEST_random
`define TB_TEST_reconfig
`define TB_TEST_broken_links
`define TB_TEST_dr1_silent_link
`define TB_TEST_dr1_mask_change
`define TB_TEST_dr2_buffer_full
`define TB_TEST_dr2_early_l1
`define TB_TEST_dr2_lost_l2
`define TB_TEST_dr3_dense_then_single
`define TB_TEST_dr4_dense_tracks
`define TB_TEST_dr5_back_to_back
`define TB_TEST_dr8_daq_rate
`define TB_TEST_dr9_oldest_held
`define TB_TEST_dr10_merger_stall
`define TB_TEST_busy_ignored
`define TB_TEST_busy_next_cycle
`define TB_TEST_busy_thresholds
`define TB_TEST_free_behind_readouts
`define TB_TEST_pt_saturation
`define TB_TEST_late_budget
`define TB_TEST_commit_at_marker
`define TB_TEST_commit_at_pretrigger
`define TB_TEST_reset_mid_traffic
`define TB_TEST_reset_first_cycle
`define TB_TEST_case
`define TB_TEST_r2_lane_noise
`define TB_TEST_r2_dense_lanes
`define TB_TEST_dr6_turn
`define TB_TEST_dr7_unprocessed_commit
`define TB_TEST_disabled_link_errors
`define TB_TEST_no_links
`define TB_TEST_timer_expiry_word
`define TB_TEST_apb_wait_states
`define TB_TEST_apb_after_reset
`define TB_TEST_xchg_registers
`define TB_TEST_commit_at_on_time
`define TB_TEST_commit_at_late_write
`define TB_TEST_commit_at_locked
`define TB_TEST_commit_at_access_cycle
`define TB_TEST_commit_at_interplay
`define TB_TEST_xsend_bands
`define TB_TEST_xsend_full_band
`define TB_TEST_xsend_deadline
`define TB_TEST_xsend_deadline_status
`define TB_TEST_xrecv_clean
`define TB_TEST_xrecv_parity
`define TB_TEST_xrecv_framing
`define TB_TEST_xrecv_order
`define TB_TEST_xrecv_flags
`define TB_TEST_xrecv_late_legal
`define TB_TEST_xrecv_neighbour_reset
`define TB_TEST_xboth_traffic
`define TB_TEST_xreset_traffic
`define TB_TEST_xsector_ring
`endif

task automatic run_test();
  wait_cycles(5);
  check_identity();
  case (test_name)
`ifdef TB_TEST_smoke
    "smoke": test_smoke();
`endif
`ifdef TB_TEST_random
    "random": test_random();
`endif
`ifdef TB_TEST_reconfig
    "reconfig": test_reconfig();
`endif
`ifdef TB_TEST_broken_links
    "broken_links": test_broken_links();
`endif
`ifdef TB_TEST_dr1_silent_link
    "dr1_silent_link": test_dr1_silent_link();
`endif
`ifdef TB_TEST_dr1_mask_change
    "dr1_mask_change": test_dr1_mask_change();
`endif
`ifdef TB_TEST_dr2_buffer_full
    "dr2_buffer_full": test_dr2_buffer_full();
`endif
`ifdef TB_TEST_dr2_early_l1
    "dr2_early_l1": test_dr2_early_l1();
`endif
`ifdef TB_TEST_dr2_lost_l2
    "dr2_lost_l2": test_dr2_lost_l2();
`endif
`ifdef TB_TEST_dr3_dense_then_single
    "dr3_dense_then_single": test_dr3_dense_then_single();
`endif
`ifdef TB_TEST_dr4_dense_tracks
    "dr4_dense_tracks": test_dr4_dense_tracks();
`endif
`ifdef TB_TEST_dr5_back_to_back
    "dr5_back_to_back": test_dr5_back_to_back();
`endif
`ifdef TB_TEST_dr8_daq_rate
    "dr8_daq_rate": test_dr8_daq_rate();
`endif
`ifdef TB_TEST_dr9_oldest_held
    "dr9_oldest_held": test_dr9_oldest_held();
`endif
`ifdef TB_TEST_dr10_merger_stall
    "dr10_merger_stall": test_dr10_merger_stall();
`endif
`ifdef TB_TEST_busy_ignored
    "busy_ignored": test_busy_ignored();
`endif
`ifdef TB_TEST_busy_next_cycle
    "busy_next_cycle": test_busy_next_cycle();
`endif
`ifdef TB_TEST_busy_thresholds
    "busy_thresholds": test_busy_thresholds();
`endif
`ifdef TB_TEST_free_behind_readouts
    "free_behind_readouts": test_free_behind_readouts();
`endif
`ifdef TB_TEST_pt_saturation
    "pt_saturation": test_pt_saturation();
`endif
`ifdef TB_TEST_late_budget
    "late_budget": test_late_budget();
`endif
`ifdef TB_TEST_commit_at_marker
    "commit_at_marker": test_commit_at_marker();
`endif
`ifdef TB_TEST_commit_at_pretrigger
    "commit_at_pretrigger": test_commit_at_pretrigger();
`endif
`ifdef TB_TEST_reset_mid_traffic
    "reset_mid_traffic": test_reset_mid_traffic();
`endif
`ifdef TB_TEST_reset_first_cycle
    "reset_first_cycle": test_reset_first_cycle();
`endif
`ifdef TB_TEST_case
    "case": test_case();
`endif
`ifdef TB_TEST_r2_lane_noise
    "r2_lane_noise": test_r2_lane_noise();
`endif
`ifdef TB_TEST_r2_dense_lanes
    "r2_dense_lanes": test_r2_dense_lanes();
`endif
`ifdef TB_TEST_dr6_turn
    "dr6_turn": test_dr6_turn();
`endif
`ifdef TB_TEST_dr7_unprocessed_commit
    "dr7_unprocessed_commit": test_dr7_unprocessed_commit();
`endif
`ifdef TB_TEST_disabled_link_errors
    "disabled_link_errors": test_disabled_link_errors();
`endif
`ifdef TB_TEST_no_links
    "no_links": test_no_links();
`endif
`ifdef TB_TEST_timer_expiry_word
    "timer_expiry_word": test_timer_expiry_word();
`endif
`ifdef TB_TEST_apb_wait_states
    "apb_wait_states": test_apb_wait_states();
`endif
`ifdef TB_TEST_apb_after_reset
    "apb_after_reset": test_apb_after_reset();
`endif
`ifdef TB_TEST_xchg_registers
    "xchg_registers": test_xchg_registers();
`endif
`ifdef TB_TEST_commit_at_on_time
    "commit_at_on_time": test_commit_at_on_time();
`endif
`ifdef TB_TEST_commit_at_late_write
    "commit_at_late_write": test_commit_at_late_write();
`endif
`ifdef TB_TEST_commit_at_locked
    "commit_at_locked": test_commit_at_locked();
`endif
`ifdef TB_TEST_commit_at_access_cycle
    "commit_at_access_cycle": test_commit_at_access_cycle();
`endif
`ifdef TB_TEST_commit_at_interplay
    "commit_at_interplay": test_commit_at_interplay();
`endif
`ifndef TB_NO_LANE_TESTS
`ifdef TB_TEST_xsend_bands
    "xsend_bands": test_xsend_bands();
`endif
`ifdef TB_TEST_xsend_full_band
    "xsend_full_band": test_xsend_full_band();
`endif
`ifdef TB_TEST_xsend_deadline
    "xsend_deadline": test_xsend_deadline();
`endif
`ifdef TB_TEST_xsend_deadline_status
    "xsend_deadline_status": test_xsend_deadline_status();
`endif
`ifdef TB_TEST_xrecv_clean
    "xrecv_clean": test_xrecv_clean();
`endif
`ifdef TB_TEST_xrecv_parity
    "xrecv_parity": test_xrecv_parity();
`endif
`ifdef TB_TEST_xrecv_framing
    "xrecv_framing": test_xrecv_framing();
`endif
`ifdef TB_TEST_xrecv_order
    "xrecv_order": test_xrecv_order();
`endif
`ifdef TB_TEST_xrecv_flags
    "xrecv_flags": test_xrecv_flags();
`endif
`ifdef TB_TEST_xrecv_late_legal
    "xrecv_late_legal": test_xrecv_late_legal();
`endif
`ifdef TB_TEST_xrecv_neighbour_reset
    "xrecv_neighbour_reset": test_xrecv_neighbour_reset();
`endif
`ifdef TB_TEST_xboth_traffic
    "xboth_traffic": test_xboth_traffic();
`endif
`ifdef TB_TEST_xreset_traffic
    "xreset_traffic": test_xreset_traffic();
`endif
`ifdef TB_TEST_xsector_ring
    "xsector_ring": test_xsector_ring();
`endif
`endif
    default: $fatal(1, "unknown test %s", test_name);
  endcase
  drain();
endtask
