module tb_top #(
    parameter int LAYERS = 6,
    parameter int SEGS_PER_LINK = 64,
    parameter int EVENTS = 16
);

  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
  import tt_track_xchg_model_pkg::*;
  import tt_tb_pkg::*;
  import tt_tb_ring_pkg::*;

  localparam int LINKS = 2 * LAYERS;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int GUARD = 4;  // cycles kept clear of a link timer expiry
  /* verilator lint_off UNUSEDPARAM */  // used by the lane tests, which some builds leave out
  localparam int XCHG_BAND = 900;  // width of the edge bands of the exchange tests, in y steps
  /* verilator lint_on UNUSEDPARAM */
  localparam int MAX_ERRORS = 25;
  localparam int LATENCY_LIMIT = 192;  // up to 32 segments per link
  localparam int FULL_LATENCY_LIMIT = 1600;  // more than 32 segments on a link
  // Last cycle of an event's lock, counted from the later of its last link close and its
  // contribution word. The copy follows in the next cycle.
  localparam int LOCK_SLACK = 12;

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
  logic [      3:0]       pstrb;
  logic [      2:0]       pprot;
  logic [     31:0]       prdata;
  logic                   pready;
  logic                   pslverr;
  // Exchange lanes, [0] lower and [1] upper neighbour, inputs driven by the neighbour models
  logic [1:0][LAYERS-1:0]       xout_valid;
  logic [1:0][LAYERS-1:0][31:0] xout_data;
  logic [1:0][LAYERS-1:0]       xout_half;
  logic [1:0][LAYERS-1:0]       xout_parity;
  logic [1:0][LAYERS-1:0]       xin_valid;
  logic [1:0][LAYERS-1:0][31:0] xin_data;
  logic [1:0][LAYERS-1:0]       xin_half;
  logic [1:0][LAYERS-1:0]       xin_parity;

  // The gate-level netlist is synthesized for one build and takes no parameters.
`ifdef TT_GATE_LEVEL
  `include "tb_dut_netlist.svh"
