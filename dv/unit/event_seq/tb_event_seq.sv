// Unit testbench of the event sequencer against a model of the event rules.
module tb_event_seq;
  import tt_pkg::*;

  localparam tt_build_t BUILD = '{
      layers: 4,
      channels: 3,
      segs_per_link: 16,
      events: 4,
      min_layers: 4
  };
  localparam int unsigned LINKS = tt_links(BUILD);
  localparam int unsigned CHANNELS = BUILD.channels;
  localparam int unsigned DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam int unsigned DISABLED_LINK = 5;
  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned XIN_DELAY = 8;  // receiver close after the closing beat or timeout
  localparam int FREE_DELAY = 3;  // reject in the model to its free on the port, no other waiting

  // DUT
  logic                          clk;
  logic                          rst_n;
  logic                          pretrigger;
  logic            [EVNUM_W-1:0] pretrigger_evnum;
  logic                          l1a;
  logic                          l1r;
  logic            [EVNUM_W-1:0] l1_evnum;
  logic                          l2a;
  logic                          l2r;
  logic            [EVNUM_W-1:0] l2_evnum;
  logic                          busy;
  tt_time_t                      now;
  tt_ctrl_t                      ctrl;
  logic                          active_bank;
  tt_evcfg_t       [        1:0] evcfg;
  logic                          bank_acquire;
  logic                          bank_release;
  logic                          bank_release_bank;
  logic                          slot_avail;
  logic            [ SLOT_W-1:0] slot_next;
  logic            [   SLOT_W:0] slots_free;
  tt_meb_alloc_t                 alloc;
  logic            [   QIDX_W:0] queue_free;
  logic                          ev_open;
  tt_seq_tag_t                   ev_tag;
  logic            [        1:0] xin_open;
  tt_seq_tag_t     [        1:0] xin_tag;
  logic            [        1:0][EVNUM_W-1:0] xin_evnum;
  logic            [  LINKS-1:0] close_valid;
  tt_close_t       [  LINKS-1:0] close;
  logic                          fe_start;
  logic                          fe_be_bank;
  logic                          fe_cfg_bank;
  logic           [CHANNELS-1:0] walk_done;
  logic            [        1:0] be_cfg_bank;
  logic                          be_release;
  logic                          be_release_bank;
  logic                          dec_req_valid;
  tt_dec_req_t                   dec_req;
  logic                          dec_req_ready;
  logic                          dec_done;
  logic            [ QIDX_W-1:0] dec_done_qidx;
  logic                          meb_free_valid;
  logic            [ SLOT_W-1:0] meb_free_slot;
  logic                          meb_readout_valid;
  tt_meb_cmd_t                   meb_readout;
  logic                          meb_readout_ready;
  tt_event_count_t               event_count;
  tt_commit_at_t                 commit_at;
  tt_evnum_valid_t               commit_late;
  logic            [  DEPTH-1:0] late_entries;
  tt_xchg_cfg_t    [        1:0] xcfg;
  logic            [        1:0] xin_close_valid;
  tt_xin_close_t   [        1:0] xin_close;
  logic            [        1:0] xout_done;
  tt_xout_status_t [        1:0] xout_status;
  logic            [ LAYERS-1:0] import_idle;

  tt_event_seq #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .pretrigger_i       (pretrigger),
      .pretrigger_evnum_i (pretrigger_evnum),
      .l1a_i              (l1a),
      .l1r_i              (l1r),
      .l1_evnum_i         (l1_evnum),
      .l2a_i              (l2a),
      .l2r_i              (l2r),
      .l2_evnum_i         (l2_evnum),
      .busy_o             (busy),
      .now_o              (now),
      .ctrl_i             (ctrl),
      .active_bank_i      (active_bank),
      .evcfg_i            (evcfg),
      .bank_acquire_o     (bank_acquire),
      .bank_release_o     (bank_release),
      .bank_release_bank_o(bank_release_bank),
      .commit_at_i        (commit_at),
      .commit_late_i      (commit_late),
      .slot_avail_i       (slot_avail),
      .slot_next_i        (slot_next),
      .slots_free_i       (slots_free),
      .alloc_o            (alloc),
      .queue_free_o       (queue_free),
      .ev_open_o          (ev_open),
      .ev_seq_tag_o       (ev_tag),
      .xin_open_o         (xin_open),
      .xin_seq_tag_o      (xin_tag),
      .xin_evnum_o        (xin_evnum),
      .close_valid_i      (close_valid),
      .close_i            (close),
      .xcfg_i             (xcfg),
      .xin_close_valid_i  (xin_close_valid),
      .xin_close_i        (xin_close),
      .xout_done_i        (xout_done),
      .xout_status_i      (xout_status),
      .import_idle_i      (import_idle),
      .fe_start_o         (fe_start),
      .fe_be_bank_o       (fe_be_bank),
      .fe_cfg_bank_o      (fe_cfg_bank),
      .walk_done_i        (walk_done),
      .be_cfg_bank_o      (be_cfg_bank),
      .be_release_i       (be_release),
      .be_release_bank_i  (be_release_bank),
      .dec_req_valid_o    (dec_req_valid),
      .dec_req_o          (dec_req),
      .dec_req_ready_i    (dec_req_ready),
      .dec_done_i         (dec_done),
      .dec_done_qidx_i    (dec_done_qidx),
      .late_entries_o     (late_entries),
      .meb_free_valid_o   (meb_free_valid),
      .meb_free_slot_o    (meb_free_slot),
      .meb_readout_valid_o(meb_readout_valid),
      .meb_readout_o      (meb_readout),
      .meb_readout_ready_i(meb_readout_ready),
      .event_count_o      (event_count)
  );

  // SEED
  // The seed comes from a readable name (+seed=NAME), hashed with FNV-1a
  function automatic int unsigned seed_from_name(string name);
    int unsigned hash;
    hash = 32'h811c9dc5;
    foreach (name[position]) hash = (hash ^ int'(name[position])) * 32'h01000193;
    return hash;
  endfunction

  string seed_name;
  string test_name;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "cobalt";
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
  end

  // CLOCK AND WATCHDOG
  int cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > int'(WATCHDOG_CYCLES)) begin
        $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // MODEL
  typedef enum int {
    WAIT_L1,
    WAIT_L2,
    ACCEPTED,
    REJECTED
  } trig_state_e;

  typedef struct {
    logic [EVNUM_W-1:0]   evnum;
    tt_tag_t              tag;
    logic [CFGID_W-1:0]   cfg_id;
    trig_state_e          state;
    logic [LINKS-1:0]     enabled;
    logic [LINKS-1:0]     closed;
    int                   input_closed_cycle;
    bit                   link_error;
    bit                   timeout;
    logic [SUMMARY_W-1:0] summary;
    tt_time_t             last_time;
    bit                   requested;
    bit                   dec_done;
    int                   dec_done_cycle;
    int                   all_closed_cycle;
    bit                   released;
    bit                   late;
    int                   open_cycle;
    int                   links_closed_cycle;
    logic [1:0]           xin_wait;
    logic [1:0]           xout_used;
    logic [1:0]           xin_closed;
    int                   xout_done_cycle [2];
    tt_xside_status_t [1:0] xstatus;
    bit                   xin_latest;
  } model_event_t;

  typedef struct {
    tt_meb_op_e         op;
    logic [EVNUM_W-1:0] evnum;
    logic               slot_valid;
    logic [SLOT_W-1:0]  slot;
    logic [CFGID_W-1:0] cfg_id;
    logic               processed;
    int                 cycle;
  } model_cmd_t;

  // Responder state
  int                         decision_queue        [    $];
  int                         decision_due          [    $];
  bit                         release_queue         [    $];
  int                         release_due           [    $];
  int                         walk_due              [CHANNELS];
  bit                         auto_close;
  bit                         hold_disabled;
  int                         close_chance;
  int                         ready_chance;
  int                         cmd_ready_chance;
  int                         link_next             [LINKS];
  bit           [        1:0] xin_hold;
  bit           [        1:0] xout_hold;
  bit                         xin_follow;
  int                         xin_chance;
  int                         xout_chance;
  int                         idle_chance;
  logic         [ LAYERS-1:0] idle_hold;
  bit                         status_ones;
  int                         xout_next             [2];
  logic         [ LAYERS-1:0] idle_last;
  int unsigned                xstatus_seen;
  int unsigned                xin_latest_seen;

  model_event_t               events                [    $];
  model_cmd_t                 expected_cmds         [    $];
  int                         readout_order         [    $];
  int                         next_request;
  int                         next_release;
  int                         fe_serial;
  bit                         fe_busy;
  bit                         fe_started;
  logic        [CHANNELS-1:0] walk_left;
  bit           [        1:0] bank_busy;
  int                         entered;
  bit                         expect_busy;
  logic         [   SLOT_W:0] slots_left;
  int unsigned                model_count           [    7];
  int unsigned                dut_count             [    7];

  // Strobes of the previous cycle, applied after its pretrigger has been entered
  bit                         strobe_l1_valid;
  bit                         strobe_l1_accept;
  bit                         strobe_l1_both;
  logic         [EVNUM_W-1:0] strobe_l1_evnum;
  bit                         strobe_l2_valid;
  bit                         strobe_l2_accept;
  bit                         strobe_l2_both;
  logic         [EVNUM_W-1:0] strobe_l2_evnum;
  bit                         pretrigger_last;
  bit                         expect_drop_last;
  logic         [EVNUM_W-1:0] pretrigger_evnum_last;
  bit                         expect_drop;

  // Late commit
  int unsigned                late_seen;

  // At or after N when (number - N) mod 2^24 < 2^23
  function automatic bit at_or_after(logic [EVNUM_W-1:0] number, logic [EVNUM_W-1:0] reference);
    longint unsigned difference;
    difference = (longint'(number) - longint'(reference) + 64'd16777216) % 64'd16777216;
    return difference < 64'd8388608;
  endfunction

  function automatic void add_command(int serial, tt_meb_op_e op);
    model_cmd_t command;
    command.op = op;
    command.evnum = events[serial].evnum;
    command.slot_valid = events[serial].tag.slot_valid;
    command.slot = events[serial].tag.slot;
    command.cfg_id = events[serial].cfg_id;
    command.processed = events[serial].tag.processed;
    command.cycle = cycle;
    expected_cmds.push_back(command);
    if (op == MEB_READOUT) readout_order.push_back(serial);
  endfunction

  // Matching at one level against the states before this cycle's strobes
  function automatic void match_strobe(bit level2, bit valid, bit accept, bit both,
                                       logic [EVNUM_W-1:0] evnum, trig_state_e prior[$]);
    trig_state_e waiting;
    int hit;
    waiting = level2 ? WAIT_L2 : WAIT_L1;
    if (!valid) return;
    hit = -1;
    if (!both) begin
      for (int serial = 0; serial < events.size(); serial++) begin
        if (prior[serial] == waiting && events[serial].evnum == evnum) begin
          hit = serial;
          break;
        end
      end
    end
    if (hit < 0) begin
      model_count[level2?6 : 5]++;
      return;
    end
    for (int serial = 0; serial < hit; serial++) begin
      if (prior[serial] == waiting) begin
        events[serial].state = REJECTED;
        model_count[level2?4 : 3]++;
        if (events[serial].tag.slot_valid) add_command(serial, MEB_FREE);
      end
    end
    if (accept) begin
      events[hit].state = level2 ? ACCEPTED : WAIT_L2;
      if (level2) add_command(hit, MEB_READOUT);
    end else begin
      events[hit].state = REJECTED;
      if (events[hit].tag.slot_valid) add_command(hit, MEB_FREE);
    end
  endfunction

  function automatic void apply_strobes();
    trig_state_e prior[$];
    foreach (events[serial]) prior.push_back(events[serial].state);
    match_strobe(1'b0, strobe_l1_valid, strobe_l1_accept, strobe_l1_both, strobe_l1_evnum, prior);
    match_strobe(1'b1, strobe_l2_valid, strobe_l2_accept, strobe_l2_both, strobe_l2_evnum, prior);
  endfunction

  // The later of two cycle stamps, which wrap
  function automatic tt_time_t later(tt_time_t current, tt_time_t candidate);
    tt_time_t difference;
    difference = candidate - current;
    return difference[$bits(tt_time_t)-1] ? current : candidate;
  endfunction

  // The input closes once every enabled link and every awaited exchange input has closed
  function automatic void update_input_close(int serial);
    if (events[serial].links_closed_cycle < 0
        && (events[serial].closed | ~events[serial].enabled) == '1) begin
      events[serial].links_closed_cycle = cycle;
    end
    if (events[serial].input_closed_cycle < 0 && events[serial].links_closed_cycle >= 0
        && (events[serial].xin_closed | ~events[serial].xin_wait) == 2'b11) begin
      events[serial].input_closed_cycle = cycle;
    end
  endfunction

  function automatic bit outputs_done_before(int serial, int limit);
    return events[serial].xout_done_cycle[0] >= 0 && events[serial].xout_done_cycle[0] < limit
        && events[serial].xout_done_cycle[1] >= 0 && events[serial].xout_done_cycle[1] < limit;
  endfunction

  function automatic logic [SUMMARY_W-1:0] summary_bits(int link, tt_link_err_t err);
    logic [SUMMARY_W-1:0] bits;
    bits = '0;
    bits[3*link+2] = err.timeout;
    bits[3*link+1] = err.framing || err.capacity;
    bits[3*link] = err.parity;
    return bits;
  endfunction

  // MONITOR
  // Every cycle is checked just before the edge that ends it, with inputs and outputs settled.
  initial begin
    forever begin
      @(negedge clk);
      #0.9;
      if (!rst_n) begin
        if (busy !== 1'b1) begin
          $error("busy low during reset");
          errors++;
        end
      end else begin
        monitor_cycle();
      end
    end
  end

  task automatic check(bit condition, string message);
    if (!condition) begin
      $error("cycle %0d: %s", cycle, message);
      errors++;
    end
  endtask

  task automatic monitor_cycle();
    bit fe_done;

    // Late bits of the entries that still wait for their decision
    foreach (events[serial]) begin
      if (!events[serial].dec_done) begin
        logic late_bit;
        late_bit = late_entries[events[serial].tag.qidx[$clog2(DEPTH)-1:0]];
        check(late_bit === events[serial].late, $sformatf("late bit of %h is %b",
                                                          events[serial].evnum, late_bit));
      end
    end

    // An entry stays in the queue until both collectors have reported its event, and entries
    // retire in event order
    begin
      int held;
      held = 0;
      foreach (events[serial]) begin
        if (held > 0 || !outputs_done_before(serial, cycle)) held++;
      end
      check(int'(queue_free) <= int'(DEPTH) - held,
            $sformatf("%0d free entries with %0d events unreported by a collector", queue_free,
                      held));
    end

    // Event open, one cycle after the pretrigger, on the bank active in that cycle
    if (pretrigger_last && !expect_drop_last) begin
      model_event_t event_state;
      tt_tag_t tag;
      bit processed;
      processed = !fe_busy && bank_busy != 2'b11;
      tag = '0;
      tag.qidx = QIDX_W'(entered % DEPTH);
      tag.processed = processed;
      tag.be_bank = processed && bank_busy[0];
      tag.cfg_bank = active_bank;
      tag.slot_valid = slot_avail;
      tag.slot = slot_next;
      check(ev_open === 1'b1, "no event open after a pretrigger");
      check(ev_tag.qidx === tag.qidx && ev_tag.processed === tag.processed
              && ev_tag.be_bank === tag.be_bank, $sformatf("tag %p, expected %p", ev_tag, tag));
      // Each receiver gets the same open from its own copy
      for (int side = 0; side < 2; side++) begin
        check(xin_open[side] === 1'b1 && xin_tag[side] === ev_tag
              && xin_evnum[side] === pretrigger_evnum_last,
              $sformatf("receiver %0d open, tag %p, expected %p", side, xin_tag[side], ev_tag));
      end
      check(alloc.evnum === pretrigger_evnum_last && alloc.processed === processed,
            "allocation fields");
      check(bank_acquire === 1'b1, "bank acquire");
      event_state.evnum = pretrigger_evnum_last;
      event_state.tag = tag;
      event_state.cfg_id = evcfg[active_bank].cfg_id;
      event_state.state = WAIT_L1;
      event_state.enabled = evcfg[active_bank].link_enable[LINKS-1:0];
      event_state.closed = '0;
      event_state.input_closed_cycle = event_state.enabled == '0 ? cycle : -1;
      event_state.link_error = 1'b0;
      event_state.timeout = 1'b0;
      event_state.summary = '0;
      event_state.last_time = now - 1'b1;
      event_state.requested = 1'b0;
      event_state.dec_done = 1'b0;
      event_state.dec_done_cycle = -1;
      event_state.all_closed_cycle = -1;
      event_state.released = 1'b0;
      event_state.late = processed && commit_at.overdue;
      event_state.open_cycle = cycle;
      event_state.links_closed_cycle = event_state.enabled == '0 ? cycle : -1;
      event_state.xin_wait = processed ? xcfg[active_bank].enable[1:0] : 2'b00;
      event_state.xout_used = processed ? xcfg[active_bank].enable[3:2] : 2'b00;
      event_state.xin_closed = '0;
      event_state.xout_done_cycle = '{-1, -1};
      event_state.xstatus = '0;
      event_state.xin_latest = 1'b0;
      if (event_state.xin_wait != '0) event_state.input_closed_cycle = -1;
      events.push_back(event_state);
      entered++;
      if (processed) begin
        fe_serial  = events.size() - 1;
        fe_started = 1'b0;
      end
    end else begin
      check(ev_open === 1'b0, "event open without a pretrigger");
      check(xin_open === 2'b00, "receiver open without a pretrigger");
      check(bank_acquire === 1'b0, "bank acquire without an event");
    end
    apply_strobes();

    // A late COMMIT_AT write flags every processed event at or after its number
    if (commit_late.valid) begin
      foreach (events[serial]) begin
        if (events[serial].tag.processed && at_or_after(events[serial].evnum, commit_late.evnum)) begin
          late_seen += !events[serial].late && !events[serial].dec_done;
          events[serial].late = 1'b1;
        end
      end
    end

    // Link closes
    for (int link = 0; link < int'(LINKS); link++) begin
      if (close_valid[link]) begin
        int serial;
        serial = find_open(link, close[link].qidx);
        if (serial >= 0) begin
          events[serial].closed[link] = 1'b1;
          if (events[serial].enabled[link]) begin
            events[serial].summary |= summary_bits(link, close[link].err);
            events[serial].link_error |= close[link].err.parity || close[link].err.framing
                || close[link].err.capacity;
            events[serial].timeout |= close[link].err.timeout;
            events[serial].last_time = close[link].last_time;
          end
          update_input_close(serial);
          if (events[serial].closed == '1) events[serial].all_closed_cycle = cycle;
        end
      end
    end

    // Receiver closes, whose closing beat or timeout was XIN_DELAY cycles ago
    for (int side = 0; side < 2; side++) begin
      if (xin_close_valid[side]) begin
        int serial;
        tt_time_t stamp;
        serial = -1;
        foreach (events[index]) begin
          if (serial < 0 && events[index].xin_wait[side] && !events[index].xin_closed[side]) begin
            serial = index;
          end
        end
        check(serial >= 0 && events[serial].tag.qidx == xin_close[side].qidx,
              $sformatf("exchange input %0d closed entry %0d, which does not await it", side,
                        xin_close[side].qidx));
        if (serial >= 0) begin
          stamp = now - tt_time_t'(XIN_DELAY);
          events[serial].xin_closed[side] = 1'b1;
          events[serial].xstatus[side].in = xin_close[side].status;
          if (later(events[serial].last_time, stamp) != events[serial].last_time) begin
            events[serial].xin_latest = 1'b1;
          end
          events[serial].last_time = later(events[serial].last_time, stamp);
          update_input_close(serial);
        end
      end
    end

    // Collector reports, once per opened event and side in event order
    for (int side = 0; side < 2; side++) begin
      if (xout_done[side]) begin
        int serial;
        serial = -1;
        foreach (events[index]) begin
          if (serial < 0 && events[index].xout_done_cycle[side] < 0) serial = index;
        end
        check(serial >= 0, $sformatf("exchange output %0d reported without an open event", side));
        if (serial >= 0) begin
          events[serial].xout_done_cycle[side] = cycle;
          if (events[serial].xout_used[side]) events[serial].xstatus[side].out = xout_status[side];
        end
      end
    end

    // Front end, started in the cycle after the input close once every import queue is idle
    if (fe_serial >= 0 && fe_busy && !fe_started && !fe_start
        && events[fe_serial].input_closed_cycle >= 0
        && events[fe_serial].input_closed_cycle < cycle - 1 && idle_last == '1) begin
      check(1'b0, $sformatf("no front-end start for %0d with its input closed and imports idle %p",
                            events[fe_serial].evnum, events[fe_serial]));
    end
    if (fe_start) begin
      check(fe_serial >= 0 && !fe_started, "front-end start without a waiting processed event");
      check(idle_last == '1, "front-end start while an import queue held imports");
      if (fe_serial >= 0) begin
        check(
            events[fe_serial].input_closed_cycle >= 0
              && events[fe_serial].input_closed_cycle < cycle,
            "front-end start before the input closed");
        check(
            fe_be_bank === events[fe_serial].tag.be_bank
              && fe_cfg_bank === events[fe_serial].tag.cfg_bank,
            "front-end banks");
        check(be_cfg_bank[events[fe_serial].tag.be_bank] === events[fe_serial].tag.cfg_bank,
              "back-end configuration bank");
      end
      fe_started = 1'b1;
    end

    // Decision requests in event order
    if (dec_req_valid) begin
      check(next_request < events.size(), "decision request without an event");
      if (next_request < events.size()) begin
        model_event_t event_state;
        event_state = events[next_request];
        check(event_state.input_closed_cycle >= 0 && event_state.input_closed_cycle < cycle,
              $sformatf("decision request of %0d before its input closed", event_state.evnum));
        check(outputs_done_before(next_request, cycle),
              $sformatf("decision request of %0d before both collectors reported it",
                        event_state.evnum));
        check(dec_req.xstatus === event_state.xstatus,
              $sformatf("decision request of %0d exchange status %h, expected %h",
                        event_state.evnum, dec_req.xstatus, event_state.xstatus));
        check(
            dec_req.qidx === event_state.tag.qidx && dec_req.evnum === event_state.evnum
              && dec_req.cfg_id === event_state.cfg_id
              && dec_req.cfg_bank === event_state.tag.cfg_bank
              && dec_req.processed === event_state.tag.processed
              && dec_req.be_bank === event_state.tag.be_bank
              && dec_req.slot_valid === event_state.tag.slot_valid
              && dec_req.slot === event_state.tag.slot,
            "decision request event fields");
        check(
            dec_req.link_error === event_state.link_error
              && dec_req.timeout === event_state.timeout
              && dec_req.summary === event_state.summary
              && dec_req.last_time === event_state.last_time,
            $sformatf("decision request of %0d error fields %p", event_state.evnum, dec_req));
        if (dec_req_ready) begin
          xstatus_seen += dec_req.xstatus != '0;
          xin_latest_seen += event_state.xin_latest;
          events[next_request].requested = 1'b1;
          decision_queue.push_back(next_request);
          decision_due.push_back(cycle + $urandom_range(1, 12));
          next_request++;
        end
      end
    end
    if (dec_done) begin
      int serial;
      serial = decision_queue.pop_front();
      void'(decision_due.pop_front());
      events[serial].dec_done = 1'b1;
      events[serial].dec_done_cycle = cycle;
      if (events[serial].tag.processed) begin
        release_queue.push_back(events[serial].tag.be_bank);
        release_due.push_back(cycle + $urandom_range(1, 20));
      end
    end

    // Configuration bank release in event order
    if (bank_release) begin
      check(next_release < events.size(), "bank release without an event");
      if (next_release < events.size()) begin
        check(events[next_release].dec_done && events[next_release].dec_done_cycle < cycle,
              "bank release before the decision");
        check(
            events[next_release].all_closed_cycle >= 0
              && events[next_release].all_closed_cycle < cycle,
            "bank release before every close");
        check(outputs_done_before(next_release, cycle),
              "bank release before both collectors reported the event");
        check(bank_release_bank === events[next_release].tag.cfg_bank, "bank release bank");
        events[next_release].released = 1'b1;
        next_release++;
      end
    end

    // Buffer readouts in event order
    if (meb_readout_valid && meb_readout_ready) begin
      int found;
      found = -1;
      foreach (expected_cmds[index]) begin
        if (found < 0 && expected_cmds[index].op == MEB_READOUT
            && expected_cmds[index].evnum == meb_readout.evnum
            && expected_cmds[index].slot_valid == meb_readout.slot_valid
            && expected_cmds[index].cfg_id == meb_readout.cfg_id
            && expected_cmds[index].processed == meb_readout.processed
            && (!meb_readout.slot_valid || expected_cmds[index].slot == meb_readout.slot)) begin
          found = index;
        end
      end
      check(meb_readout.op == MEB_READOUT && found >= 0,
            $sformatf("unexpected buffer readout %p", meb_readout));
      if (found >= 0) begin
        int serial;
        expected_cmds.delete(found);
        serial = readout_order.pop_front();
        check(events[serial].evnum == meb_readout.evnum
                && events[serial].tag.slot == meb_readout.slot, "readout out of event order");
      end
    end

    // Buffer frees, which may leave in any order but never wait for the readouts. The earliest
    // expected free of the slot is taken, because slots repeat in this testbench.
    if (meb_free_valid) begin
      int found;
      found = -1;
      foreach (expected_cmds[index]) begin
        if (found < 0 && expected_cmds[index].op == MEB_FREE
            && expected_cmds[index].slot == meb_free_slot) begin
          found = index;
        end
      end
      check(found >= 0, $sformatf("unexpected buffer free of slot %0d", meb_free_slot));
      if (found >= 0) expected_cmds.delete(found);
    end
    foreach (expected_cmds[index]) begin
      if (expected_cmds[index].op == MEB_FREE
          && cycle - expected_cmds[index].cycle == int'(DEPTH) + FREE_DELAY) begin
        check(1'b0, $sformatf("free of %0d not sent within %0d cycles of its reject",
                              expected_cmds[index].evnum, int'(DEPTH) + FREE_DELAY));
      end
    end

    // busy, from the state at the end of the previous cycle. A processed event holds the front end
    // from its pretrigger, so busy is already high in the cycle of its open.
    check(busy === (expect_busy || queue_free < (QIDX_W + 1)'(ctrl.queue_thresh)
                    || pretrigger_last && !expect_drop_last && !fe_busy && bank_busy != 2'b11),
          $sformatf("busy %b, expected %b", busy, expect_busy));

    // Counters
    dut_count[0] += event_count.pretrigger;
    dut_count[1] += event_count.not_processed;
    dut_count[2] += event_count.overflow;
    dut_count[3] += 32'(event_count.lost_l1);
    dut_count[4] += 32'(event_count.lost_l2);
    dut_count[5] += event_count.stray_l1;
    dut_count[6] += event_count.stray_l2;
    check(
        !event_count.late && !event_count.trigger && !event_count.merger_drop
          && !event_count.readout,
        "counter fields of other units");
    if (pretrigger_last) begin
      model_count[0]++;
      if (!expect_drop_last) begin
        model_count[1] += !events[events.size()-1].tag.processed;
        model_count[2] += !events[events.size()-1].tag.slot_valid;
      end
    end

    // State at the end of the cycle. The front end is free in the cycle in which the last pending
    // walk ends.
    if (ev_open && ev_tag.processed) begin
      fe_busy = 1'b1;
      bank_busy[ev_tag.be_bank] = 1'b1;
    end
    fe_done = walk_left != '0 && (walk_left & ~walk_done) == '0;
    if (fe_done) fe_busy = 1'b0;
    walk_left = fe_start ? '1 : walk_left & ~walk_done;
    if (be_release) bank_busy[be_release_bank] = 1'b0;
    slots_left = ev_open && slot_avail && slots_free != '0 ? slots_free - 1'b1 : slots_free;
    expect_busy = fe_busy || bank_busy == 2'b11 || slots_left < (SLOT_W + 1)'(ctrl.slot_thresh);

    pretrigger_last = pretrigger;
    expect_drop_last = expect_drop;
    pretrigger_evnum_last = pretrigger_evnum;
    idle_last = import_idle;
    strobe_l1_valid = l1a || l1r;
    strobe_l1_accept = l1a;
    strobe_l1_both = l1a && l1r;
    strobe_l1_evnum = l1_evnum;
    strobe_l2_valid = l2a || l2r;
    strobe_l2_accept = l2a;
    strobe_l2_both = l2a && l2r;
    strobe_l2_evnum = l2_evnum;
  endtask

  // Oldest event not yet closed by this link must carry the closing entry
  function automatic int find_open(int link, logic [QIDX_W-1:0] qidx);
    foreach (events[serial]) begin
      if (!events[serial].closed[link]) begin
        if (events[serial].tag.qidx != qidx) begin
          $error("link %0d closed entry %0d out of order", link, qidx);
          errors++;
          return -1;
        end
        return serial;
      end
    end
    return -1;
  endfunction

  // RESPONDERS
  // Inputs of the cycle are set on the falling edge
  initial begin
    forever begin
      @(negedge clk);
      close_valid = '0;
      close = '0;
      walk_done = '0;
      dec_done = 1'b0;
      be_release = 1'b0;
      xin_close_valid = '0;
      xin_close = '0;
      xout_done = '0;
      xout_status = '0;
      for (int layer = 0; layer < int'(LAYERS); layer++) begin
        import_idle[layer] = !idle_hold[layer] && $urandom_range(0, 99) >= idle_chance;
      end
      dec_req_ready = $urandom_range(0, 99) < ready_chance;
      meb_readout_ready = $urandom_range(0, 99) < cmd_ready_chance;
      if (rst_n) begin
        if (auto_close) begin
          for (int link = 0; link < int'(LINKS); link++) begin
            if (link_next[link] < events.size() && $urandom_range(0, 99) < close_chance) begin
              model_event_t event_state;
              event_state = events[link_next[link]];
              if (!(hold_disabled && !event_state.enabled[link])) begin
                close_valid[link] = 1'b1;
                close[link].qidx = event_state.tag.qidx;
                close[link].slot_valid = event_state.tag.slot_valid;
                close[link].slot = event_state.tag.slot;
                if ($urandom_range(0, 3) == 0) close[link].err = tt_link_err_t'(4'($urandom()));
                close[link].last_time = now - tt_time_t'(5);
                link_next[link]++;
              end
            end
          end
        end
        // A receiver awaits one processed event at a time and closes it no earlier than
        // XIN_DELAY cycles after the pretrigger
        for (int side = 0; side < 2; side++) begin
          int serial;
          serial = -1;
          foreach (events[index]) begin
            if (serial < 0 && events[index].xin_wait[side] && !events[index].xin_closed[side]) begin
              serial = index;
            end
          end
          if (serial >= 0 && !xin_hold[side] && cycle >= events[serial].open_cycle + XIN_DELAY - 1
              && (xin_follow ? events[serial].links_closed_cycle >= 0
                                 && events[serial].links_closed_cycle < cycle
                             : $urandom_range(0, 99) < xin_chance)) begin
            xin_close_valid[side] = 1'b1;
            xin_close[side].qidx = events[serial].tag.qidx;
            xin_close[side].status = status_ones ? '1 : tt_xin_status_t'($urandom());
          end
        end
        for (int side = 0; side < 2; side++) begin
          if (xout_next[side] < events.size() && events[xout_next[side]].open_cycle < cycle
              && !xout_hold[side] && $urandom_range(0, 99) < xout_chance) begin
            xout_done[side] = 1'b1;
            xout_status[side] = status_ones ? '1 : tt_xout_status_t'($urandom());
            xout_next[side]++;
          end
        end
        // Each finder ends its walk once, in its own cycle after the start
        for (int channel = 0; channel < int'(CHANNELS); channel++) begin
          if (fe_start) walk_due[channel] = cycle + $urandom_range(1, 10);
          if (walk_due[channel] >= 0 && cycle >= walk_due[channel]) begin
            walk_done[channel] = 1'b1;
            walk_due[channel]  = -1;
          end
        end
        if (decision_queue.size() != 0 && cycle >= decision_due[0]) begin
          dec_done = 1'b1;
          dec_done_qidx = events[decision_queue[0]].tag.qidx;
        end
        if (release_queue.size() != 0 && cycle >= release_due[0]) begin
          be_release = 1'b1;
          be_release_bank = release_queue.pop_front();
          void'(release_due.pop_front());
        end
      end
    end
  end

  // STIMULUS
  task automatic step();
    @(negedge clk);
    #0.1;
    pretrigger = 1'b0;
    l1a = 1'b0;
    l1r = 1'b0;
    l2a = 1'b0;
    l2r = 1'b0;
    expect_drop = 1'b0;
    commit_late.valid = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic send_pretrigger(logic [EVNUM_W-1:0] evnum, bit dropped = 1'b0);
    pretrigger = 1'b1;
    pretrigger_evnum = evnum;
    expect_drop = dropped;
  endtask

  task automatic send_l1(logic [EVNUM_W-1:0] evnum, bit accept, bit reject);
    l1a = accept;
    l1r = reject;
    l1_evnum = evnum;
  endtask

  task automatic send_l2(logic [EVNUM_W-1:0] evnum, bit accept, bit reject);
    l2a = accept;
    l2r = reject;
    l2_evnum = evnum;
  endtask

  // Finishes every open event with accepts and waits until the queue has drained
  task automatic drain();
    int waited;
    waited = 0;
    while (waited < 5000) begin
      int oldest_l1;
      int oldest_l2;
      oldest_l1 = -1;
      oldest_l2 = -1;
      foreach (events[serial]) begin
        if (oldest_l1 < 0 && events[serial].state == WAIT_L1) oldest_l1 = serial;
        if (oldest_l2 < 0 && events[serial].state == WAIT_L2) oldest_l2 = serial;
      end
      if (oldest_l1 >= 0) send_l1(events[oldest_l1].evnum, 1'b1, 1'b0);
      if (oldest_l2 >= 0) send_l2(events[oldest_l2].evnum, $urandom_range(0, 1) == 1, 1'b0);
      step();
      step();
      waited++;
      if (oldest_l1 < 0 && oldest_l2 < 0 && queue_free == (QIDX_W + 1)'(DEPTH)
          && expected_cmds.size() == 0 && !meb_readout_valid && next_release == events.size()) begin
        break;
      end
    end
    idle(4);
    check(queue_free == (QIDX_W + 1)'(DEPTH), "queue not empty after the drain");
    check(next_release == events.size(), "bank releases missing after the drain");
    check(expected_cmds.size() == 0, "buffer commands missing after the drain");
  endtask

  function automatic tt_evcfg_t make_cfg(logic [CFGID_W-1:0] cfg_id, logic [LINKS-1:0] enable);
    tt_evcfg_t cfg;
    cfg = '0;
    cfg.cfg_id = cfg_id;
    cfg.link_enable[LINKS-1:0] = enable;
    return cfg;
  endfunction

  function automatic logic [EVNUM_W-1:0] waiting_evnum(trig_state_e state, int position);
    int seen;
    seen = 0;
    foreach (events[serial]) begin
      if (events[serial].state == state) begin
        if (seen == position) return events[serial].evnum;
        seen++;
      end
    end
    return EVNUM_W'($urandom());
  endfunction

  // TESTS
  initial begin
    logic [EVNUM_W-1:0] evnum;
    int serial;
    #0;
    void'($urandom(seed_from_name(seed_name)));
    $display("seed name %s", seed_name);
    errors = 0;
    next_request = 0;
    next_release = 0;
    fe_serial = -1;
    fe_busy = 1'b0;
    fe_started = 1'b0;
    walk_left = '0;
    bank_busy = '0;
    entered = 0;
    expect_busy = 1'b1;
    model_count = '{default: 0};
    dut_count = '{default: 0};
    pretrigger_last = 1'b0;
    expect_drop_last = 1'b0;
    strobe_l1_valid = 1'b0;
    strobe_l2_valid = 1'b0;
    walk_due = '{default: -1};
    auto_close = 1'b1;
    hold_disabled = 1'b0;
    close_chance = 30;
    ready_chance = 100;
    cmd_ready_chance = 100;
    link_next = '{default: 0};
    xcfg = '0;
    xin_hold = '0;
    xout_hold = '0;
    xin_follow = 1'b0;
    xin_chance = 30;
    xout_chance = 30;
    idle_chance = 0;
    idle_hold = '0;
    status_ones = 1'b0;
    xout_next = '{default: 0};
    idle_last = '1;
    xstatus_seen = 0;
    xin_latest_seen = 0;
    pretrigger = 1'b0;
    pretrigger_evnum = '0;
    expect_drop = 1'b0;
    l1a = 1'b0;
    l1r = 1'b0;
    l1_evnum = '0;
    l2a = 1'b0;
    l2r = 1'b0;
    l2_evnum = '0;
    ctrl.slot_thresh = 6'd1;
    ctrl.queue_thresh = 7'd1;
    active_bank = 1'b0;
    evcfg[0] = make_cfg(8'h11, '1);
    evcfg[1] = make_cfg(8'h22, ~(LINKS'(1) << DISABLED_LINK));
    slot_avail = 1'b1;
    slot_next = 5'd3;
    slots_free = 6'd16;
    be_release_bank = 1'b0;
    dec_done_qidx = '0;
    commit_at = '0;
    commit_late = '0;
    late_seen = 0;

    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    if (test_name != "xchg") begin
      // Ordinary event through L1 and L2 accept
      send_pretrigger(24'd100);
      step();
      idle(30);
      send_l1(24'd100, 1'b1, 1'b0);
      step();
      send_l2(24'd100, 1'b1, 1'b0);
      step();
      drain();

      // Front end busy: the second event is not processed, the third takes the other bank
      auto_close = 1'b0;
      send_pretrigger(24'd110);
      step();
      send_pretrigger(24'd111);
      step();
      auto_close = 1'b1;
      idle(60);
      send_pretrigger(24'd112);
      step();
      drain();

      // Unslotted event followed by its strobes, and an L1 before the input closes
      auto_close = 1'b0;
      slot_avail = 1'b0;
      send_pretrigger(24'd200);
      step();
      step();
      slot_avail = 1'b1;
      slot_next  = 5'd7;
      send_pretrigger(24'd201);
      step();
      send_l1(24'd200, 1'b1, 1'b0);
      step();
      send_l1(24'd201, 1'b0, 1'b1);
      send_l2(24'd200, 1'b1, 1'b0);
      step();
      idle(5);
      auto_close = 1'b1;
      drain();

      // Lost L1 and lost L2
      send_pretrigger(24'd300);
      step();
      send_pretrigger(24'd301);
      step();
      send_pretrigger(24'd302);
      step();
      send_pretrigger(24'd303);
      step();
      send_l1(24'd302, 1'b1, 1'b0);
      step();
      send_l1(24'd303, 1'b1, 1'b0);
      step();
      send_l2(24'd303, 1'b0, 1'b1);
      step();
      idle(4);
      drain();

      // A free leaves while the readouts ahead of it wait for the buffer
      cmd_ready_chance = 0;
      for (int event_number = 0; event_number < 7; event_number++) begin
        send_pretrigger(EVNUM_W'(350 + event_number));
        step();
      end
      for (int event_number = 0; event_number < 6; event_number++) begin
        send_l1(EVNUM_W'(350 + event_number), 1'b1, 1'b0);
        step();
        send_l2(EVNUM_W'(350 + event_number), 1'b1, 1'b0);
        step();
      end
      send_l1(24'd356, 1'b0, 1'b1);
      step();
      idle(int'(DEPTH) + FREE_DELAY + 2);
      check(meb_readout_valid && expected_cmds.size() == 6,
            $sformatf("%0d buffer commands waiting, expected the six readouts",
                      expected_cmds.size()));
      cmd_ready_chance = 100;
      drain();

      // Stray strobes: unknown number, both accept and reject, L2 for an event still waiting at L1
      send_pretrigger(24'd400);
      step();
      send_l1(24'd999, 1'b1, 1'b0);
      step();
      send_l1(24'd400, 1'b1, 1'b1);
      send_l2(24'd400, 1'b1, 1'b0);
      step();
      idle(4);
      drain();

      // Pretrigger and strobe in one cycle
      send_pretrigger(24'd500);
      send_l1(24'd500, 1'b1, 1'b0);
      step();
      idle(3);
      drain();

      // Close with a disabled link that closes only after the decision
      active_bank   = 1'b1;
      hold_disabled = 1'b1;
      send_pretrigger(24'd600);
      step();
      step();
      active_bank = 1'b0;
      idle(80);
      check(next_release == events.size() - 1 && events[events.size()-1].dec_done,
            "bank released before the disabled link closed");
      hold_disabled = 1'b0;
      drain();

      // Full queue: the pretrigger past the depth is dropped
      auto_close = 1'b0;
      for (int event_number = 0; event_number < int'(DEPTH); event_number++) begin
        send_pretrigger(EVNUM_W'(700 + event_number));
        step();
      end
      idle(2);
      check(queue_free == '0 && busy, "queue not full and busy after filling");
      send_pretrigger(24'd799, 1'b1);
      step();
      send_l1(24'd799, 1'b1, 1'b0);
      step();
      idle(2);
      auto_close = 1'b1;
      drain();

      // Slot and queue thresholds
      ctrl.slot_thresh = 6'd5;
      slots_free = 6'd4;
      idle(3);
      check(busy, "busy low with fewer free slots than the threshold");
      slots_free = 6'd5;
      idle(3);
      check(!busy, "busy high with enough free slots");
      ctrl.queue_thresh = 7'(DEPTH);
      auto_close = 1'b0;
      send_pretrigger(24'd800);
      step();
      idle(60);
      check(busy, "busy low with fewer free queue entries than the threshold");
      auto_close = 1'b1;
      drain();
      ctrl.queue_thresh = 7'd1;
      ctrl.slot_thresh = 6'd1;
      slots_free = 6'd16;

      // Events opened while the swap waits for the unlock take the late bit when processed
      commit_at.pending = 1'b1;
      commit_at.overdue = 1'b1;
      commit_at.evnum = 24'd1000;
      for (int event_number = 0; event_number < 3; event_number++) begin
        send_pretrigger(EVNUM_W'(1000 + event_number));
        step();
        idle(40);
      end
      commit_at = '0;
      send_pretrigger(24'd1003);
      step();
      idle(4);
      drain();

      // A late write flags the processed entries at or after its number, the entry opened in the
      // cycle of the pulse included. Decisions are held so that the entries wait.
      ready_chance = 0;
      late_seen = 0;
      send_pretrigger(24'h000FFE);
      step();
      idle(40);
      send_pretrigger(24'h001001);
      step();
      commit_late.valid = 1'b1;
      commit_late.evnum = 24'h000FFF;
      idle(1);
      send_pretrigger(24'h001002);
      step();
      idle(4);
      check(late_seen == 1, $sformatf("late write flagged %0d events", late_seen));
      ready_chance = 100;
      drain();
    end

    // EXCHANGE
    // Every exchange test starts with the front end and both back-end banks free
    idle(30);

    // The input waits for the receiver close of every enabled input side
    xcfg[0].enable = 4'b0011;
    xcfg[1].enable = 4'b0001;
    active_bank = 1'b0;
    xin_hold = 2'b11;
    serial = events.size();
    send_pretrigger(24'd2000);
    step();
    idle(40);
    check(events[serial].links_closed_cycle >= 0 && !fe_started && next_request == serial,
          "input closed before the exchange inputs");
    xin_hold = 2'b01;
    idle(20);
    check(events[serial].xin_closed == 2'b10 && !fe_started && next_request == serial,
          "input closed with the lower exchange input open");
    xin_hold = 2'b00;
    idle(20);
    check(fe_started && next_request == serial + 1, "input open after both exchange inputs closed");
    drain();
    idle(30);

    // A disabled input side is not awaited, and neither input of a not-processed event
    active_bank = 1'b1;
    xin_hold = 2'b10;
    serial = events.size();
    send_pretrigger(24'd2010);
    step();
    step();
    active_bank = 1'b0;
    idle(40);
    check(fe_started && next_request == serial + 1, $sformatf(
          "input waited for a disabled upper input: %p", events[serial]));
    xin_hold = 2'b00;
    drain();
    idle(30);
    xcfg[1].enable = 4'b1100;
    active_bank = 1'b1;
    xin_hold = 2'b11;
    serial = events.size();
    send_pretrigger(24'd2011);
    step();
    step();
    active_bank = 1'b0;
    idle(40);
    check(fe_started && next_request == serial + 1, "input waited for an exchange output");
    xin_hold = 2'b00;
    drain();
    idle(30);
    auto_close = 1'b0;
    xin_hold = 2'b11;
    serial = events.size() + 1;
    send_pretrigger(24'd2020);
    step();
    send_pretrigger(24'd2021);
    step();
    auto_close = 1'b1;
    idle(40);
    check(!events[serial].tag.processed && events[serial].input_closed_cycle >= 0
            && events[serial - 1].input_closed_cycle < 0,
          "not-processed event awaits an exchange input");
    xin_hold = 2'b00;
    idle(40);
    check(next_request == serial + 1, "not-processed event not requested after its links closed");
    drain();
    idle(30);

    // The decision request waits for the report of both collectors, the front end does not
    xcfg[0].enable = 4'b1111;
    xout_hold = 2'b11;
    serial = events.size();
    send_pretrigger(24'd2030);
    step();
    idle(40);
    check(events[serial].input_closed_cycle >= 0 && fe_started && next_request == serial,
          "decision request before the collectors reported");
    xout_hold = 2'b01;
    idle(20);
    check(next_request == serial, "decision request before the lower collector reported");
    xout_hold = 2'b00;
    idle(20);
    check(next_request == serial + 1, "no decision request after both collectors reported");
    drain();
    idle(30);

    // A late report of one collector holds the bank and the queue entries
    xout_hold = 2'b10;
    serial = events.size();
    send_pretrigger(24'd2040);
    step();
    idle(30);
    send_pretrigger(24'd2041);
    step();
    send_l1(24'd2040, 1'b1, 1'b0);
    step();
    send_l1(24'd2041, 1'b1, 1'b0);
    send_l2(24'd2040, 1'b1, 1'b0);
    step();
    send_l2(24'd2041, 1'b0, 1'b1);
    step();
    idle(60);
    check(next_release == serial && queue_free == (QIDX_W + 1)'(DEPTH - 2)
            && events[serial + 1].xout_done_cycle[0] >= 0,
          "bank released or entry retired before the upper collector reported");
    xout_hold = 2'b00;
    drain();
    idle(30);

    // Exchange status of each side, masked by the enables of the event's bank
    status_ones = 1'b1;
    xcfg[0].enable = 4'b0101;
    xcfg[1].enable = 4'b1010;
    xstatus_seen = 0;
    send_pretrigger(24'd2050);
    step();
    idle(40);
    drain();
    idle(30);
    active_bank = 1'b1;
    send_pretrigger(24'd2051);
    step();
    step();
    active_bank = 1'b0;
    idle(40);
    drain();
    idle(30);
    auto_close = 1'b0;
    send_pretrigger(24'd2052);
    step();
    send_pretrigger(24'd2053);
    step();
    auto_close = 1'b1;
    drain();
    idle(30);
    check(xstatus_seen == 3, $sformatf("%0d requests with an exchange status, expected 3",
                                       xstatus_seen));
    status_ones = 1'b0;

    // The front end waits for the import queues
    xcfg[0].enable = 4'b0011;
    idle_hold = LAYERS'(4);
    serial = events.size();
    send_pretrigger(24'd2060);
    step();
    idle(40);
    check(events[serial].input_closed_cycle >= 0 && !fe_started,
          "front end started with imports queued");
    idle_hold = '0;
    idle(3);
    check(fe_started, "front end not started once the imports drained");
    drain();
    idle(30);

    // A receiver close after the last link close is the last input, one soon after it is not
    xin_latest_seen = 0;
    xin_hold = 2'b11;
    serial = events.size();
    send_pretrigger(24'd2070);
    step();
    idle(40);
    xin_hold = 2'b00;
    drain();
    idle(30);
    check(events[serial].xin_latest, "late receiver close not taken as the last input");
    close_chance = 10;
    xin_follow = 1'b1;
    serial = events.size();
    send_pretrigger(24'd2071);
    step();
    drain();
    idle(30);
    check(!events[serial].xin_latest && xin_latest_seen == 1,
          "receiver close taken over a later link close");
    xin_follow = 1'b0;
    close_chance = 30;

    // Random traffic
    evnum = 24'h1000;
    xcfg[0].enable = 4'b1111;
    xcfg[1].enable = 4'b0110;
    xin_chance = 15;
    xout_chance = 20;
    idle_chance = 20;
    close_chance = 20;
    ready_chance = 60;
    cmd_ready_chance = 70;
    for (int step_count = 0; step_count < int'(RANDOM_CYCLES); step_count++) begin
      if (queue_free > 7'd2 && $urandom_range(0, 11) == 0) begin
        evnum = evnum + EVNUM_W'($urandom_range(0, 3));
        active_bank = $urandom_range(0, 3) == 0;
        slot_avail = $urandom_range(0, 4) != 0;
        slot_next = SLOT_W'($urandom());
        send_pretrigger(evnum);
      end
      // Mostly the oldest waiting event, some skipping one (lost), some strays
      if ($urandom_range(0, 9) == 0) begin
        int choice;
        bit accept;
        choice = $urandom_range(0, 99);
        accept = $urandom_range(0, 3) != 0;
        if (choice < 75) send_l1(waiting_evnum(WAIT_L1, 0), accept, !accept);
        else if (choice < 85) send_l1(waiting_evnum(WAIT_L1, 1), 1'b1, 1'b0);
        else if (choice < 95) send_l1(EVNUM_W'($urandom()), 1'b0, 1'b1);
        else send_l1(waiting_evnum(WAIT_L1, 0), 1'b1, 1'b1);
      end
      if ($urandom_range(0, 9) == 0) begin
        int choice;
        bit accept;
        choice = $urandom_range(0, 99);
        accept = $urandom_range(0, 1) == 1;
        if (choice < 80) send_l2(waiting_evnum(WAIT_L2, 0), accept, !accept);
        else if (choice < 90) send_l2(waiting_evnum(WAIT_L2, 1), 1'b1, 1'b0);
        else send_l2(waiting_evnum(WAIT_L1, 0), 1'b1, 1'b0);
      end
      slots_free = (SLOT_W + 1)'($urandom_range(0, 16));
      if ($urandom_range(0, 49) == 0) begin
        commit_at.pending = $urandom_range(0, 3) != 0;
        commit_at.any = $urandom_range(0, 5) == 0;
        commit_at.overdue = commit_at.pending && $urandom_range(0, 3) == 0;
        commit_at.evnum = evnum + EVNUM_W'($urandom_range(0, 8)) - EVNUM_W'(4);
      end
      step();
      if ($urandom_range(0, 199) == 0) begin
        commit_late.valid = 1'b1;
        commit_late.evnum = evnum - EVNUM_W'($urandom_range(0, 6));
      end
    end
    commit_at = '0;
    close_chance = 40;
    ready_chance = 100;
    cmd_ready_chance = 100;
    xin_chance = 50;
    xout_chance = 50;
    idle_chance = 0;
    drain();

    // TOTALS
    idle(4);
    for (int counter = 0; counter < 7; counter++) begin
      check(
          dut_count[counter] == model_count[counter], $sformatf(
          "counter %0d counted %0d, expected %0d", counter, dut_count[counter], model_count[counter]
          ));
    end
    check(next_request == events.size(), "decision requests missing");
    $display("event sequencer: %0d events, %0d lost L1, %0d lost L2, %0d stray L1, %0d stray L2",
             events.size(), model_count[3], model_count[4], model_count[5], model_count[6]);
    $display("late commit: %0d events flagged by a late write", late_seen);
    $display("exchange: %0d requests with a status, %0d with a receiver close as the last input",
             xstatus_seen, xin_latest_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
