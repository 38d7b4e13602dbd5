// Unit testbench of the multievent buffer against a packet model in the testbench.
module tb_meb;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned LINKS = tt_links(BUILD);
  localparam int unsigned EVENTS = BUILD.events;
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned TRACK_SLOTS = 2 * ((tt_cand_slots(BUILD) + 1) / 2);
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  // EVENT RECORD
  /* verilator lint_off DECLFILENAME */  // the event record is local to this testbench
  /* verilator lint_off UNUSEDSIGNAL */  // members are read through handles, which the lint does not follow
  class event_c;
    int unsigned id;
    logic [EVNUM_W-1:0] evnum;
    logic [CFGID_W-1:0] cfg_id;
    bit processed;
    bit slotted;
    logic [SLOT_W-1:0] slot;
    bit allocated;
    logic [31:0] words[LINKS][$];
    tt_link_err_t err[LINKS];
    bit closed[LINKS];
    logic [63:0] records[$];
    tt_xside_status_t xstatus[2];  // exchange status of the lower and upper side
    bit readout;  // L2 accept, otherwise rejected
    bit command_sent;
    int unsigned link_ticket[LINKS];
    int unsigned track_ticket;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  string test_name;
  string seed_name;

  // DUT PORTS
  logic slot_avail;
  logic [SLOT_W-1:0] slot_next;
  logic [SLOT_W:0] slots_free;
  logic alloc_valid;
  tt_meb_alloc_t alloc;
  logic [LINKS-1:0] raw_valid;
  tt_raw_wr_t [LINKS-1:0] raw;
  logic [LINKS-1:0] close_valid;
  tt_close_t [LINKS-1:0] close;
  logic trk_wr_valid;
  tt_trk_wr_t trk_wr;

  // Per-link drivers write separate elements, so every link gets its own variable
  logic link_raw_valid[LINKS];
  tt_raw_wr_t link_raw[LINKS];
  logic link_close_valid[LINKS];
  tt_close_t link_close[LINKS];

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      raw_valid[link] = link_raw_valid[link];
      raw[link] = link_raw[link];
      close_valid[link] = link_close_valid[link];
      close[link] = link_close[link];
    end
  end
  logic trk_done_valid;
  tt_trk_done_t trk_done;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot;
  logic cmd_valid;
  tt_meb_cmd_t cmd;
  logic cmd_ready;
  logic daq_tvalid;
  logic daq_tready;
  logic [WORD_W-1:0] daq_tdata;
  logic daq_tlast;
  logic readout;

  tt_meb #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .slot_avail_o       (slot_avail),
      .slot_next_o        (slot_next),
      .slots_free_o       (slots_free),
      .alloc_valid_i      (alloc_valid),
      .alloc_i            (alloc),
      .raw_valid_i        (raw_valid),
      .raw_i              (raw),
      .close_valid_i      (close_valid),
      .close_i            (close),
      .trk_wr_valid_i     (trk_wr_valid),
      .trk_wr_i           (trk_wr),
      .trk_done_valid_i   (trk_done_valid),
      .trk_done_i         (trk_done),
      .free_valid_i       (free_valid),
      .free_slot_i        (free_slot),
      .readout_cmd_valid_i(cmd_valid),
      .readout_cmd_i      (cmd),
      .readout_cmd_ready_o(cmd_ready),
      .daq_tvalid_o       (daq_tvalid),
      .daq_tready_i       (daq_tready),
      .daq_tdata_o        (daq_tdata),
      .daq_tlast_o        (daq_tlast),
      .readout_o          (readout)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("%0d packets expected, %0d beats pending, %0d slots free",
                 expected_packets.size(), packet_beats.size(), slots_free);
        $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // MODEL STATE
  event_c events[$];
  event_c expected_packets[$];
  int unsigned packets_seen;
  int unsigned status_packets;
  int unsigned readout_pulses;
  int unsigned ready_percent;
  int unsigned link_word_percent;
  int unsigned max_events;

  // Links and the formatter serve events in creation order, whatever order their drivers start in
  int unsigned link_ticket[LINKS];
  int unsigned link_serving[LINKS];
  int unsigned track_ticket;
  int unsigned track_serving;

  // Expected DAQ beats of an event, written from the readout format
  function automatic void expected_beats(event_c ev, ref logic [63:0] beats[$]);
    logic [63:0] beat;
    logic [SUMMARY_W-1:0] summary;
    beats.delete();
    beat = '0;
    beat[63:62] = 2'b10;
    beat[61] = !ev.slotted;
    beat[60] = !ev.processed;
    beat[31:24] = ev.cfg_id;
    beat[23:0] = ev.evnum;
    if (!ev.slotted) begin
      beats.push_back(beat);
      return;
    end
    beat[59:50] = 10'(ev.records.size());
    beats.push_back(beat);
    summary = '0;
    for (int link = 0; link < LINKS; link++) begin
      int count;
      count = ev.words[link].size();
      beat = '0;
      beat[61:58] = 4'(link);
      beat[57] = ev.err[link].timeout;
      beat[56] = ev.err[link].framing;
      beat[55] = ev.err[link].parity;
      beat[54] = ev.err[link].capacity;
      beat[7:0] = 8'(count);
      beats.push_back(beat);
      for (int index = 0; index < count; index += 2) begin
        beat = '0;
        beat[31:0] = ev.words[link][index];
        if (index + 1 < count) beat[63:32] = ev.words[link][index+1];
        beats.push_back(beat);
      end
      summary[3*link+2] = ev.err[link].timeout;
      summary[3*link+1] = ev.err[link].framing || ev.err[link].capacity;
      summary[3*link]   = ev.err[link].parity;
    end
    beat = '0;
    beat[63:62] = 2'b01;
    beat[9:0] = 10'(ev.records.size());
    beats.push_back(beat);
    foreach (ev.records[r]) beats.push_back(ev.records[r]);
    beat = '0;
    beat[63:62] = 2'b11;
    beat[SUMMARY_W-1:0] = summary;
    for (int side = 0; side < 2; side++) begin
      int base;
      base = side == 0 ? 48 : 55;
      beat[base+0] = ev.xstatus[side].in.error;
      beat[base+1] = ev.xstatus[side].in.missing;
      beat[base+2] = ev.xstatus[side].in.timeout;
      beat[base+3] = ev.xstatus[side].in.flagged;
      beat[base+4] = ev.xstatus[side].in.cut;
      beat[base+5] = ev.xstatus[side].out[0];
      beat[base+6] = ev.xstatus[side].out[1];
    end
    beats.push_back(beat);
  endfunction

  // DAQ MONITOR
  logic [63:0] packet_beats[$];
  logic [63:0] model_beats[$];
  int unsigned packet_first_cycle;
  int unsigned last_packet_cycles;
  int unsigned last_packet_beats;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && readout) readout_pulses++;
      if (rst_n && daq_tvalid && daq_tready) begin
        if (packet_beats.size() == 0) packet_first_cycle = cycle;
        packet_beats.push_back(daq_tdata);
        if (daq_tlast) begin
          if (expected_packets.size() == 0) begin
            $error("packet with no readout requested");
            errors++;
          end else begin
            event_c ev;
            ev = expected_packets.pop_front();
            expected_beats(ev, model_beats);
            if (model_beats.size() != packet_beats.size()) begin
              $error("event %0d: %0d beats, expected %0d", ev.evnum, packet_beats.size(),
                     model_beats.size());
              errors++;
            end else begin
              foreach (model_beats[i]) begin
                if (model_beats[i] !== packet_beats[i]) begin
                  $error("event %0d beat %0d: %h, expected %h", ev.evnum, i, packet_beats[i],
                         model_beats[i]);
                  errors++;
                  break;
                end
              end
            end
          end
          if (packet_beats[$][63:62] == 2'b11 && packet_beats[$][61:48] != '0) status_packets++;
          last_packet_cycles = cycle - packet_first_cycle + 1;
          last_packet_beats  = packet_beats.size();
          packets_seen++;
          packet_beats.delete();
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) daq_tready <= 1'b0;
    else daq_tready <= $urandom_range(99) < ready_percent;
  end

  // DRIVER HELPERS
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic event_c new_event(bit processed);
    event_c ev;
    ev = new();
    ev.id = events.size();
    ev.evnum = EVNUM_W'(24'h10_0000 + ev.id * 7);
    ev.cfg_id = CFGID_W'($urandom);
    ev.processed = processed;
    for (int link = 0; link < LINKS; link++) begin
      ev.err[link] = tt_link_err_t'(4'($urandom));
      ev.link_ticket[link] = link_ticket[link]++;
    end
    ev.track_ticket = track_ticket++;
    for (int side = 0; side < 2; side++) begin
      ev.xstatus[side] = processed && $urandom_range(2) != 0 ? tt_xside_status_t'($urandom) : '0;
    end
    events.push_back(ev);
    return ev;
  endfunction

  // An event opens for one cycle and takes the slot offered in that cycle, if there is one
  task automatic allocate(event_c ev);
    @(posedge clk);
    alloc_valid <= 1'b1;
    alloc.evnum <= ev.evnum;
    alloc.processed <= ev.processed;
    @(posedge clk);
    ev.slotted = slot_avail;
    ev.slot = slot_next;
    alloc_valid <= 1'b0;
    ev.allocated = 1'b1;
  endtask

  // One link's words of one event at the given rate, then its close
  task automatic send_link(event_c ev, int link, int unsigned count, int unsigned percent,
                           bit close_with_last);
    int unsigned index;
    logic [31:0] word;
    if (link < 0 || link >= LINKS) $fatal(1, "no link %0d", link);
    while (link_serving[link] != ev.link_ticket[link] || !ev.allocated) @(posedge clk);
    if (ev.slotted) begin
      for (index = 0; index < count; index++) begin
        @(posedge clk);
        while ($urandom_range(
            99
        ) >= percent) begin
          link_raw_valid[link]   <= 1'b0;
          link_close_valid[link] <= 1'b0;
          @(posedge clk);
        end
        word = $urandom;
        ev.words[link].push_back(word);
        link_raw_valid[link] <= 1'b1;
        link_raw[link].slot <= ev.slot;
        link_raw[link].index <= INDEX_W'(index);
        link_raw[link].word <= word;
        link_close_valid[link] <= 1'b0;
        if (close_with_last && index == count - 1) begin
          link_close_valid[link] <= 1'b1;
          link_close[link] <= close_for(ev, COUNT_W'(ev.words[link].size()), ev.err[link]);
        end
      end
    end
    if (!(close_with_last && ev.slotted && count != 0)) begin
      @(posedge clk);
      link_raw_valid[link] <= 1'b0;
      repeat ($urandom_range(2)) @(posedge clk);
      link_close_valid[link] <= 1'b1;
      link_close[link] <= close_for(ev, COUNT_W'(ev.words[link].size()), ev.err[link]);
    end
    @(posedge clk);
    link_raw_valid[link]   <= 1'b0;
    link_close_valid[link] <= 1'b0;
    ev.closed[link] = 1'b1;
    link_serving[link]++;
  endtask

  function automatic tt_close_t close_for(event_c ev, logic [COUNT_W-1:0] count, tt_link_err_t err);
    tt_close_t value;
    value = '0;
    value.slot_valid = ev.slotted;
    value.slot = ev.slot;
    value.count = count;
    value.err = err;
    value.last_time = tt_time_t'(cycle);
    return value;
  endfunction

  function automatic bit all_closed(event_c ev);
    foreach (ev.closed[link]) if (!ev.closed[link]) return 1'b0;
    return 1'b1;
  endfunction

  // Formatter: records after the input has closed, one per cycle at the given rate, then trk_done
  task automatic send_tracks(event_c ev, int unsigned count, int unsigned percent);
    int unsigned index;
    logic [63:0] record;
    while (track_serving != ev.track_ticket || !all_closed(ev)) @(posedge clk);
    if (!ev.slotted) begin
      track_serving++;
      return;
    end
    for (index = 0; index < count; index++) begin
      @(posedge clk);
      while ($urandom_range(
          99
      ) >= percent) begin
        trk_wr_valid <= 1'b0;
        @(posedge clk);
      end
      record = {2'b01, 30'($urandom), 32'($urandom)};
      ev.records.push_back(record);
      trk_wr_valid  <= 1'b1;
      trk_wr.slot   <= ev.slot;
      trk_wr.index  <= CSLOT_W'(index);
      trk_wr.record <= tt_record_t'(record);
    end
    @(posedge clk);
    trk_wr_valid <= 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
    trk_done_valid <= 1'b1;
    trk_done.slot  <= ev.slot;
    trk_done.count <= TRACKS_W'(count);
    trk_done.xstatus[0] <= ev.xstatus[0];
    trk_done.xstatus[1] <= ev.xstatus[1];
    @(posedge clk);
    trk_done_valid <= 1'b0;
    track_serving++;
  endtask

  // Every link with the same word count, in the background
  task automatic start_links(event_c ev, int unsigned words, bit close_with_last);
    for (int link = 0; link < LINKS; link++) begin
      automatic int l = link;
      fork
        send_link(ev, l, words, 100, close_with_last);
      join_none
    end
  endtask

  // Every link with the same word count, then the formatter, all in the background
  task automatic start_event(event_c ev, int unsigned words, bit close_with_last,
                             int unsigned tracks);
    start_links(ev, words, close_with_last);
    fork
      send_tracks(ev, tracks, 100);
    join_none
  endtask

  // A free is a single cycle on its own port, a readout waits for ready
  task automatic send_command(event_c ev, bit accept);
    while (!ev.allocated) @(posedge clk);
    ev.readout = accept;
    if (!ev.slotted && !accept) begin
      ev.command_sent = 1'b1;
      return;
    end
    @(posedge clk);
    if (!accept) begin
      free_valid <= 1'b1;
      free_slot  <= ev.slot;
      @(posedge clk);
      free_valid <= 1'b0;
      ev.command_sent = 1'b1;
      return;
    end
    cmd_valid <= 1'b1;
    cmd.op <= MEB_READOUT;
    cmd.slot_valid <= ev.slotted;
    cmd.slot <= ev.slot;
    cmd.evnum <= ev.evnum;
    cmd.cfg_id <= ev.cfg_id;
    cmd.processed <= ev.processed;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    expected_packets.push_back(ev);
    ev.command_sent = 1'b1;
  endtask

  task automatic wait_idle();
    while (expected_packets.size() != 0 || packet_beats.size() != 0 || int'(slots_free) != EVENTS)
      @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic check(bit condition, string message);
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  // SCENARIOS
  // Allocation order with the oldest slot held while later slots are freed
  task automatic run_alloc_order();
    event_c held[$];
    event_c ev;
    ready_percent = 100;
    for (int n = 0; n < EVENTS; n++) begin
      ev = new_event(1'b1);
      allocate(ev);
      check(ev.slotted && ev.slot == SLOT_W'(n), $sformatf(
            "fill: slot %0d, expected %0d", ev.slot, n));
      held.push_back(ev);
    end
    ev = new_event(1'b0);
    allocate(ev);
    check(!ev.slotted, "slot offered while the buffer is full");
    start_event(ev, 0, 1'b0, 0);
    fork
      send_command(ev, 1'b1);
    join_none
    foreach (held[n]) start_event(held[n], 2, 1'b0, 1);
    while (!all_closed(held[EVENTS-1])) @(posedge clk);
    wait_cycles(20);
    // Reject slots 3 to 7, keep 0 to 2 and the rest held
    for (int n = 3; n < 8; n++) send_command(held[n], 1'b0);
    wait_cycles(4);
    check(int'(slots_free) == 5, $sformatf("%0d slots free after five rejects", slots_free));
    for (int n = 3; n < 8; n++) begin
      ev = new_event(1'b1);
      allocate(ev);
      check(ev.slotted && ev.slot == SLOT_W'(n), $sformatf(
            "reuse: slot %0d, expected %0d", ev.slot, n));
      held.push_back(ev);
    end
    ev = new_event(1'b1);
    allocate(ev);
    check(!ev.slotted, "slot offered with every slot held");
    start_event(ev, 0, 1'b0, 0);
    send_command(ev, 1'b0);
    // Free slot 1 and 12: ring order after slot 7 gives 12 first
    send_command(held[1], 1'b0);
    send_command(held[12], 1'b0);
    wait_cycles(4);
    for (int n = 0; n < 2; n++) begin
      ev = new_event(1'b1);
      allocate(ev);
      check(ev.slotted && ev.slot == SLOT_W'(n == 0 ? 12 : 1), $sformatf(
            "ring order: slot %0d, expected %0d", ev.slot, n == 0 ? 12 : 1));
      held.push_back(ev);
    end
    // Release everything in event order
    for (int n = 0; n < held.size(); n++) begin
      automatic event_c slot_event = held[n];
      if (n == 1 || n == 12 || (n >= 3 && n < 8)) continue;
      if (n >= EVENTS) start_event(slot_event, 3, 1'b1, 2);
      send_command(slot_event, n % 2 == 0);
    end
    wait_idle();
  endtask

  // Random traffic: segment counts, close timing, track counts, commands and backpressure
  task automatic run_random(int unsigned count);
    event_c ev;
    for (int n = 0; n < count; n++) begin
      automatic event_c fork_event;
      ev = new_event(1'($urandom_range(1)));
      fork_event = ev;
      wait_cycles($urandom_range(40));
      allocate(ev);
      for (int link = 0; link < LINKS; link++) begin
        automatic int l = link;
        automatic int unsigned words;
        words = $urandom_range(3) == 0 ? SEGS : $urandom_range(SEGS);
        if ($urandom_range(5) == 0) words = 0;
        fork
          send_link(fork_event, l, words, link_word_percent, 1'($urandom_range(1)));
        join_none
      end
      fork
        send_tracks(fork_event, fork_event.processed ? $urandom_range(TRACK_SLOTS) : 0, 80);
        begin
          wait_cycles($urandom_range(150));
          if (fork_event.id != 0) begin
            while (!events[fork_event.id-1].command_sent) @(posedge clk);
          end
          send_command(fork_event, $urandom_range(2) != 0);
        end
      join_none
    end
    // Commands leave in event order
    while (!events[events.size()-1].command_sent) @(posedge clk);
    wait_idle();
  endtask

  // DR-8: every link and the track ring written at full rate while a full event is read out
  task automatic run_rate();
    event_c target;
    event_c fillers[$];
    int unsigned total_words;
    int unsigned packets_before;
    ready_percent = 100;
    packets_before = packets_seen;
    target = new_event(1'b1);
    allocate(target);
    start_event(target, SEGS, 1'b1, TRACK_SLOTS);
    while (track_serving == target.track_ticket) @(posedge clk);
    wait_cycles(4);
    for (int n = 0; n < 6; n++) begin
      event_c ev;
      ev = new_event(1'b1);
      allocate(ev);
      fillers.push_back(ev);
    end
    fork
      send_command(target, 1'b1);
    join_none
    foreach (fillers[n]) start_event(fillers[n], SEGS, 1'b1, TRACK_SLOTS);
    while (packets_seen == packets_before) @(posedge clk);
    total_words = last_packet_beats;
    $display("readout rate: %0d beats in %0d cycles under full-rate writes", total_words,
             last_packet_cycles);
    check(last_packet_cycles == total_words, "readout slowed by writes on the same rings");
    foreach (fillers[n]) send_command(fillers[n], 1'b0);
    wait_idle();
  endtask

  // Reject while writes are outstanding, and an overflow header-only readout
  task automatic run_free_outstanding();
    event_c ev;
    event_c lost;
    event_c fillers[$];
    ready_percent = 60;
    ev = new_event(1'b1);
    allocate(ev);
    fork
      send_link(ev, 0, 10, 100, 1'b0);
    join_none
    wait_cycles(3);
    send_command(ev, 1'b0);
    for (int link = 1; link < LINKS; link++) begin
      automatic int l = link;
      fork
        send_link(ev, l, 5, 50, 1'b0);
      join_none
    end
    while (!all_closed(
        ev
    )) begin
      @(posedge clk);
      check(int'(slots_free) == EVENTS - 1, "slot freed before its input closed");
    end
    repeat (30) begin
      @(posedge clk);
      check(int'(slots_free) == EVENTS - 1, "slot freed before its tracks were written");
    end
    fork
      send_tracks(ev, 0, 100);
    join_none
    wait_cycles(10);
    check(int'(slots_free) == EVENTS, "rejected slot not freed after its writes");
    // Fill the buffer, then read out an event that got no slot ahead of a stored one
    for (int n = 0; n < EVENTS; n++) begin
      ev = new_event(1'b1);
      allocate(ev);
      fillers.push_back(ev);
    end
    lost = new_event(1'b1);
    allocate(lost);
    check(!lost.slotted, "slot offered while the buffer is full");
    start_event(lost, 0, 1'b0, 0);
    send_command(lost, 1'b1);
    foreach (fillers[n]) begin
      automatic event_c filler = fillers[n];
      for (int link = 0; link < LINKS; link++) begin
        automatic int l = link;
        fork
          send_link(filler, l, $urandom_range(4), 100, 1'b0);
        join_none
      end
      fork
        send_tracks(filler, $urandom_range(3), 100);
      join_none
      send_command(filler, 1'b1);
    end
    wait_idle();
  endtask

  // A link closes its event three cycles after the marker, so the next event's first words can
  // reach the buffer before that close. Here the close of the older event meets the newer
  // event's index 0 while the older event's last even word still waits for its partner.
  task automatic send_overlap(event_c older, event_c newer, int link, int unsigned older_words,
                              int unsigned newer_words);
    logic [31:0] word;
    if (link < 0 || link >= LINKS) $fatal(1, "no link %0d", link);
    if (older_words % 2 == 0 || newer_words == 0) $fatal(1, "overlap needs an odd older count");
    while (link_serving[link] != older.link_ticket[link] || !older.allocated || !newer.allocated)
      @(posedge clk);

    // Older event, odd count
    for (int unsigned index = 0; index < older_words; index++) begin
      @(posedge clk);
      word = $urandom;
      older.words[link].push_back(word);
      link_raw_valid[link] <= 1'b1;
      link_raw[link].slot  <= older.slot;
      link_raw[link].index <= INDEX_W'(index);
      link_raw[link].word  <= word;
    end
    @(posedge clk);
    link_raw_valid[link] <= 1'b0;

    // Newer event, index 0 together with the older close
    for (int unsigned index = 0; index < newer_words; index++) begin
      @(posedge clk);
      word = $urandom;
      newer.words[link].push_back(word);
      link_raw_valid[link] <= 1'b1;
      link_raw[link].slot <= newer.slot;
      link_raw[link].index <= INDEX_W'(index);
      link_raw[link].word <= word;
      link_close_valid[link] <= index == 0;
      if (index == 0) begin
        link_close[link] <= close_for(older, COUNT_W'(older_words), older.err[link]);
      end
    end
    @(posedge clk);
    link_raw_valid[link]   <= 1'b0;
    link_close_valid[link] <= 1'b0;
    older.closed[link] = 1'b1;
    link_serving[link]++;

    // Newer close two cycles after its last word
    wait_cycles(2);
    link_close_valid[link] <= 1'b1;
    link_close[link] <= close_for(newer, COUNT_W'(newer_words), newer.err[link]);
    @(posedge clk);
    link_close_valid[link] <= 1'b0;
    newer.closed[link] = 1'b1;
    link_serving[link]++;
  endtask

  // A processed event followed closely by a not-processed one on one link, first with a single
  // newer word and then with three
  task automatic run_close_overlap();
    int unsigned newer_words[2] = '{1, 3};
    ready_percent = 100;
    foreach (newer_words[round]) begin
      event_c older;
      event_c newer;
      int target;
      older  = new_event(1'b1);
      newer  = new_event(1'b0);
      target = $urandom_range(LINKS - 1);
      allocate(older);
      allocate(newer);
      for (int link = 0; link < LINKS; link++) begin
        automatic int l = link;
        if (l == target) continue;
        fork
          begin
            send_link(older, l, 2, 100, 1'b0);
            send_link(newer, l, 1, 100, 1'b0);
          end
        join_none
      end
      fork
        send_tracks(older, 2, 100);
        send_tracks(newer, 0, 100);
      join_none
      send_overlap(older, newer, target, 2 * round + 3, newer_words[round]);
      send_command(older, 1'b1);
      send_command(newer, 1'b1);
      wait_idle();
    end
  endtask

  // A free applied from two cycles before to two cycles after the slot completes with its trk_done
  task automatic run_free_at_completion();
    event_c ev;
    ready_percent = 100;
    for (int offset = -2; offset <= 2; offset++) begin
      ev = new_event(1'b1);
      allocate(ev);
      check(ev.slotted, "no slot for the event of the free");
      start_links(ev, 3, 1'b0);
      while (track_serving != ev.track_ticket || !all_closed(ev)) @(posedge clk);
      wait_cycles(3);
      ev.readout = 1'b0;
      for (int step = 0; step < 6; step++) begin
        @(posedge clk);
        trk_done_valid <= step == 2;
        trk_done.slot <= ev.slot;
        trk_done.count <= '0;
        trk_done.xstatus[0] <= ev.xstatus[0];
        trk_done.xstatus[1] <= ev.xstatus[1];
        free_valid <= step == 2 + offset;
        free_slot <= ev.slot;
      end
      @(posedge clk);
      trk_done_valid <= 1'b0;
      free_valid <= 1'b0;
      ev.command_sent = 1'b1;
      track_serving++;
      wait_cycles(8);
      check(int'(slots_free) == EVENTS, $sformatf(
            "slot %0d not returned with its free %0d cycles from its completion", ev.slot, offset));
    end

    // One readout after them, so the run ends with a packet
    ev = new_event(1'b1);
    allocate(ev);
    start_event(ev, 2, 1'b0, 1);
    send_command(ev, 1'b1);
    wait_idle();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if ($value$plusargs("seed=%s", seed_name)) begin
      int unsigned seed;
      seed = 32'd2166136261;
      foreach (seed_name[i]) seed = (seed ^ 32'(seed_name[i])) * 32'd16777619;
      process::self().srandom(seed);
    end
    if (!$value$plusargs("events=%d", max_events)) max_events = 40;
    cycle = 0;
    errors = 0;
    packets_seen = 0;
    status_packets = 0;
    readout_pulses = 0;
    ready_percent = 100;
    link_word_percent = 100;
    rst_n = 1'b1;
    alloc_valid = 1'b0;
    alloc = '0;
    foreach (link_raw_valid[link]) begin
      link_raw_valid[link] = 1'b0;
      link_raw[link] = '0;
      link_close_valid[link] = 1'b0;
      link_close[link] = '0;
    end
    trk_wr_valid = 1'b0;
    trk_wr = '0;
    trk_done_valid = 1'b0;
    trk_done = '0;
    free_valid = 1'b0;
    free_slot = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    foreach (link_ticket[link]) begin
      link_ticket[link]  = 0;
      link_serving[link] = 0;
    end
    track_ticket  = 0;
    track_serving = 0;
    #1 rst_n = 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    check(slot_avail && slot_next == 0 && int'(slots_free) == EVENTS,
          "reset state of the slot offer");

    if (test_name inside {"all", "alloc"}) run_alloc_order();
    if (test_name inside {"all", "free"}) run_free_outstanding();
    if (test_name inside {"all", "rate"}) run_rate();
    if (test_name inside {"all", "overlap"}) run_close_overlap();
    if (test_name inside {"all", "completion"}) run_free_at_completion();
    if (test_name inside {"all", "random"}) begin
      ready_percent = 100;
      link_word_percent = 70;
      run_random(max_events);
    end
    if (test_name inside {"all", "backpressure"}) begin
      ready_percent = 40;
      link_word_percent = 100;
      run_random(max_events);
    end
    if (!(test_name inside {"all", "alloc", "free", "rate", "overlap", "completion", "random", "backpressure"})) begin
      $fatal(1, "unknown test %s", test_name);
    end

    wait_cycles(4);
    check(readout_pulses == packets_seen, $sformatf(
          "%0d readout pulses for %0d packets", readout_pulses, packets_seen));
    check(status_packets != 0, "no trailer carried an exchange status");
    $display("%0d events, %0d packets, %0d with an exchange status, %0d cycles", events.size(),
             packets_seen, status_packets, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