`else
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
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr)
  );
`endif

  always #1 clk_i = ~clk_i;

  // TESTBENCH STATE
  string test_name;
  bit verbose;
  string seed_name;
  bit exchange_map;  // register map with the exchange registers
  longint watchdog_cycles;
  int results_fd;
  int errors;
  longint cycle;
  bit in_reset;
  int release_edges;

  tt_tb_knobs knobs;
  tt_tb_generator generator;
  tt_model model;
  tt_track_xchg_model import_model;  // also in model, for the exchange tests
  tt_config shadow;
  tt_tb_commit commits[$];
  int next_cfg_id;
  int oldest_unsettled;
  logic [31:0] thresh_reg;
  logic [31:0] commit_at_reg;

  tt_tb_event events[$];
  tt_tb_event by_evnum[int unsigned];
  int unsigned next_evnum;

  // link side
  tt_link_item_t link_queue[MAX_LINKS][$];
  int link_hold[MAX_LINKS];
  int open_events[MAX_LINKS][$];
  longint became[MAX_LINKS];
  longint last_word[MAX_LINKS];
  longint expiry[MAX_LINKS];
  longint pinned_marker_cycle;
  int pinned_marker_event;

  // trigger side
  tt_strobe_item_t l1_queue[$];
  tt_strobe_item_t l2_queue[$];
  bit l2_hold;
  int l1_waiting[$];
  int l2_waiting[$];
  int readouts_expected[$];
  longint next_pretrigger_cycle;
  longint pinned_pretrigger_cycle;
  tt_tb_pin pins[$];
  int pins_old_bank;
  int pins_new_bank;

  // outputs
  bit merger_stall;
  int daq_budget;  // beats the DAQ sink still takes, -1 for no limit
  tt_tb_packet merger_current;
  tt_tb_packet daq_current;
  tt_tb_packet merger_packets[$];
  tt_tb_packet daq_packets[$];
  int contrib_next;
  int merger_next;
  int dropped_since_header;
  bit merger_backpressured;
  logic prev_merger_stalled;
  logic [64:0] prev_merger_beat;
  logic prev_daq_stalled;
  logic [64:0] prev_daq_beat;
  longint last_output_cycle;
  longint last_processed_close;
  bit stray_words_expected;
  bit stuck;
  bit traffic_finished;

  // statistics and expected counters
  int count_expected[EXCHANGE_EVENT_COUNTERS];
  int merger_drops;
  int readouts;
  int max_latency_32;
  int max_latency_all;
  int occupancy_target;  // words on every enabled link that a processed event must reach, 0 for none
  int occupancy_events;
  int contributions;
  int tracks_matched;
  int pretrigger_on_commit;
  int commit_on_marker;
  real daq_min_rate;  // beats per ready cycle, packets of 32 beats or more
  int daq_rate_packets;
  longint daq_ready_cycles;
  longint daq_rate_beats;
  int saturated_positive;
  int saturated_negative;
  int max_candidates;
  int flagged[7];  // trigger, late, link error, timeout, overflow, not processed, xchg_error
  int xchg_error_open;  // processed events whose flag the late-commit bounds leave open

  // APB
  semaphore apb_lock;
  event apb_done;
  logic [31:0] apb_rdata;
  bit apb_slverr;
  longint apb_cycle;

  // APB monitor
  bit apb_open;  // setup phase seen, transfer not complete
  bit apb_across_reset;  // PSEL was high while the block was in reset
  longint apb_setup;
  int apb_waits;
  bit apb_write_seen;
  logic [15:0] apb_addr_seen;
  logic [31:0] apb_wdata_seen;
  longint apb_last_done;
  int apb_transfers;
  int apb_back_to_back;
  int apb_after_reset;
  int apb_held_writes;  // writes with a lock wait
  int apb_refused_writes;
  int late_writes;
  int apb_classes[4][2];  // completed transfers by kind and direction
  tt_shadow_lock lock_early;
  tt_shadow_lock lock_late;
  tt_tb_event lock_events[$];
  int lock_open[$];

  // exchange lanes, by side and layer
  bit xchg_checks;  // lanes and exchange counters checked against the exchange model
  bit neighbour_on[2];
  tt_lane_beat_t xin_queue[2][MAX_LAYERS][$];  // beats the neighbour models still have to send
  longint xin_last_planned[2][MAX_LAYERS];
  tt_lane_beat_t xin_seen[2][MAX_LAYERS][$];  // beats at the inputs not yet stepped in the model
  longint xin_stepped;  // last cycle the receiver lanes of the model have taken
  tt_xchg_lane xlanes[2][MAX_LAYERS];
  tt_xchg_close_t xlane_status[2][MAX_LAYERS][int];  // by event index
  tt_lane_beat_t xout_seen[2][MAX_LAYERS][$];
  tt_xchg_beat_t xout_expected[2][MAX_LAYERS][$];
  int xout_expected_event[2][MAX_LAYERS][$];
  longint xout_marker_cycle[2][MAX_LAYERS][int];
  int xout_extra[2][MAX_LAYERS];  // cycles that earlier exchange events on the lane may add
  longint xout_header_cycle[2][MAX_LAYERS];
  longint xout_previous_marker[2][MAX_LAYERS];
  tt_xchg_output xout_model[2][int];
  tt_xchg_event xevents[int];  // by event index, the exchange side that tracking with imports takes
  int ceded_expected;
  int unsigned xsend_counts[2][3];  // exchange counters 11 to 13
  int max_ring_latency;
  int ring_latency_checked;
  int xout_compared;
  bit xin_ignored;  // the block is still in reset at this edge

  `include "tb_cover.svh"

  // REPORTING
  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR %s: %s", cycle, test_name, message);
    $fflush();
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic string event_name(tt_tb_event ev);
    return $sformatf("event %0d (seed %s)", ev.evnum, seed_name);
  endfunction

  // CONFIGURATION TRACKING
  function automatic void reset_configuration();
    tt_tb_commit c = new();
    shadow = new(LAYERS);
    c.cfg = shadow.copy();
    c.done = -1000;
    c.settled = -1000;
    c.settled_known = 1;
    commits.delete();
    commits.push_back(c);
    thresh_reg = 32'h0101;
    commit_at_reg = '0;
  endfunction

  // A scheduled commit is in force from its ready pretrigger on, and is settled at the latest swap
  // that the lock bounds allow.
  function automatic void refresh_scheduled();
    update_lock_releases();
    lock_late.schedule(cycle);
    foreach (commits[n]) begin
      int k = commits[n].request;
      if (!commits[n].scheduled) continue;
      if (lock_early.ready[k] < LOCK_NEVER) commits[n].done = lock_early.ready[k] - 1;
      if (lock_late.swap_at[k] < LOCK_NEVER && (!commits[n].settled_known || lock_late.swap_at[k] < commits[n].settled)) begin
        commits[n].settled = lock_late.swap_at[k];
        commits[n].settled_known = 1;
      end
    end
  endfunction

  // Picks the configuration named by cfg_id among those that can be in force at the pretrigger.
  function automatic tt_config config_for(tt_tb_event ev, int cfg_id, output bit allowed);
    int k = -1;
    allowed = 0;
    foreach (commits[n]) if (commits[n].done <= ev.pre_cycle - 1) k = n;
    if (k < 0) return null;
    if (commits[k].cfg.cfg_id() == cfg_id) begin
      allowed = 1;
      return commits[k].cfg;
    end
    if (k > 0 && (!commits[k].settled_known || commits[k].settled > ev.pre_cycle))
      if (commits[k-1].cfg.cfg_id() == cfg_id) begin
        allowed = 1;
        return commits[k-1].cfg;
      end
    for (int n = commits.size() - 1; n >= 0; n--)
    if (commits[n].cfg.cfg_id() == cfg_id) return commits[n].cfg;
    return null;
  endfunction

  // A pretrigger pinned next to a commit takes the old bank in the access cycle and the new one after
  // it. The banked writes before such a commit have completed, so the shadow was unlocked.
  function automatic void check_pinned(tt_tb_event ev, int cfg_id);
    foreach (pins[n]) begin
      int expected;
      if (pins[n].cycle != ev.pre_cycle || pins[n].done < 0) continue;
      expected = ev.pre_cycle <= pins[n].done ? pins[n].old_id : pins[n].new_id;
      if (ev.pre_cycle <= pins[n].done) pins_old_bank++;
      else pins_new_bank++;
      if (cfg_id != expected)
        fail($sformatf(
             "%s: pretrigger %0d cycle(s) after the commit access cycle took configuration %0d, expected %0d",
             event_name(
                 ev
             ),
             ev.pre_cycle - pins[n].done,
             cfg_id,
             expected
             ));
    end
  endfunction

  // Timer settings of an event at its pretrigger. Tests only change timers while no event runs.
  function automatic void timers_at(longint at, output int timeout, output int limit);
    int k = 0;
    foreach (commits[n]) if (commits[n].done <= at - 1) k = n;
    timeout = int'(commits[k].cfg.timeout());
    limit   = int'(commits[k].cfg.event_limit());
    if (k + 1 < commits.size() && (commits[k+1].cfg.timeout() != timeout || commits[k+1].cfg.event_limit() != limit))
      fail("timer settings changed next to a pretrigger, the testbench cannot attribute words");
  endfunction

  // LINK ATTRIBUTION
  function automatic void close_link(int j, longint at, bit by_timer);
    tt_tb_event ev = events[open_events[j][0]];
    ev.closed[j] = 1;
    ev.close_cycle[j] = at;
    ev.timer_close[j] = by_timer;
    void'(open_events[j].pop_front());
    became[j] = cycle;
    last_word[j] = cycle;
  endfunction

  function automatic longint link_expiry(int j);
    tt_tb_event ev;
    longint e = NEVER;
    if (open_events[j].size() == 0) return NEVER;
    ev = events[open_events[j][0]];
    if (ev.timeout_value != 0)
      e = (became[j] > last_word[j] ? became[j] : last_word[j]) + ev.timeout_value;
    if (ev.limit_value != 0 && became[j] + ev.limit_value < e) e = became[j] + ev.limit_value;
    return e;
  endfunction

  // STROBE MATCHING
  function automatic void match_strobe(int level, logic accept, logic reject, logic [23:0] number);
    int position = -1;
    if (level == 1) begin
      foreach (l1_waiting[n]) if (events[l1_waiting[n]].evnum[23:0] == number) position = n;
    end else begin
      foreach (l2_waiting[n]) if (events[l2_waiting[n]].evnum[23:0] == number) position = n;
    end
    if ((accept && reject) || position < 0) begin
      count_expected[level==1?5 : 6]++;
      strobe_cover.sample(level, STROBE_STRAY);
      return;
    end
    for (int n = 0; n < position; n++) begin
      int idx = level == 1 ? l1_waiting.pop_front() : l2_waiting.pop_front();
      events[idx].fate = FATE_LOST;
      count_expected[level==1?3 : 4]++;
      strobe_cover.sample(level, STROBE_LOST);
    end
    begin
      int idx = level == 1 ? l1_waiting.pop_front() : l2_waiting.pop_front();
      strobe_cover.sample(level, STROBE_MATCHED);
      if (level == 1) events[idx].l1_cycle = cycle;
      if (reject) events[idx].fate = FATE_REJECTED;
      else if (level == 1) begin
        events[idx].fate = FATE_WAIT_L2;
        l2_waiting.push_back(idx);
      end else begin
        events[idx].fate = FATE_READOUT;
        readouts_expected.push_back(idx);
      end
    end
  endfunction

  // MODEL INPUT
  function automatic tt_event_input event_input(tt_tb_event ev, tt_config cfg, logic [63:0] word);
    tt_event_input input_data = new();
    input_data.evnum = ev.evnum;
    input_data.cfg = cfg;
    input_data.processed = !word[53];
    input_data.slotted = !word[52];
    for (int j = 0; j < LINKS; j++) begin
      input_data.words[j] = ev.words[j];
      input_data.parity[j] = ev.parity[j];
      input_data.timer_close[j] = ev.timer_close[j];
      input_data.left_out[j] = ev.left_out[j];
    end
    input_data.xchg_status = ev.xstatus;
    return input_data;
  endfunction

  // CONTRIBUTION CHECK
  function automatic void check_contribution(logic [63:0] word);
    tt_tb_event ev;
    tt_event_input input_data;
    tt_config cfg;
    bit allowed;
    longint last_input;
    bit near_timer = 0;
    logic [63:0] mask = ~(64'd1 << 49);
    contributions++;
    while (contrib_next < events.size() && (events[contrib_next].discarded || !events[contrib_next].pretriggered))
    contrib_next++;
    if (contrib_next >= events.size()) begin
      fail($sformatf("contribution %016h without an open event", word));
      return;
    end
    ev = events[contrib_next];
    if (word[23:0] != ev.evnum[23:0]) begin
      fail($sformatf(
           "%s: contribution out of order, expected evnum %0d, seen %0d",
           event_name(
               ev
           ),
           ev.evnum,
           word[23:0]
           ));
      if (!by_evnum.exists(int'(word[23:0]))) return;
      ev = by_evnum[int'(word[23:0])];
      if (ev.contrib_seen) begin
        fail($sformatf("%s: second contribution word", event_name(ev)));
        return;
      end
    end
    contrib_next = ev.index + 1;
    if (verbose) $display("[%0d] contribution %016h", cycle, word);
    ev.contrib_seen = 1;
    ev.contrib = word;
    ev.contrib_cycle = cycle;

    refresh_scheduled();
    cfg = config_for(ev, int'(word[31:24]), allowed);
    if (!allowed)
      fail($sformatf(
           "%s: configuration ID %0d was not in force at the pretrigger (cycle %0d)",
           event_name(
               ev
           ),
           word[31:24],
           ev.pre_cycle
           ));
    if (cfg == null) cfg = commits[commits.size()-1].cfg;
    check_pinned(ev, int'(word[31:24]));

    input_data = event_input(ev, cfg, word);
    begin
      int written = lock_late.write_flag(ev.pre_cycle, ev.evnum, cycle);
      bit surely = lock_early.late_window(ev.pre_cycle) || written == 1;
      bit maybe = lock_late.late_window(ev.pre_cycle) || written == 2;
      input_data.late_commit = surely;
      if (!word[53] && maybe && !surely) begin
        mask[CONTRIB_XCHG_ERROR] = 1'b0;
        xchg_error_open++;
      end
    end
    // An event with no link enabled counts its pretrigger cycle as its last input
    last_input = ev.pre_cycle;
    for (int j = 0; j < LINKS; j++) begin
      if (!cfg.link_enabled(j)) continue;
      if (!ev.closed[j])
        fail($sformatf("%s: contribution before link %0d closed the event", event_name(ev), j));
      else begin
        if (ev.close_cycle[j] > last_input) last_input = ev.close_cycle[j];
        if (ev.timer_close[j]) near_timer = 1;
      end
    end
    ev.ring_last = last_input;
    // A forwarded reference ranks by its position and not by its stream key, so every exchange
    // test takes the model of tracking with imports.
    if (xchg_checks) begin
      tt_xchg_result tracked;
      exchange_result(ev, cfg, word, input_data, last_input, near_timer);
      input_data.cfg = xchg_view(cfg);
      tracked = import_model.run_exchange(input_data, xevents[ev.index]);
      ceded_expected += tracked.ceded;
      sample_ownership(tracked);
      ev.result = tracked;
    end else ev.result = model.run(input_data);
    if (xchg_checks) ring_latency(ev, cfg);
    if (ev.result.candidates > max_candidates) max_candidates = ev.result.candidates;
    contrib_cover.sample(word);
    if (!word[53]) sample_corners(ev, cfg);

    if ((word & mask) !== (ev.result.contrib & mask))
      fail($sformatf(
           "%s: contribution %016h, model %016h (late bit ignored)",
           event_name(
               ev
           ),
           word,
           ev.result.contrib
           ));

    // processed rules
    if (ev.expect_processed && word[53])
      fail($sformatf("%s: not processed although busy_o was low in its pretrigger cycle %0d",
                     event_name(ev), ev.pre_cycle));
    if (ev.expect_slotted && word[52])
      fail($sformatf("%s: no buffer slot although busy_o was low in its pretrigger cycle %0d",
                     event_name(ev), ev.pre_cycle));
    if (!word[53] && ev.pre_cycle <= last_processed_close)
      fail($sformatf(
           "%s: processed while the previous processed event was still open", event_name(ev)));
    if (!word[53]) last_processed_close = last_input;

    // latency and late flag
    ev.latency = int'(cycle - last_input);
    if (ev.latency > max_latency_all) max_latency_all = ev.latency;
    if (ev.result.max_segments <= 32 && ev.latency > max_latency_32) max_latency_32 = ev.latency;
    if (ev.result.max_segments > 32 && ev.latency > FULL_LATENCY_LIMIT)
      fail($sformatf(
           "%s: latency %0d over %0d cycles with %0d segments on a link",
           event_name(
               ev
           ),
           ev.latency,
           FULL_LATENCY_LIMIT,
           ev.result.max_segments
           ));
    if (occupancy_target > 0 && !word[53]) begin
      bit full = 1;
      for (int j = 0; j < LINKS; j++)
      if (cfg.link_enabled(j) && ev.result.received[j] < occupancy_target) full = 0;
      if (full) occupancy_events++;
    end
    if (!(near_timer && (ev.latency - int'(cfg.budget()) <= 1) && (int'(cfg.budget()) - ev.latency <= 1)))
      if (word[49] != (ev.latency > int'(cfg.budget())))
        fail($sformatf(
             "%s: late flag %0d with latency %0d and budget %0d",
             event_name(
                 ev
             ),
             word[49],
             ev.latency,
             cfg.budget()
             ));

    for (int n = 0; n < 7; n++) flagged[n] += int'(word[48+n]);
    count_expected[14] += int'(word[CONTRIB_XCHG_ERROR]);
    count_expected[1] += int'(word[53]);
    count_expected[2] += int'(word[52]);
    count_expected[7] += int'(word[49]);
    count_expected[8] += int'(word[48]);
    foreach (ev.result.qpt[n]) begin
      if (ev.result.qpt[n] == 32767) saturated_positive++;
      if (ev.result.qpt[n] == -32768) saturated_negative++;
    end
    if (results_fd != 0)
      $fwrite(
          results_fd, "ev %0d %0d %0d %0d\n", ev.evnum, ev.latency, word[49], ev.result.max_segments
      );
  endfunction

  // MERGER CHECK
  function automatic void check_merger();
    while (merger_packets.size() > 0) begin
      tt_tb_packet packet = merger_packets[0];
      logic [63:0] header = packet.beats[0];
      tt_tb_event ev;
      int position = -1;
      logic [63:0] prefix[$];
      logic [63:0] suffix[$];
      string problem;
      for (int n = merger_next; n < events.size(); n++)
      if (!events[n].discarded && events[n].pretriggered && events[n].evnum[23:0] == header[23:0]) begin
        position = n;
        break;
      end
      if (position < 0) begin
        fail($sformatf("merger packet with header %016h matches no event", header));
        void'(merger_packets.pop_front());
        continue;
      end
      ev = events[position];
      if (!ev.contrib_seen) return;
      void'(merger_packets.pop_front());
      for (int n = merger_next; n < position; n++)
      if (!events[n].discarded && events[n].pretriggered) begin
        events[n].merger_done = 1;
        dropped_since_header++;
        merger_drops++;
        if (!merger_backpressured)
          fail($sformatf("%s: merger packet missing without backpressure", event_name(events[n])));
      end
      merger_next = position + 1;
      ev.merger_done = 1;
      if (header[61:54] != 8'(dropped_since_header > 255 ? 255 : dropped_since_header))
        fail($sformatf(
             "%s: merger header reports %0d dropped packets, %0d were missing",
             event_name(
                 ev
             ),
             header[61:54],
             dropped_since_header
             ));
      dropped_since_header = 0;
      for (int n = 1; n + 2 < packet.beats.size(); n++) ev.merger_records.push_back(packet.beats[n]);
      header[61:54] = '0;
      packet.beats[0] = header;
      prefix.push_back(ev.result.merger_header);
      suffix.push_back(ev.contrib);
      suffix.push_back(ev.result.merger_summary);
      problem = compare_packet(packet.beats, prefix, ev.result.records, suffix);
      if (problem != "") fail($sformatf("%s: merger packet: %s", event_name(ev), problem));
      else begin
        tracks_matched += ev.result.records.size();
        if (results_fd != 0)
          foreach (ev.result.records[n])
          $fwrite(results_fd, "trk %0d %0d%s\n", ev.evnum, ev.result.qpt[n], ev.result.hits[n]);
      end
    end
  endfunction

  // DAQ CHECK
  function automatic void check_daq();
    while (daq_packets.size() > 0) begin
      tt_tb_packet packet = daq_packets[0];
      logic [63:0] header = packet.beats[0];
      tt_tb_event ev;
      string problem;
      logic [63:0] suffix[$];
      logic [63:0] no_records[$];
      while (readouts_expected.size() > 0 && events[readouts_expected[0]].discarded)
      void'(readouts_expected.pop_front());
      if (readouts_expected.size() == 0) begin
        fail($sformatf("DAQ packet with header %016h without an L2 accept", header));
        void'(daq_packets.pop_front());
        continue;
      end
      ev = events[readouts_expected[0]];
      if (!ev.contrib_seen) return;
      // A disabled link may close the event after its contribution word. The readout carries
      // that link's close errors, so the packet is checked once every link has closed. The
      // header of an event without a slot does not wait for the links.
      if (!ev.contrib[52]) for (int j = 0; j < LINKS; j++) if (!ev.closed[j]) return;
      void'(daq_packets.pop_front());
      void'(readouts_expected.pop_front());
      readouts++;
      ev.daq_done = 1;
      ev.daq_trailer = packet.beats[packet.beats.size()-1];
      if (header[23:0] != ev.evnum[23:0]) begin
        fail($sformatf("%s: DAQ readout out of order, header %016h", event_name(ev), header));
        continue;
      end
      if (ev.contrib[52]) begin
        if (packet.beats.size() != 1 || header !== ev.result.daq_overflow_header)
          fail($sformatf(
               "%s: overflow readout %0d beats, header %016h, expected %016h",
               event_name(
                   ev
               ),
               packet.beats.size(),
               header,
               ev.result.daq_overflow_header
               ));
        continue;
      end
      model.readout(event_input(ev, ev.result.cfg, ev.contrib), ev.result);
      suffix.push_back(ev.result.daq_trailer);
      problem = compare_packet(packet.beats, ev.result.daq_prefix, ev.result.records, suffix);
      if (problem != "") begin
        fail($sformatf("%s: DAQ packet: %s", event_name(ev), problem));
        foreach (ev.result.daq_prefix[n])
        if (n < packet.beats.size() && packet.beats[n] !== ev.result.daq_prefix[n]) begin
          $display("  seen low word %s, high word %s", locate_word(packet.beats[n][31:0]),
                   locate_word(packet.beats[n][63:32]));
          break;
        end
      end
      if (packet.beats.size() >= 32) begin
        real rate = real'(packet.beats.size()) / real'(packet.ready_cycles);
        if (rate < daq_min_rate) daq_min_rate = rate;
        daq_rate_packets++;
        daq_ready_cycles += packet.ready_cycles;
        daq_rate_beats += packet.beats.size();
      end
    end
  endfunction

  // Names the event, link and index that sent a word, to tell stale data from misplaced data.
  function automatic string locate_word(logic [31:0] word);
    string found = "";
    foreach (events[n])
    for (int j = 0; j < LINKS; j++)
    foreach (events[n].words[j][k])
    if (events[n].words[j][k] === word)
      found = {found, $sformatf(" event %0d link %0d word %0d", events[n].evnum, j, k)};
    return found == "" ? "not sent" : found;
  endfunction

  // RESET HANDLING
  function automatic void discard_in_flight();
    foreach (events[n])
    if (events[n].pretriggered && !events[n].discarded) begin
      if (!events[n].contrib_seen || !events[n].merger_done ||
            (events[n].fate != FATE_REJECTED && events[n].fate != FATE_LOST && !events[n].daq_done))
        events[n].discarded = 1;
    end
    for (int j = 0; j < MAX_LINKS; j++) begin
      open_events[j].delete();
      link_queue[j].delete();
      link_hold[j] = 0;
    end
    l1_queue.delete();
    l2_queue.delete();
    l1_waiting.delete();
    l2_waiting.delete();
    readouts_expected.delete();
    merger_packets.delete();
    daq_packets.delete();
    merger_current = null;
    daq_current = null;
    dropped_since_header = 0;
    prev_merger_stalled = 0;
    prev_daq_stalled = 0;
    foreach (count_expected[n]) count_expected[n] = 0;
    merger_drops = 0;
    readouts = 0;
    ceded_expected = 0;
    xevents.delete();
    last_processed_close = -1;
    model.reset();
    reset_configuration();
    lock_early.clear();
    lock_late.clear();
    lock_events.delete();
    lock_open.delete();
    reset_exchange();
  endfunction

  // SEGMENT EXCHANGE
  function automatic tt_xchg_config xchg_view(tt_config cfg);
    tt_xchg_config view = new(LAYERS);
    view.regs = cfg.regs;
    return view;
  endfunction

  function automatic string side_name(int side);
    return side == SIDE_LOWER ? "lower" : "upper";
  endfunction

  // The lanes restart with the block. The neighbour models keep sending.
  function automatic void reset_exchange();
    tt_xchg_config fresh = new(LAYERS);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < LAYERS; i++) begin
        xlanes[s][i] = new(fresh, s, i);
        xin_seen[s][i].delete();
        xout_seen[s][i].delete();
        xout_expected[s][i].delete();
        xout_expected_event[s][i].delete();
        xout_marker_cycle[s][i].delete();
        xout_extra[s][i] = 0;
        xout_header_cycle[s][i] = -1;
        xout_previous_marker[s][i] = -1;
      end
      foreach (xsend_counts[s][n]) xsend_counts[s][n] = 0;
    end
    xin_stepped = -1;
  endfunction

  // NEIGHBOUR MODELS
  // An import is placed on pad row 15, which joins no z-channel, so it can never meet a local
  // segment in a stream, with or without tracking with imports.
  function automatic logic [31:0] import_word(int side);
    int y = side == SIDE_LOWER ? int'(urange(0, 4095)) : -int'(urange(1, 4095));
    logic [31:0] word = make_segment(int'(urange(0, 255)), 15, int'(urange(0, 127)) - 64, y);
    word[12] = 1'b0;
    return word;
  endfunction

  function automatic tt_lane_beat_t lane_beat(logic [31:0] data, logic half, longint offset,
                                              bit bad_parity = 0);
    tt_lane_beat_t beat;
    beat.data = data;
    beat.half = half;
    beat.parity = beat_parity(data, half) ^ bad_parity;
    beat.cycle = offset;
    return beat;
  endfunction

  // One exchange event per lane of a side, as a neighbour whose links send their last word
  // neighbour_last cycles after the pretrigger. Every beat keeps to the forwarding bound of the
  // word it stands for, and the header leaves within three cycles of the pretrigger.
  function automatic void clean_exchange(tt_tb_event ev, int side, int cfg_id, int count = -1);
    int fwd = forward_bound(LAYERS);
    ev.xplanned[side] = 1;
    ev.neighbour_last[side] = int'(urange(16, 60));
    for (int i = 0; i < LAYERS; i++) begin
      int words = count >= 0 ? count : int'(urange(0, edge_segs(LAYERS)));
      int delay = int'(urange(1, fwd));
      bit used[int];
      int port[$];
      ev.xplan[side][i].delete();
      ev.xplan[side][i].push_back(lane_beat(header_word(ev.evnum), 0, urange(0, 3)));
      while (port.size() < words && port.size() < ev.neighbour_last[side] - 5) begin
        int at = int'(urange(4, ev.neighbour_last[side] - 1));
        if (used.exists(at)) continue;
        used[at] = 1;
        port.push_back(at);
      end
      port.sort();
      foreach (port[k])
        ev.xplan[side][i].push_back(lane_beat(import_word(side), 1'(urange(0, 1)), port[k] + delay));
      ev.xplan[side][i].push_back(lane_beat(marker_word(port.size(), 0, 0, 0, 0, cfg_id), 0,
                                            ev.neighbour_last[side] + urange(delay, fwd)));
    end
  endfunction

  // Lanes carry exchange events in event order, so a beat planned before the end of the previous
  // exchange event on its lane waits for it.
  function automatic void plan_neighbours(tt_tb_event ev, longint pre);
    for (int s = 0; s < 2; s++) begin
      if (!neighbour_on[s]) continue;
      if (!ev.xplanned[s]) clean_exchange(ev, s, commits[commits.size()-1].cfg.cfg_id());
      for (int i = 0; i < LAYERS; i++)
        foreach (ev.xplan[s][i][n]) begin
          tt_lane_beat_t beat = ev.xplan[s][i][n];
          beat.cycle += pre;
          if (beat.cycle <= xin_last_planned[s][i]) begin
            beat.cycle = xin_last_planned[s][i] + 1;
            ev.xdelayed = 1;
          end
          xin_last_planned[s][i] = beat.cycle;
          xin_queue[s][i].push_back(beat);
        end
    end
  endfunction

  // Driven a little after the falling edge, so a beat planned for the cycle of the pretrigger that
  // the same edge drives is already in the queue.
  always @(negedge clk_i) begin
    #0.25;
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LAYERS; i++) begin
        xin_valid[s][i]  = 1'b0;
        xin_data[s][i]   = $urandom;
        xin_half[s][i]   = 1'($urandom);
        xin_parity[s][i] = 1'($urandom);
        if (xin_queue[s][i].size() > 0 && xin_queue[s][i][0].cycle <= cycle) begin
          automatic tt_lane_beat_t beat = xin_queue[s][i].pop_front();
          xin_valid[s][i]  = 1'b1;
          xin_data[s][i]   = beat.data;
          xin_half[s][i]   = beat.half;
          xin_parity[s][i] = beat.parity;
        end
      end
  end

  // LANE MONITORS
  // The monitor already runs at the second edge after the reset pin rises, where the block leaves
  // reset. The neighbour models keep sending, and the block ignores a beat at that edge.
  function automatic void monitor_exchange();
    if (xin_stepped < 0) xin_stepped = cycle - 1;
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LAYERS; i++) begin
        if (xin_valid[s][i] && !xin_ignored)
          xin_seen[s][i].push_back('{xin_data[s][i], xin_half[s][i], xin_parity[s][i], cycle});
        if (xout_valid[s][i])
          xout_seen[s][i].push_back('{xout_data[s][i], xout_half[s][i], xout_parity[s][i], cycle});
      end
    compare_xout();
  endfunction

  // Each earlier exchange event still queued on the lane at the pretrigger may add two cycles, and
  // one earlier processed event with the output enabled its data beats as well.
  function automatic int queued_ahead(int side, int layer, tt_tb_event ev);
    int extra = 0;
    bit data_ahead = 0;
    foreach (xout_marker_cycle[side][layer][k])
      if (k < ev.index && xout_marker_cycle[side][layer][k] >= ev.pre_cycle) begin
        extra += 2;
        if (xout_model[side].exists(k) && xout_model[side][k].sent > 0) data_ahead = 1;
      end
    return extra + (data_ahead ? edge_segs(LAYERS) : 0);
  endfunction

  function automatic void compare_xout();
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LAYERS; i++)
        while (xout_seen[s][i].size() > 0 && xout_expected[s][i].size() > 0) begin
          tt_lane_beat_t seen = xout_seen[s][i].pop_front();
          tt_xchg_beat_t want = xout_expected[s][i].pop_front();
          tt_tb_event ev = events[xout_expected_event[s][i].pop_front()];
          string kind = want.link >= 0 ? "data beat" : want.data[31] ? "marker" : "header";
          string where = $sformatf("%s: %s output lane %0d, %s", event_name(ev), side_name(s), i, kind);
          longint bound;
          if (want.link < 0 && !want.data[31]) xout_extra[s][i] = queued_ahead(s, i, ev);
          bound = want.latest + xout_extra[s][i];
          // An event pretriggered against busy can find a processed event still open on the lane.
          // Its header then follows that marker, and a marker without data follows its header.
          if (want.link < 0 && !want.data[31] && xout_previous_marker[s][i] + 3 > bound)
            bound = xout_previous_marker[s][i] + 3;
          if (want.link < 0 && want.data[31] && want.data[7:0] == 0 && xout_header_cycle[s][i] + 2 > bound)
            bound = xout_header_cycle[s][i] + 2;
          if ({seen.data, seen.half, seen.parity} !== {want.data, want.half, want.parity})
            fail($sformatf("%s: word %08h half %0d parity %0d in cycle %0d, expected %08h half %0d parity %0d",
                           where, seen.data, seen.half, seen.parity, seen.cycle, want.data, want.half,
                           want.parity));
          if (seen.cycle > bound)
            fail($sformatf("%s: sent in cycle %0d, bound %0d (%0d cycles for the lane's queue)", where,
                           seen.cycle, bound, bound - want.latest));
          if (want.link >= 0 && seen.cycle <= ev.word_cycles[want.link][want.index])
            fail($sformatf("%s: sent in cycle %0d, before its word of link %0d left the port in cycle %0d",
                           where, seen.cycle, want.link, ev.word_cycles[want.link][want.index]));
          xout_compared++;
          ev.xsent[s][i].push_back(seen);
          if (want.link < 0 && !want.data[31]) xout_header_cycle[s][i] = seen.cycle;
          if (want.link < 0 && want.data[31]) begin
            xout_marker_cycle[s][i][ev.index] = seen.cycle;
            xout_previous_marker[s][i] = seen.cycle;
          end
        end
  endfunction

  // Steps the receiver lanes of the model up to limit, or until every awaited event has closed
  function automatic void step_lanes(longint limit, bit until_closed);
    while (xin_stepped < limit) begin
      if (until_closed) begin
        bit open = 0;
        for (int s = 0; s < 2; s++)
          for (int i = 0; i < LAYERS; i++)
            if (xlanes[s][i].awaiting || xlanes[s][i].upcoming.size() > 0) open = 1;
        if (!open) break;
      end
      xin_stepped++;
      for (int s = 0; s < 2; s++)
        for (int i = 0; i < LAYERS; i++) begin
          tt_xchg_beat_t beat;
          bit valid = xin_seen[s][i].size() > 0 && xin_seen[s][i][0].cycle == xin_stepped;
          beat.link = -1;
          beat.index = -1;
          beat.latest = xin_stepped;
          if (valid) begin
            tt_lane_beat_t seen = xin_seen[s][i].pop_front();
            beat.data = seen.data;
            beat.half = seen.half;
            beat.parity = seen.parity;
          end
          xlanes[s][i].step(xin_stepped, valid, beat);
        end
    end
  endfunction

  // EXCHANGE RESULT OF AN EVENT
  // The beats both outputs must send, the words they leave out of tracking here, and the closes of
  // the receiver lanes, which count as inputs of the event for the late flag.
  function automatic void exchange_result(tt_tb_event ev, tt_config cfg, logic [63:0] word,
                                          tt_event_input input_data, inout longint last_input,
                                          inout bit near_timer);
    tt_xchg_config view = xchg_view(cfg);
    bit processed = !word[53];
    tt_xchg_port_t port[$];
    tt_xchg_output out[2];
    tt_xchg_event xev = new();
    longint closed = ev.pre_cycle;

    for (int j = 0; j < LINKS; j++) begin
      foreach (ev.words[j][n]) port.push_back('{j, ev.word_cycles[j][n], ev.words[j][n], ev.parity[j][n]});
      if (cfg.link_enabled(j) && ev.closed[j] && ev.close_cycle[j] + ev.timer_close[j] > closed)
        closed = ev.close_cycle[j] + longint'(ev.timer_close[j]);
    end

    // Outputs
    for (int s = 0; s < 2; s++) begin
      out[s] = send(view, SEGS_PER_LINK, s, ev.evnum, processed, ev.pre_cycle, closed, port);
      xout_model[s][ev.index] = out[s];
      xev.out[s] = out[s];
      for (int i = 0; i < LAYERS; i++)
        foreach (out[s].lanes[i][b]) begin
          xout_expected[s][i].push_back(out[s].lanes[i][b]);
          xout_expected_event[s][i].push_back(ev.index);
        end
      xsend_counts[s][0] += out[s].sent;
      xsend_counts[s][1] += out[s].left_truncated;
      xsend_counts[s][2] += out[s].left_deadline;
      foreach (out[s].cut[n]) ev.left_out[out[s].cut[n].link][out[s].cut[n].index] = 1;
      xchg_send_cover.sample(out[s].left_truncated > 0, out[s].closed_at_deadline);
    end

    // Inputs
    if (processed) begin
      for (int s = 0; s < 2; s++)
        if (view.input_enabled(s))
          for (int i = 0; i < LAYERS; i++) begin
            xlanes[s][i].cfg = view;
            xlanes[s][i].await_event(ev.evnum, ev.pre_cycle, EVENTS, cfg.cfg_id());
          end
      step_lanes(cycle, 1);
    end
    for (int s = 0; s < 2; s++) begin
      tt_xchg_closed_t closes[$];
      if (processed && view.input_enabled(s))
        for (int i = 0; i < LAYERS; i++) begin
          tt_xchg_lane lane = xlanes[s][i];
          tt_xchg_closed_t last;
          if (lane.awaiting || lane.upcoming.size() > 0 || lane.closed.size() == 0) begin
            fail($sformatf("%s: contribution before %s input lane %0d closed the event", event_name(ev),
                           side_name(s), i));
            lane.upcoming.delete();
            lane.awaiting = 0;
            continue;
          end
          last = lane.closed[lane.closed.size()-1];
          closes.push_back(last);
          take_imports(lane, ev.evnum, xev.imports[s][i]);
          xlane_status[s][i][ev.index] = last.status;
          xchg_close_cover.sample(last.status);
          if (last.cycle > last_input) last_input = last.cycle;
          if (last.status.timeout) near_timer = 1;
        end
      ev.xstatus[s] = side_status(view, s, processed, closes, out[s]);
      xev.closes[s] = closes;
    end
    xevents[ev.index] = xev;
    input_data.xchg_status = ev.xstatus;
    for (int j = 0; j < LINKS; j++) input_data.left_out[j] = ev.left_out[j];
  endfunction

  // Imports of one event leave the lane's list as the event takes them
  function automatic void take_imports(tt_xchg_lane lane, int unsigned evnum,
                                       ref tt_xchg_import_t taken[$]);
    tt_xchg_import_t rest[$];
    foreach (lane.imports[n])
      if (lane.imports[n].evnum == evnum) taken.push_back(lane.imports[n]);
      else rest.push_back(lane.imports[n]);
    lane.imports = rest;
  endfunction

  // Latency from the last link word of the event here or in a neighbour model, with the beats
  // of the models inside their forwarding bound
  function automatic void ring_latency(tt_tb_event ev, tt_config cfg);
    tt_xchg_config view = xchg_view(cfg);
    if (ev.contrib[53] || ev.result.max_segments > 32) return;
    for (int s = 0; s < 2; s++) begin
      if (!view.input_enabled(s) || !neighbour_on[s]) continue;
      if (ev.neighbour_last[s] < 0 || ev.xdelayed) return;
      if (ev.pre_cycle + ev.neighbour_last[s] > ev.ring_last) ev.ring_last = ev.pre_cycle + ev.neighbour_last[s];
    end
    ring_latency_checked++;
    if (int'(ev.contrib_cycle - ev.ring_last) > max_ring_latency)
      max_ring_latency = int'(ev.contrib_cycle - ev.ring_last);
  endfunction

  // Counters of both sides, and every lane beat accounted for
  task automatic check_exchange();
    step_lanes(cycle, 0);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < LAYERS; i++) begin
        if (xout_seen[s][i].size() > 0)
          fail($sformatf("%s output lane %0d sent %0d beats that no event accounts for, the first %08h in cycle %0d",
                         side_name(s), i, xout_seen[s][i].size(), xout_seen[s][i][0].data,
                         xout_seen[s][i][0].cycle));
        if (xout_expected[s][i].size() > 0)
          fail($sformatf("%s: %s output lane %0d did not send %0d beats, the first %08h",
                         event_name(events[xout_expected_event[s][i][0]]), side_name(s), i,
                         xout_expected[s][i].size(), xout_expected[s][i][0].data));
      end
      for (int n = 0; n < XCHG_SIDE_COUNTERS; n++) begin
        logic [31:0] value;
        int unsigned expected = 0;
        if (n >= XCNT_SENT && n <= XCNT_LEFT_DEADLINE) expected = xsend_counts[s][n-XCNT_SENT];
        else for (int i = 0; i < LAYERS; i++) expected += xlanes[s][i].counters[n];
        apb_read(ADDR_XCHG_COUNTERS + 64 * s + 4 * n, value);
        if (value != expected)
          fail($sformatf("%s exchange counter %0d reads %0d, expected %0d", side_name(s), n, value, expected));
      end
    end
    $display("SUMMARY exchange sent=%0d/%0d truncated=%0d/%0d after_deadline=%0d/%0d beats_compared=%0d xchg_error=%0d",
             xsend_counts[0][0], xsend_counts[1][0], xsend_counts[0][1], xsend_counts[1][1],
             xsend_counts[0][2], xsend_counts[1][2], xout_compared, flagged[6]);
  endtask

  // APB MONITOR
  // Events end at the ports when their contribution word has left and every link has closed them
  function automatic void update_lock_releases();
    int still_open[$];
    foreach (lock_open[n]) begin
      tt_tb_event ev = lock_events[lock_open[n]];
      longint last = ev.contrib_cycle;
      bit done = ev.contrib_seen;
      for (int j = 0; j < LINKS && done; j++) begin
        if (!ev.closed[j]) done = 0;
        else if (ev.close_cycle[j] > last) last = ev.close_cycle[j];
      end
      if (done) begin
        lock_early.release_event(lock_open[n], last);
        lock_late.release_event(lock_open[n], last);
      end else still_open.push_back(lock_open[n]);
    end
    lock_open = still_open;
  endfunction

  // Content of a banked register or table entry. Between a swap and its copy the shadow still holds
  // the bank that was active before the last commit.
  function automatic bit shadow_content_ok(int unsigned addr, logic [31:0] data, longint at,
                                           output logic [31:0] expected);
    bit stale_early = lock_early.stale(at);
    bit stale_late = lock_late.stale(at);
    bit old_ok = 0;
    expected = shadow.read(addr);
    for (int k = commits.size() - 3; k <= commits.size() - 2; k++)
    if (k >= 0 && commits[k].cfg.read(addr) == data) begin
      old_ok = 1;
      if (stale_early && stale_late) expected = commits[k].cfg.read(addr);
    end
    if (stale_early && stale_late) return old_ok;
    if (stale_early || stale_late) return old_ok || data == expected;
    return data == expected;
  endfunction

  // Read data that does not change with traffic. Returns 0 when the address holds live state.
  function automatic bit read_expected(int unsigned addr, longint first, logic [31:0] data,
                                       output logic [31:0] expected, output bit ok);
    int unsigned a = addr & 32'hFFFC;
    ok = 1;
    expected = 'x;
    case (access_kind(a, exchange_map))
      ACCESS_DIRECT: begin
        if (a == ADDR_ID) expected = ID_VALUE;
        else if (a == ADDR_BUILD || a == ADDR_VERSION) begin
          ok = identity_ok(a, data, expected);
          return 1;
        end else if (a == ADDR_COMMIT || a == ADDR_CNT_CLEAR) expected = '0;
        else if (a == ADDR_THRESH) expected = thresh_reg;
        else if (a == ADDR_COMMIT_AT) expected = commit_at_reg;
        else if (a >= ADDR_LINK_COUNTERS && a < ADDR_XCHG_COUNTERS && (a - ADDR_LINK_COUNTERS) / 32 >= LINKS)
          expected = '0;
        // Nothing moves the exchange counters or the ceded-track counter until the lanes are in the
        // top level.
        else if (a >= ADDR_XCHG_COUNTERS || a == ADDR_EVENT_COUNTERS + 4 * 12) begin
          if (xchg_checks) return 0;
          expected = '0;
        end
        else return 0;
        ok = data == expected;
      end
      ACCESS_BANKED: ok = shadow_content_ok(a, data, first, expected);
      ACCESS_TABLE: ok = shadow_content_ok(a, data, first + 1, expected);
      default: return 0;
    endcase
    return 1;
  endfunction

  function automatic void apb_complete();
    longint first = apb_setup + 1;
    int unsigned addr = 32'(apb_addr_seen);
    tt_access_e kind = access_kind(addr, exchange_map);
    longint least = access_waits(addr);
    longint most = least;
    bit refused = 0;  // banked write while a scheduled commit is pending
    bit refusal_open = 0;
    string what = $sformatf("%s with setup in cycle %0d (seed %s)",
                            access_name(addr, apb_write_seen, exchange_map), apb_setup, seed_name);
    if (apb_write_seen && (kind == ACCESS_BANKED || kind == ACCESS_TABLE)) begin
      int early = lock_early.pending(first, 1);
      int late = lock_late.pending(first, 1);
      refused = early == 1 && late == 1;
      refusal_open = !refused && (early != 0 || late != 0);
    end
    if (access_held(addr, apb_write_seen, exchange_map) && !refused && !(refusal_open && pslverr)) begin
      update_lock_releases();
      least += lock_early.held(first);
      most += lock_late.held(first);
      if (least > access_waits(addr)) apb_held_writes++;
    end
    if (apb_waits < least || apb_waits > most) begin
      if (least >= LOCK_NEVER)
        fail($sformatf("%s: completed after %0d wait states while an event of the shadow bank was in flight",
                       what, apb_waits));
      else if (least == most) fail($sformatf("%s: %0d wait states, expected %0d", what, apb_waits, least));
      else if (most >= LOCK_NEVER)
        fail($sformatf("%s: %0d wait states, expected at least %0d", what, apb_waits, least));
      else fail($sformatf("%s: %0d wait states, expected %0d to %0d", what, apb_waits, least, most));
    end
    if (!refusal_open && pslverr != (kind == ACCESS_UNMAPPED || refused)) begin
      string reason = "";
      if (refused) reason = " while a scheduled commit was pending";
      fail($sformatf("%s: PSLVERR %0d in the access cycle%s", what, pslverr, reason));
    end
    if (refused) apb_refused_writes++;
    if (!apb_write_seen && !pslverr) begin
      logic [31:0] expected;
      bit ok;
      if (read_expected(addr, first, prdata, expected, ok) && !ok)
        fail($sformatf("%s: PRDATA %08h, expected %08h", what, prdata, expected));
    end
    if (apb_write_seen && !pslverr && addr == ADDR_COMMIT && apb_wdata_seen[0]) begin
      lock_early.add_commit(cycle);
      lock_late.add_commit(cycle);
    end
    if (apb_write_seen && !pslverr && exchange_map && addr == ADDR_COMMIT_AT) begin
      lock_early.add_scheduled(cycle, apb_wdata_seen[23:0]);
      lock_late.add_scheduled(cycle, apb_wdata_seen[23:0]);
      if (lock_late.late_write[lock_late.requests.size()-1]) late_writes++;
    end
    apb_classes[int'(kind)][apb_write_seen]++;
    apb_transfers++;
    apb_last_done = cycle;
    apb_open = 0;
  endfunction

  // Wait states are counted from the cycle after the setup phase. A transfer that was under way in
  // reset counts the first cycle after reset as its setup phase.
  function automatic void apb_monitor(bit block_in_reset);
    // The first edge is left out, as for the outputs. A flop whose reset net starts at zero from the
    // random initial values sees no falling edge, so it takes the reset only at that clock edge.
    if (block_in_reset) begin
      if (cycle > 0 && pready) fail($sformatf("PREADY high during reset (PSEL %0d, PENABLE %0d)", psel, penable));
      apb_open = 0;
      apb_across_reset = psel;
      return;
    end
    if (!psel) begin
      apb_open = 0;
      apb_across_reset = 0;
      return;
    end
    if (!apb_open) begin
      if (penable && !apb_across_reset) return;
      apb_open = 1;
      apb_setup = cycle;
      apb_waits = 0;
      apb_write_seen = pwrite;
      apb_addr_seen = paddr;
      apb_wdata_seen = pwdata;
      if (apb_across_reset) apb_after_reset++;
      else if (cycle == apb_last_done + 1) apb_back_to_back++;
      apb_across_reset = 0;
      if (!penable) return;
      if (pready) fail($sformatf("%s completed in the first cycle after reset, which counts as its setup phase",
                                 access_name(32'(paddr), pwrite, exchange_map)));
      return;
    end
    if (!penable) begin
      fail($sformatf("%s: PENABLE low after the setup phase",
                     access_name(32'(apb_addr_seen), apb_write_seen, exchange_map)));
      return;
    end
    if (pready) apb_complete();
    else apb_waits++;
  endfunction

  // MONITOR
  always @(posedge clk_i) begin
    bit block_in_reset;
    block_in_reset = in_reset || !rst_ni;
    if (!rst_ni) begin
      if (!in_reset && verbose) $display("[%0d] reset", cycle);
      if (!in_reset) discard_in_flight();
      in_reset = 1;
      release_edges = 0;
    end else if (in_reset) begin
      release_edges++;
      if (release_edges == 2) in_reset = 0;
    end

    xin_ignored = block_in_reset;
    if (in_reset) begin
      if (cycle > 0 && (!busy || contrib_valid || merger_tvalid || daq_tvalid) && !rst_ni)
        fail("outputs not at their reset values during reset");
    end else begin
      monitor_cycle();
    end
    apb_monitor(block_in_reset);

    if (psel && penable && pready) begin
      apb_rdata  = prdata;
      apb_slverr = pslverr;
      apb_cycle  = cycle;
      ->apb_done;
    end

    if (cycle >= watchdog_cycles) $fatal(1, "watchdog: %0d cycles in test %s", cycle, test_name);
    cycle++;
  end

  function automatic void monitor_cycle();
    // pretrigger first, then strobes
    if (pretrigger) begin
      tt_tb_event ev;
      if (!by_evnum.exists(int'(pretrigger_evnum))) begin
        ev = new(events.size(), int'(pretrigger_evnum));
        events.push_back(ev);
        by_evnum[int'(pretrigger_evnum)] = ev;
      end
      ev = by_evnum[int'(pretrigger_evnum)];
      for (int n = ev.index - 1; n >= 0 && !events[n].pretriggered && !events[n].discarded; n--)
      events[n].discarded = 1;
      ev.pretriggered = 1;
      ev.pre_cycle = cycle;
      // busy_o covers the front end, the banks and the slot threshold, so a pretrigger that sees
      // it low is processed, and gets a slot unless SLOT_THRESH is zero.
      ev.busy_seen = busy;
      ev.expect_processed = !busy;
      ev.expect_slotted = !busy && thresh_reg[5:0] != 0;
      timers_at(cycle, ev.timeout_value, ev.limit_value);
      for (int j = 0; j < LINKS; j++) begin
        open_events[j].push_back(ev.index);
        if (open_events[j].size() == 1) begin
          became[j] = cycle;
          last_word[j] = cycle;
        end
      end
      l1_waiting.push_back(ev.index);
      lock_early.add_pretrigger(cycle, pretrigger_evnum);
      lock_late.add_pretrigger(cycle, pretrigger_evnum);
      lock_open.push_back(lock_early.add_event(cycle + 1));
      void'(lock_late.add_event(cycle + 1));
      lock_events.push_back(ev);
      count_expected[0]++;
      if (verbose) $display("[%0d] pretrigger %0d busy %0d", cycle, ev.evnum, busy);
    end
    sample_commit();
    if (l1a || l1r) match_strobe(1, l1a, l1r, l1_evnum);
    if (l2a || l2r) match_strobe(2, l2a, l2r, l2_evnum);
    if (verbose && (l1a || l1r)) $display("[%0d] L1 %0d%0d %0d", cycle, l1a, l1r, l1_evnum);
    if (verbose && (l2a || l2r)) $display("[%0d] L2 %0d%0d %0d", cycle, l2a, l2r, l2_evnum);

    // link words and timers
    for (int j = 0; j < LINKS; j++) begin
      if (link_valid[j]) begin
        if (open_events[j].size() == 0) begin
          if (!stray_words_expected) fail($sformatf("stray word on link %0d", j));
        end else begin
          tt_tb_event ev = events[open_events[j][0]];
          ev.words[j].push_back(link_data[j]);
          ev.parity[j].push_back(link_parity[j]);
          ev.word_cycles[j].push_back(cycle);
          last_word[j] = cycle;
          if (is_marker(link_data[j])) close_link(j, cycle, 0);
        end
      end
      while (open_events[j].size() > 0 && link_expiry(j) <= cycle) close_link(j, link_expiry(j), 1);
      expiry[j] = link_expiry(j);
    end

    if (xchg_checks) monitor_exchange();

    // outputs
    if (contrib_valid) begin
      check_contribution(contrib_data);
      last_output_cycle = cycle;
    end
    if (prev_merger_stalled && {merger_tvalid, merger_tlast, merger_tdata} !== {1'b1, prev_merger_beat})
      fail("merger stream changed TDATA or TLAST, or dropped TVALID, while stalled");
    if (prev_daq_stalled && {daq_tvalid, daq_tlast, daq_tdata} !== {1'b1, prev_daq_beat})
      fail("DAQ stream changed TDATA or TLAST, or dropped TVALID, while stalled");
    prev_merger_stalled = merger_tvalid && !merger_tready;
    prev_merger_beat = {merger_tlast, merger_tdata};
    prev_daq_stalled = daq_tvalid && !daq_tready;
    prev_daq_beat = {daq_tlast, daq_tdata};
    if (!merger_tready && merger_tvalid) merger_backpressured = 1;
    if (merger_tvalid && merger_tready) begin
      if (merger_current == null) begin
        merger_current = new();
        merger_current.first_cycle = cycle;
        merger_cover.sample(merger_tdata[61:54]);
      end
      merger_current.beats.push_back(merger_tdata);
      if (merger_current.beats.size() > 1 &&
          merger_current.beats.size() - 1 <= int'(merger_current.beats[0][53:44]))
        saturation_cover.sample(merger_tdata[61:46]);
      last_output_cycle = cycle;
      if (merger_tlast) begin
        merger_current.last_cycle = cycle;
        merger_packets.push_back(merger_current);
        merger_current = null;
      end
    end
    if (daq_tvalid && daq_tready) begin
      if (daq_budget > 0) daq_budget--;
      if (daq_current == null) begin
        daq_current = new();
        daq_current.first_cycle = cycle;
        daq_current.ready_cycles = 0;
        daq_cover.sample({daq_tdata[61:60], daq_tlast});
      end
      daq_current.beats.push_back(daq_tdata);
      daq_current.ready_cycles++;
      last_output_cycle = cycle;
      if (daq_tlast) begin
        daq_current.last_cycle = cycle;
        daq_packets.push_back(daq_current);
        daq_current = null;
      end
    end else if (daq_tready && daq_current != null) daq_current.ready_cycles++;
    check_merger();
    check_daq();
  endfunction

  // DRIVERS
  always @(negedge clk_i) begin
    merger_tready <= !merger_stall && chance(knobs.merger_ready_percent);
    daq_tready <= daq_budget != 0 && chance(knobs.daq_ready_percent);
    drive_links();
    drive_strobes();
  end

  function automatic void drive_links();
    for (int j = 0; j < LINKS; j++) begin
      tt_link_item_t item;
      link_valid[j]  = 1'b0;
      link_data[j]   = $urandom;
      link_parity[j] = 1'($urandom);
      if (in_reset || link_queue[j].size() == 0) continue;
      if (link_hold[j] > 0) begin
        link_hold[j]--;
        continue;
      end
      item = link_queue[j][0];
      // Pinned words go out in their cycle, next to a timer expiry too
      if (item.pin == 0 && expiry[j] != NEVER && cycle >= expiry[j] - GUARD && cycle <= expiry[j] + GUARD)
        continue;
      if (item.pin > 0) begin
        tt_tb_event owner = events[item.event_index];
        if (!owner.pretriggered || cycle < owner.pre_cycle + item.pin) continue;
        if (cycle != owner.pre_cycle + item.pin)
          fail($sformatf("%s: word pinned to cycle %0d on link %0d sent in cycle %0d", event_name(owner),
                         owner.pre_cycle + item.pin, j, cycle));
      end
      if (is_marker(
              item.data
          ) && item.event_index == pinned_marker_event && cycle < pinned_marker_cycle)
        continue;
      if (is_marker(
              item.data
          ) && item.event_index == pinned_marker_event && cycle == pinned_marker_cycle)
        commit_on_marker++;
      void'(link_queue[j].pop_front());
      link_valid[j]  = 1'b1;
      link_data[j]   = item.data;
      link_parity[j] = item.parity;
      if (link_queue[j].size() > 0) link_hold[j] = link_queue[j][0].gap;
    end
  endfunction

  function automatic void drive_strobes();
    l1a = 0;
    l1r = 0;
    l2a = 0;
    l2r = 0;
    l1_evnum = 24'($urandom);
    l2_evnum = 24'($urandom);
    if (in_reset) return;
    while (l1_queue.size() > 0 && l1_queue[0].kind == STROBE_SKIP && l1_queue[0].earliest <= cycle)
    void'(l1_queue.pop_front());
    if (l1_queue.size() > 0 && l1_queue[0].earliest <= cycle) begin
      tt_strobe_item_t item = l1_queue.pop_front();
      tt_tb_event ev = events[item.event_index];
      l1_evnum = ev.evnum[23:0];
      l1a = item.kind == STROBE_ACCEPT;
      l1r = item.kind == STROBE_REJECT;
      if (item.kind == STROBE_ACCEPT && ev.l2_plan != STROBE_NONE) begin
        tt_strobe_item_t next;
        next.event_index = item.event_index;
        next.kind = ev.l2_plan;
        // L2 never shares a cycle with the L1 accept of its own event.
        next.earliest = cycle + (ev.l2_delay > 0 ? ev.l2_delay : 1);
        l2_queue.push_back(next);
      end
    end else if (chance(knobs.stray_percent)) begin
      l1_evnum = 24'hF00000 | 24'($urandom % 4096);
      l1a = 1;
      l1r = chance(50);
    end
    if (l2_hold) return;
    while (l2_queue.size() > 0 && l2_queue[0].kind == STROBE_SKIP && l2_queue[0].earliest <= cycle)
    void'(l2_queue.pop_front());
    if (l2_queue.size() > 0 && l2_queue[0].earliest <= cycle) begin
      tt_strobe_item_t item = l2_queue.pop_front();
      l2_evnum = events[item.event_index].evnum[23:0];
      l2a = item.kind == STROBE_ACCEPT;
      l2r = item.kind == STROBE_REJECT;
    end else if (chance(knobs.stray_percent)) begin
      l2_evnum = 24'hF00000 | 24'($urandom % 4096);
      l2r = 1;
      l2a = chance(50);
    end
  endfunction

  // APB MASTER
  task automatic apb_access(input bit write, input int unsigned addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit slverr,
                            input longint setup_cycle = -1);
    apb_lock.get();
    @(negedge clk_i);
    while (cycle < setup_cycle) @(negedge clk_i);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = 16'(addr);
    pwdata = data;
    @(negedge clk_i);
    penable = 1;
    @(apb_done);
    rdata  = apb_rdata;
    slverr = apb_slverr;
    if (write && (!slverr || access_kind(addr, exchange_map) == ACCESS_UNMAPPED)) note_write(addr, data, apb_cycle);
    @(negedge clk_i);
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 16'($urandom);
    pwdata = $urandom;
    apb_lock.put();
  endtask

  // Only writes that wait for the shadow show that it was free, unmapped table writes included.
  // Refused writes are left out, as they change nothing. A scheduled commit that has not
  // met its number when the next COMMIT or COMMIT_AT write lands is cancelled. Banked writes are
  // refused while it is pending, so the request that replaces it carries the same settings.
  function automatic void note_write(int unsigned addr, logic [31:0] data, longint at);
    if (access_held(addr, 1, exchange_map)) begin
      shadow.write(addr, data);
      if (!commits[commits.size()-1].settled_known) begin
        commits[commits.size()-1].settled = at;
        commits[commits.size()-1].settled_known = 1;
      end
    end else if ((addr == ADDR_COMMIT && data[0]) || (exchange_map && addr == ADDR_COMMIT_AT)) begin
      tt_tb_commit c = new();
      tt_tb_commit last = commits[commits.size()-1];
      if (verbose) $display("[%0d] commit of configuration %0d, scheduled %0d at event %0d", at,
                            shadow.cfg_id(), addr == ADDR_COMMIT_AT, data[23:0]);
      if (commits.size() > 1 && last.scheduled && lock_early.ready[last.request] >= LOCK_NEVER)
        void'(commits.pop_back());
      c.cfg = shadow.copy();
      c.done = at;
      c.settled_known = 0;
      c.request = lock_early.requests.size() - 1;
      if (addr == ADDR_COMMIT_AT) begin
        c.scheduled = 1;
        c.done = LOCK_NEVER;
        commit_at_reg = data & 32'hFF_FFFF;
      end
      commits.push_back(c);
    end else if (addr == ADDR_THRESH) thresh_reg = data & 32'h7F3F;
  endfunction

  task automatic apb_write(int unsigned addr, logic [31:0] data, longint setup_cycle = -1);
    logic [31:0] rdata;
    bit slverr;
    apb_access(1, addr, data, rdata, slverr, setup_cycle);
    if (slverr) fail($sformatf("PSLVERR on a write to %04h", addr));
  endtask

  task automatic apb_read(int unsigned addr, output logic [31:0] rdata);
    bit slverr;
    apb_access(0, addr, 0, rdata, slverr);
    if (slverr) fail($sformatf("PSLVERR on a read of %04h", addr));
  endtask

  // Transfers without an idle cycle, each setup phase in the cycle after the previous access cycle
  task automatic apb_burst(tt_apb_item_t items[$], output logic [31:0] rdata[$], output bit slverr[$],
                           output longint done[$], input longint setup_cycle = -1);
    rdata.delete();
    slverr.delete();
    done.delete();
    apb_lock.get();
    @(negedge clk_i);
    while (cycle < setup_cycle) @(negedge clk_i);
    foreach (items[n]) begin
      psel = 1;
      penable = 0;
      pwrite = items[n].write;
      paddr = 16'(items[n].addr);
      pwdata = items[n].data;
      @(negedge clk_i);
      penable = 1;
      @(apb_done);
      rdata.push_back(apb_rdata);
      slverr.push_back(apb_slverr);
      done.push_back(apb_cycle);
      if (items[n].write && (!apb_slverr || access_kind(items[n].addr, exchange_map) == ACCESS_UNMAPPED))
        note_write(items[n].addr, items[n].data, apb_cycle);
      @(negedge clk_i);
    end
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 16'($urandom);
    pwdata = $urandom;
    apb_lock.put();
  endtask

  task automatic configure(tt_apb_write_t writes[$], longint commit_setup = -1);
    foreach (writes[n]) apb_write(writes[n].addr, writes[n].data);
    apb_write(ADDR_COMMIT, 1, commit_setup);
  endtask

  function automatic int take_cfg_id();
    next_cfg_id = next_cfg_id % 255 + 1;
    return next_cfg_id;
  endfunction

  task automatic generated_config(int unsigned link_enable = 32'hFFFF);
    tt_apb_write_t writes[$];
    generator.make_config(writes, take_cfg_id(), link_enable, knobs.saturate_pt);
    configure(writes);
  endtask

  // EVENT ISSUE
  function automatic bit settled(tt_tb_event ev);
    if (ev.discarded) return 1;
    if (!ev.pretriggered || !ev.contrib_seen) return 0;
    if (ev.fate == FATE_REJECTED || ev.fate == FATE_LOST) return 1;
    if (ev.fate != FATE_READOUT || !ev.daq_done) return 0;
    // The readout of an event without a slot can leave before its links close
    for (int j = 0; j < LINKS; j++) if (!ev.closed[j]) return 0;
    return 1;
  endfunction

  // Events that still hold a queue entry, as far as the testbench can tell.
  function automatic int in_flight();
    int n = 0;
    while (oldest_unsettled < events.size() && settled(
        events[oldest_unsettled]
    ))
    oldest_unsettled++;
    for (int i = oldest_unsettled; i < events.size(); i++)
    if (events[i].pretriggered && !settled(events[i])) n++;
    return n;
  endfunction

  function automatic tt_tb_event new_event();
    tt_tb_event ev = new(events.size(), next_evnum);
    next_evnum = (next_evnum + 1 + (chance(10) ? int'(urange(1, 5)) : 0)) & 24'hFFFFFF;
    events.push_back(ev);
    by_evnum[ev.evnum] = ev;
    ev.l1_plan = chance(knobs.l1_skip_percent) ? STROBE_SKIP :
        chance(knobs.l1_accept_percent) ? STROBE_ACCEPT : STROBE_REJECT;
    ev.l2_plan = chance(knobs.l2_skip_percent) ? STROBE_SKIP :
        chance(knobs.l2_accept_percent) ? STROBE_ACCEPT : STROBE_REJECT;
    ev.l1_delay = int'(urange(knobs.strobe_delay_min, knobs.strobe_delay_max));
    ev.l2_delay = int'(urange(knobs.strobe_delay_min, knobs.strobe_delay_max));
    ev.force_pretrigger = chance(knobs.ignore_busy_percent);
    return ev;
  endfunction

  task automatic send_event(tt_tb_event ev, bit honour_busy);
    int limit = EVENTS + EVENTS / 2;
    longint start = cycle;
    if (stuck) return;
    forever begin
      @(negedge clk_i);
      if (cycle - start > 20000) begin
        logic [31:0] status;
        logic [31:0] free;
        fail($sformatf(
             "%s: pretrigger held back for 20000 cycles, busy %0d, %0d events in flight",
             event_name(
                 ev
             ),
             busy,
             in_flight()
             ));
        apb_read(ADDR_STATUS, status);
        apb_read(ADDR_FREE, free);
        $display("STATUS %08h FREE %08h", status, free);
        stuck = 1;
        return;
      end
      if (in_reset || cycle < next_pretrigger_cycle) continue;
      if (pinned_pretrigger_cycle >= 0 && cycle < pinned_pretrigger_cycle) continue;
      if (honour_busy && !ev.force_pretrigger && busy) continue;
      if (in_flight() >= limit) continue;
      break;
    end
    if (pinned_pretrigger_cycle >= 0 && cycle == pinned_pretrigger_cycle) pretrigger_on_commit++;
    pinned_pretrigger_cycle = -1;
    issue_pretrigger(ev);
    @(negedge clk_i);
    pretrigger = 0;
    pretrigger_evnum = 24'($urandom);
  endtask

  // Drives the pretrigger of an event in the current cycle and queues its link words and L1 strobe
  function automatic void issue_pretrigger(tt_tb_event ev);
    pretrigger = 1;
    pretrigger_evnum = ev.evnum[23:0];
    plan_neighbours(ev, cycle);
    for (int j = 0; j < LINKS; j++)
      foreach (ev.plan[j][k]) begin
        if (link_queue[j].size() == 0) link_hold[j] = ev.plan[j][k].gap;
        link_queue[j].push_back(ev.plan[j][k]);
      end
    if (ev.l1_plan != STROBE_NONE) begin
      tt_strobe_item_t item;
      item.event_index = ev.index;
      item.kind = ev.l1_plan;
      item.earliest = cycle + ev.l1_delay;
      l1_queue.push_back(item);
    end
    next_pretrigger_cycle = cycle +
        int'(urange(knobs.pretrigger_gap_min, knobs.pretrigger_gap_max));
  endfunction

  task automatic random_event(bit honour_busy);
    tt_tb_event ev = new_event();
    generator.make_event(ev, commits[commits.size()-1].cfg, knobs);
    send_event(ev, honour_busy);
  endtask

  // DRAIN AND FINAL CHECKS
  task automatic drain(int quiet_cycles = 3000, int give_up = 50000);
    longint start = cycle;
    l2_hold = 0;
    merger_stall = 0;
    daq_budget = -1;
    forever begin
      bit pending = 0;
      repeat (100) @(negedge clk_i);
      if (cycle - start > give_up && cycle - last_output_cycle > give_up / 2) begin
        foreach (events[n])
        if (events[n].pretriggered && !events[n].discarded && !events[n].contrib_seen)
          fail($sformatf("%s: no contribution word", event_name(events[n])));
        foreach (readouts_expected[n])
        fail($sformatf("%s: no readout", event_name(events[readouts_expected[n]])));
        break;
      end
      foreach (events[n])
      if (events[n].pretriggered && !events[n].discarded && !events[n].contrib_seen) pending = 1;
      if (readouts_expected.size() > 0 || l1_queue.size() > 0 || l2_queue.size() > 0) pending = 1;
      for (int j = 0; j < LINKS; j++) if (link_queue[j].size() > 0) pending = 1;
      for (int s = 0; s < 2; s++)
        for (int i = 0; i < LAYERS; i++) if (xin_queue[s][i].size() > 0) pending = 1;
      if (!pending && cycle - last_output_cycle > quiet_cycles) break;
    end
    foreach (events[n])
      if (events[n].pretriggered && !events[n].discarded && !events[n].merger_done && n >= merger_next) begin
        merger_drops++;
        if (!merger_backpressured) fail($sformatf("%s: no merger packet", event_name(events[n])));
      end
  endtask

  task automatic check_counters();
    string names[EXCHANGE_EVENT_COUNTERS] = '{
        "pretriggers",
        "not processed",
        "overflow",
        "lost L1",
        "lost L2",
        "stray L1",
        "stray L2",
        "late",
        "triggers",
        "merger drops",
        "readouts",
        "queue full",
        "ceded tracks",
        "late commits",
        "xchg_error events"
    };
    int counters = exchange_map ? EXCHANGE_EVENT_COUNTERS : EVENT_COUNTERS;
    int late_least;
    int late_most;
    // Stray strobes stop before the reads, so that none lands in the access cycle of its counter
    knobs.stray_percent = 0;
    repeat (2) @(negedge clk_i);
    update_lock_releases();
    late_least = lock_early.late_commits(cycle);
    late_most = lock_late.late_commits(cycle);
    if (late_least > late_most) begin
      int swap = late_least;
      late_least = late_most;
      late_most = swap;
    end
    count_expected[9]  = merger_drops;
    count_expected[10] = readouts;
    count_expected[11] = 0;
    count_expected[12] = ceded_expected;
    count_expected[13] = late_least;
    for (int n = 0; n < counters; n++) begin
      logic [31:0] value;
      apb_read(ADDR_EVENT_COUNTERS + 4 * n, value);
      if (n == 13 && value >= late_least && value <= late_most) continue;
      if (value != 32'(count_expected[n]))
        fail($sformatf("counter %s reads %0d, expected %0d (late commits %0d to %0d)", names[n], value,
                       count_expected[n], late_least, late_most));
    end
  endtask

  // A test of the released map is software of minor number 0, which the exchange release must
  // serve as well, so it leaves BUILD[27:24] unchecked.
  function automatic bit identity_ok(int unsigned addr, logic [31:0] data, output logic [31:0] expected);
    logic [31:0] mask = '1;
    if (addr == ADDR_VERSION) begin
      expected = VERSION_VALUE;
      return data == expected;
    end
    expected = build_word(LAYERS, SEGS_PER_LINK, EVENTS, exchange_map);
    if (!exchange_map) mask[27:24] = '0;
    return (data & mask) == (expected & mask);
  endfunction

  // VERSION is read first, as software must
  task automatic check_identity();
    logic [31:0] value;
    logic [31:0] expected;
    apb_read(ADDR_ID, value);
    if (value != ID_VALUE) fail($sformatf("ID reads %08h", value));
    apb_read(ADDR_VERSION, value);
    if (!identity_ok(ADDR_VERSION, value, expected))
      fail($sformatf("VERSION reads %08h, expected %08h", value, expected));
    apb_read(ADDR_BUILD, value);
    if (!identity_ok(ADDR_BUILD, value, expected))
      fail($sformatf("BUILD reads %08h, expected %08h", value, expected));
  endtask

  task automatic finish();
    check_counters();
    if (xchg_checks) check_exchange();
    sample_schedules();
    $display(
        "SUMMARY test=%s seed=%s events=%0d contributions=%0d readouts=%0d merger_drops=%0d tracks_matched=%0d",
        test_name, seed_name, events.size(), contributions, readouts, merger_drops, tracks_matched);
    $display(
        "SUMMARY max_latency_32=%0d max_latency=%0d daq_min_rate=%0.2f daq_beats=%0d/%0d qpt_saturated=%0d/%0d max_candidates=%0d cycles=%0d",
        max_latency_32, max_latency_all, daq_min_rate, daq_rate_beats, daq_ready_cycles,
        saturated_positive, saturated_negative, max_candidates, cycle);
    if (max_latency_32 > LATENCY_LIMIT)
      fail($sformatf(
           "latency %0d over %0d cycles at up to 32 segments per link", max_latency_32, LATENCY_LIMIT));
    if (occupancy_target > 0) begin
      $display("SUMMARY occupancy=%0d occupancy_events=%0d", occupancy_target, occupancy_events);
      if (occupancy_events == 0)
        fail($sformatf("no processed event reached %0d words on every enabled link", occupancy_target));
    end
    if (results_fd != 0) $fclose(results_fd);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in test %s", errors, test_name);
    $finish;
  endtask

  // PORT TRACE
  // +port_trace=PATH writes the output ports in hex, one line for each cycle in which one of them
  // changed. Cycle 0 is the first rising edge with rst_ni high, and the count runs on through later
  // resets. The trace has its own counter, because the monitor advances cycle at the same edge.
  int trace_fd = 0;

  task automatic trace_ports(string path);
    string header = {
      "cycle busy_o contrib_valid_o contrib_data_o merger_tvalid_o merger_tdata_o merger_tlast_o",
      " daq_tvalid_o daq_tdata_o daq_tlast_o prdata_o pready_o pslverr_o",
      " xout_lo_valid_o xout_lo_data_o xout_lo_half_o xout_lo_parity_o",
      " xout_hi_valid_o xout_hi_data_o xout_hi_half_o xout_hi_parity_o"
    };
    longint trace_cycle;
    string values;
    string written;
    trace_fd = $fopen(path, "w");
    if (trace_fd == 0) $fatal(1, "cannot open the port trace %s", path);
    $fwrite(trace_fd, "%s\n", header);
    do @(posedge clk_i); while (!rst_ni);
    trace_cycle = 0;
    forever begin
      values = $sformatf("%h %h %h %h %h %h %h %h %h %h %h %h", busy, contrib_valid, contrib_data,
                         merger_tvalid, merger_tdata, merger_tlast, daq_tvalid, daq_tdata, daq_tlast,
                         prdata, pready, pslverr);
      for (int s = 0; s < 2; s++)
        values = {values, $sformatf(" %h %h %h %h", xout_valid[s], xout_data[s], xout_half[s],
                                    xout_parity[s])};
      if (trace_cycle == 0 || values != written) $fwrite(trace_fd, "%0d %s\n", trace_cycle, values);
      written = values;
      trace_cycle++;
      @(posedge clk_i);
    end
  endtask

  initial begin
    string path;
    if ($value$plusargs("port_trace=%s", path)) trace_ports(path);
  end

  final if (trace_fd != 0) $fclose(trace_fd);

  // TESTS
  `include "tb_tests.svh"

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
    l2a = 0;
    l2r = 0;
    l1_evnum = '0;
    l2_evnum = '0;
    merger_tready = 0;
    daq_tready = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '1;
    pprot = '0;
    xin_valid = '0;
    xin_data = '0;
    xin_half = '0;
    xin_parity = '0;
    in_reset = 1;
    cycle = 0;
    prev_merger_stalled = 0;
    prev_daq_stalled = 0;
    errors = 0;
    release_edges = 0;
    next_pretrigger_cycle = 0;
    l2_hold = 0;
    merger_stall = 0;
    daq_budget = -1;
    merger_backpressured = 0;
    stray_words_expected = 0;
    stuck = 0;
    traffic_finished = 0;
    contrib_next = 0;
    merger_next = 0;
    oldest_unsettled = 0;
    dropped_since_header = 0;
    last_output_cycle = 0;
    merger_drops = 0;
    readouts = 0;
    max_latency_32 = 0;
    max_latency_all = 0;
    occupancy_events = 0;
    contributions = 0;
    tracks_matched = 0;
    pretrigger_on_commit = 0;
    commit_on_marker = 0;
    saturated_positive = 0;
    saturated_negative = 0;
    pinned_marker_cycle = -1;
    last_commit_access = -10;
    max_candidates = 0;
    foreach (flagged[n]) flagged[n] = 0;
    foreach (ownership_seen[n]) ownership_seen[n] = 0;
    foreach (count_expected[n]) count_expected[n] = 0;
    for (int j = 0; j < MAX_LINKS; j++) begin
      link_hold[j] = 0;
      became[j] = 0;
      last_word[j] = 0;
    end
    apb_lock = new(1);
    lock_early = new(-1, 0);
    lock_late = new(LOCK_SLACK, 0);
    apb_open = 0;
    apb_across_reset = 0;
    apb_last_done = -10;
    apb_transfers = 0;
    apb_back_to_back = 0;
    apb_after_reset = 0;
    apb_held_writes = 0;
    apb_refused_writes = 0;
    late_writes = 0;
    xchg_error_open = 0;
    foreach (apb_classes[k, w]) apb_classes[k][w] = 0;
    knobs = new();
    generator = new(LAYERS, SEGS_PER_LINK);
    import_model = new(LAYERS, SEGS_PER_LINK);
    model = import_model;
    ceded_expected = 0;
    xchg_checks = 0;
    neighbour_on = '{0, 0};
    max_ring_latency = 0;
    ring_latency_checked = 0;
    xout_compared = 0;
    foreach (xin_last_planned[s, i]) xin_last_planned[s][i] = -1;
    reset_exchange();
    reset_configuration();
    next_cfg_id = 0;
    next_evnum = 100;
    pinned_marker_event = -1;
    pinned_pretrigger_cycle = -1;
    pins_old_bank = 0;
    pins_new_bank = 0;
    last_processed_close = -1;
    daq_min_rate = 1.0;
    daq_rate_packets = 0;
    daq_ready_cycles = 0;
    daq_rate_beats = 0;
    for (int j = 0; j < MAX_LINKS; j++) expiry[j] = NEVER;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    verbose = $test$plusargs("verbose");
    exchange_map = $test$plusargs("exchange");
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "oak";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    if (!$value$plusargs("occupancy=%d", occupancy_target)) occupancy_target = 0;
    results_fd = 0;
    begin
      string path;
      if ($value$plusargs("results=%s", path)) results_fd = $fopen(path, "w");
    end
    void'($urandom(name_hash({test_name, "/", seed_name})));
    $display("test %s seed %s build LAYERS=%0d SEGS_PER_LINK=%0d EVENTS=%0d watchdog %0d cycles",
             test_name, seed_name, LAYERS, SEGS_PER_LINK, EVENTS, watchdog_cycles);
    // Reset falls before the first clock edge, so the asynchronous resets see an edge.
    #0.5 rst_ni = 0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1;
    run_test();
    finish();
  end

endmodule
