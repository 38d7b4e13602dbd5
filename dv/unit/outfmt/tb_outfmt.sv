// Unit testbench of the output formatter against a model of the merger packets and track ring writes.
module tb_outfmt;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned SLOTS = tt_cand_slots(BUILD);
  localparam int unsigned WatchdogCycles = 600_000;
  // Edge capacity of the interface specification, by layer count
  localparam int unsigned EdgeSegs = BUILD.layers <= 4 ? 12 : BUILD.layers == 5 ? 9 :
      BUILD.layers == 6 ? 7 : BUILD.layers == 7 ? 5 : 4;
  // Merger queue of the microarchitecture: the largest packet and one beat of the packet before.
  // Survivors share no segment, and the segments of an event include the imports of both sides.
  localparam int unsigned MaxTracks =
      (2 * BUILD.layers * BUILD.segs_per_link + 2 * BUILD.layers * EdgeSegs) / 4;
  localparam int unsigned MinCapacity = MaxTracks + 4;

  // SCENARIOS
  typedef enum int unsigned {
    ScenarioFlow,
    ScenarioStall,
    ScenarioDense,
    ScenarioLargest,
    ScenarioCeded
  } scenario_e;

  string       scenario_name;
  scenario_e   scenario;
  string       seed_name;
  int unsigned seed;
  int unsigned event_total;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario_name)) scenario_name = "flow";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "onyx";
    seed = 0;
    foreach (seed_name[i]) seed = seed * 31 + int'(seed_name[i]);
    if (!$value$plusargs("events=%d", event_total)) event_total = 300;
    case (scenario_name)
      "flow": scenario = ScenarioFlow;
      "stall": scenario = ScenarioStall;
      "dense": scenario = ScenarioDense;
      "largest": scenario = ScenarioLargest;
      "ceded": scenario = ScenarioCeded;
      default: $fatal(1, "unknown scenario %s", scenario_name);
    endcase
    void'($urandom(seed));
  end

  // CLOCK AND RESET
  logic        clk;
  logic        rst_n;
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // DUT
  logic                                  fmt_valid;
  tt_fmt_req_t                           fmt;
  logic                                  fmt_ready;
  logic         [        1:0][SLOTS-1:0] live;
  logic         [        1:0][SLOTS-1:0] ceded;
  logic                                  rec_rd_bank;
  logic         [CSLOT_W-1:0]            rec_rd_slot;
  tt_record_t                            rec_rd;
  logic                                  merger_tvalid;
  logic                                  merger_tready;
  logic         [ WORD_W-1:0]            merger_tdata;
  logic                                  merger_tlast;
  logic                                  trk_wr_valid;
  tt_trk_wr_t                            trk_wr;
  logic                                  trk_done_valid;
  tt_trk_done_t                          trk_done;
  logic                                  be_release;
  logic                                  be_release_bank;
  logic                                  merger_drop;

  tt_outfmt #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fmt_valid_i      (fmt_valid),
      .fmt_i            (fmt),
      .fmt_ready_o      (fmt_ready),
      .live_i           (live),
      .ceded_i          (ceded),
      .rec_rd_bank_o    (rec_rd_bank),
      .rec_rd_slot_o    (rec_rd_slot),
      .rec_rd_i         (rec_rd),
      .merger_tvalid_o  (merger_tvalid),
      .merger_tready_i  (merger_tready),
      .merger_tdata_o   (merger_tdata),
      .merger_tlast_o   (merger_tlast),
      .trk_wr_valid_o   (trk_wr_valid),
      .trk_wr_o         (trk_wr),
      .trk_done_valid_o (trk_done_valid),
      .trk_done_o       (trk_done),
      .be_release_o     (be_release),
      .be_release_bank_o(be_release_bank),
      .merger_drop_o    (merger_drop)
  );

  // EVENT MODEL
  typedef logic [WORD_W-1:0] tt_beat_t;

  typedef struct {
    tt_fmt_req_t request;
    tt_beat_t    records[$];
  } tt_event_t;

  tt_event_t events[$];
  int unsigned issued = 0;

  // Record port of the decision: two cycles after the address
  tt_record_t bank_record[2][SLOTS];
  tt_record_t read_stage;
  logic [1:0] bank_held = '0;

  initial live = '0;
  initial ceded = '0;

  always @(posedge clk) begin
    read_stage <= 32'(rec_rd_slot) < SLOTS ?
        bank_record[rec_rd_bank][$clog2(SLOTS)'(rec_rd_slot)] : '0;
    rec_rd <= read_stage;
  end

  function automatic tt_beat_t header_beat(tt_fmt_req_t request, int unsigned dropped);
    tt_beat_t beat;
    beat = '0;
    beat[63:62] = 2'b10;
    beat[61:54] = dropped > 255 ? 8'd255 : 8'(dropped);
    beat[53:44] = request.tracks;
    beat[31:24] = request.contrib.cfg_id;
    beat[23:0] = request.contrib.evnum;
    return beat;
  endfunction

  function automatic tt_beat_t summary_beat(tt_fmt_req_t request);
    tt_beat_t beat;
    beat = '0;
    beat[63:62] = 2'b11;
    beat[SUMMARY_W-1:0] = request.summary;
    return beat;
  endfunction

  function automatic int unsigned packet_beats(int unsigned index);
    return 32'(events[index].request.tracks) + 3;
  endfunction

  function automatic bit same_set(tt_beat_t seen[$], tt_beat_t expected[$]);
    tt_beat_t a[$];
    tt_beat_t b[$];
    a = seen;
    b = expected;
    if (a.size() != b.size()) return 0;
    a.sort();
    b.sort();
    foreach (a[i]) if (a[i] !== b[i]) return 0;
    return 1;
  endfunction

  // MERGER CHECK
  int unsigned merger_errors = 0;
  int unsigned packets_seen = 0;
  int unsigned packets_dropped = 0;
  int unsigned drop_pulses = 0;
  int unsigned next_expected = 0;
  int unsigned max_dropped_field = 0;
  bit          event_sent            [int unsigned];
  tt_beat_t    packet                [$];

  always @(posedge clk) begin
    if (rst_n && merger_drop) drop_pulses++;
    if (rst_n && merger_tvalid && merger_tready) begin
      packet.push_back(merger_tdata);
      if (merger_tlast) begin
        int unsigned index;
        int unsigned skipped;
        index = int'(packet[0][23:0]);
        if (packet[0][63:62] != 2'b10 || index < next_expected || index >= issued) begin
          $error("packet header %h out of order, expected event %0d or later", packet[0],
                 next_expected);
          merger_errors++;
        end else begin
          tt_event_t ev;
          tt_beat_t  records[$];
          ev = events[index];
          records.delete();
          skipped = index - next_expected;
          packets_dropped += skipped;
          if (int'(packet[0][61:54]) > max_dropped_field) max_dropped_field = 32'(packet[0][61:54]);
          if (packet[0] !== header_beat(ev.request, skipped)) begin
            $error("event %0d header %h, expected %h", index, packet[0], header_beat(ev.request,
                                                                                     skipped));
            merger_errors++;
          end
          if (packet.size() != ev.records.size() + 3) begin
            $error("event %0d packet of %0d beats, expected %0d", index, packet.size(),
                   ev.records.size() + 3);
            merger_errors++;
          end else begin
            for (int i = 1; i <= ev.records.size(); i++) records.push_back(packet[i]);
            if (!same_set(records, ev.records)) begin
              $error("event %0d track records differ", index);
              merger_errors++;
            end
            if (packet[packet.size()-2] !== tt_beat_t'(ev.request.contrib)) begin
              $error("event %0d contribution beat %h", index, packet[packet.size()-2]);
              merger_errors++;
            end
            if (packet[packet.size()-1] !== summary_beat(ev.request)) begin
              $error("event %0d summary beat %h", index, packet[packet.size()-1]);
              merger_errors++;
            end
          end
          event_sent[index] = 1;
          next_expected = index + 1;
        end
        packets_seen++;
        packet.delete();
      end else if (packet.size() > SLOTS + 3) begin
        $error("packet without TLAST");
        merger_errors++;
        packet.delete();
      end
    end
  end

  // TRACK RING AND RELEASE CHECK
  int unsigned ring_errors = 0;
  int unsigned ring_event = 0;
  int unsigned last_write_cycle = 0;
  int unsigned releases_seen = 0;
  int unsigned status_reports = 0;
  tt_beat_t    ring_records[$];

  function automatic int unsigned next_slotted(int unsigned from);
    int unsigned index;
    index = from;
    while (index < issued && !events[index].request.slot_valid) index++;
    return index;
  endfunction

  always @(posedge clk) begin
    if (rst_n && trk_wr_valid) begin
      int unsigned index;
      index = next_slotted(ring_event);
      if (index >= issued) begin
        $error("track ring write without a slotted event");
        ring_errors++;
      end else begin
        if (trk_wr.slot != events[index].request.slot
            || 32'(trk_wr.index) != ring_records.size()) begin
          $error("event %0d ring write slot %0d index %0d", index, trk_wr.slot, trk_wr.index);
          ring_errors++;
        end
        if (ring_records.size() != 0 && cycle != last_write_cycle + 1) begin
          $error("event %0d ring writes not back to back", index);
          ring_errors++;
        end
      end
      ring_records.push_back(trk_wr.record);
      last_write_cycle <= cycle;
    end
    if (rst_n && trk_done_valid) begin
      int unsigned index;
      index = next_slotted(ring_event);
      if (index >= issued) begin
        $error("trk_done without a slotted event");
        ring_errors++;
      end else begin
        if (trk_done.slot != events[index].request.slot || 32'(trk_done.count) != ring_records.size()
            || !same_set(
                ring_records, events[index].records
            )) begin
          $error("event %0d trk_done slot %0d count %0d, %0d records written, expected %0d", index,
                 trk_done.slot, trk_done.count, ring_records.size(), events[index].records.size());
          ring_errors++;
        end
        // The DAQ trailer takes the exchange status from the event whose packet ended
        if (trk_done.xstatus !== events[index].request.xstatus) begin
          $error("event %0d trk_done exchange status %h, expected %h", index, trk_done.xstatus,
                 events[index].request.xstatus);
          ring_errors++;
        end
        if (trk_done.xstatus != '0) status_reports++;
        ring_event = index + 1;
      end
      ring_records.delete();
    end
    if (rst_n && be_release) begin
      if (!bank_held[be_release_bank]) begin
        $error("release of bank %0d that is not held", be_release_bank);
        ring_errors++;
      end
      if (ring_records.size() != 0) begin
        $error("bank released before the event's last record");
        ring_errors++;
      end
      releases_seen++;
    end
  end

  // BANK MODEL
  // A released bank gets new records and live bits at once, which is what a
  // new event on that bank would do.
  logic                   stage_load;
  logic                   stage_bank;
  logic       [SLOTS-1:0] stage_live;
  logic       [SLOTS-1:0] stage_ceded = '0;
  tt_record_t             stage_record[SLOTS];

  always @(posedge clk) begin
    if (rst_n && be_release) begin
      bank_held[be_release_bank] <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        bank_record[be_release_bank][s] <= tt_record_t'({$urandom, $urandom});
        live[be_release_bank][s] <= 1'($urandom);
        if (scenario == ScenarioCeded) ceded[be_release_bank][s] <= 1'($urandom);
      end
    end
    if (stage_load) begin
      bank_held[stage_bank] <= 1'b1;
      live[stage_bank] <= stage_live;
      ceded[stage_bank] <= stage_ceded;
      for (int s = 0; s < SLOTS; s++) bank_record[stage_bank][s] <= stage_record[s];
    end
  end

  // MERGER READY
  int unsigned stall_mode = 0;  // 0 always ready, 1 random, 2 stalled

  always @(negedge clk) begin
    case (stall_mode)
      0: merger_tready <= 1'b1;
      1: merger_tready <= $urandom_range(0, 3) != 0;
      default: merger_tready <= 1'b0;
    endcase
  end

  // STIMULUS
  function automatic tt_record_t random_record();
    tt_record_t record;
    record = tt_record_t'({$urandom, $urandom});
    record.kind = KIND_TRACK;
    if (scenario == ScenarioCeded && $urandom_range(0, 2) == 0) record.kind = 2'b00;
    return record;
  endfunction

  // Ceded survivors of the ceded scenario: some events cede none, some every survivor
  int unsigned ceded_seen = 0;
  int unsigned all_ceded_seen = 0;

  task automatic issue_event(bit force_slot);
    tt_event_t ev;
    tt_fmt_req_t request;
    int unsigned tracks;
    int unsigned target;
    int unsigned ceded_share;
    int unsigned ceded_tracks;
    logic bank;

    request = tt_fmt_req_t'({$urandom, $urandom, $urandom, $urandom});
    request.processed = scenario == ScenarioLargest || $urandom_range(0, 9) < 7;
    request.slot_valid = force_slot || $urandom_range(0, 9) < 8;
    request.contrib.evnum = EVNUM_W'(issued);
    request.contrib.not_processed = !request.processed;
    request.xstatus = {7'($urandom), 7'($urandom)};
    if (!request.processed || $urandom_range(0, 2) == 0) request.xstatus = '0;
    tracks = 0;
    if (request.processed) begin
      // Wait for a free bank
      while (bank_held == 2'b11) @(negedge clk);
      bank = bank_held[0] ? 1'b1 : bank_held[1] ? 1'b0 : 1'($urandom);
      request.be_bank = bank;
      case (scenario)
        ScenarioDense: target = $urandom_range(0, 3) == 0 ? SLOTS : $urandom_range(60, SLOTS);
        ScenarioLargest: target = MaxTracks;
        ScenarioCeded: target = $urandom_range(0, 5) == 0 ? $urandom_range(60, SLOTS) :
            $urandom_range(1, 30);
        default: target = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(1, 30);
      endcase
      ceded_share = 0;
      ceded_tracks = 0;
      if (scenario == ScenarioCeded) begin
        case ($urandom_range(0, 5))
          0: ceded_share = 0;
          1: ceded_share = 100;
          default: ceded_share = $urandom_range(10, 90);
        endcase
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (scenario == ScenarioLargest) begin
          stage_live[s] = s < target;
        end else begin
          stage_live[s] = $urandom_range(0, SLOTS - 1) < target;
        end
        stage_record[s] = random_record();
        if (scenario == ScenarioCeded) stage_ceded[s] = $urandom_range(0, 99) < ceded_share;
        if (stage_live[s] && stage_ceded[s]) ceded_tracks++;
        if (stage_live[s] && !stage_ceded[s]) begin
          ev.records.push_back(stage_record[s]);
          tracks++;
        end
      end
      if (ceded_tracks != 0) ceded_seen++;
      if (ceded_tracks != 0 && tracks == 0) all_ceded_seen++;
      stage_bank = bank;
      stage_load = 1'b1;
      @(posedge clk);
      @(negedge clk);
      stage_load = 1'b0;
    end
    request.tracks = TRACKS_W'(tracks);
    request.contrib.tracks = tracks > 255 ? 8'd255 : 8'(tracks);
    ev.request = request;
    events.push_back(ev);
    issued++;

    fmt = request;
    fmt_valid = 1'b1;
    @(posedge clk);
    while (!fmt_ready) @(posedge clk);
    @(negedge clk);
    fmt_valid = 1'b0;
    fmt = tt_fmt_req_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  task automatic wait_ring();
    while (next_slotted(ring_event) < issued) @(negedge clk);
  endtask

  // Long enough for a full output queue to leave at one beat per cycle
  task automatic drain();
    stall_mode = 0;
    wait_ring();
    repeat (2 * SLOTS + 50) @(negedge clk);
  endtask

  // Stall window: the merger holds TREADY low while a run of slotted events is sent,
  // and every dropped packet must really have lacked room in a queue of MinCapacity beats.
  int unsigned window_errors = 0;
  int unsigned windows_with_drops = 0;

  task automatic stall_window(int unsigned count);
    int unsigned first;
    int unsigned buffered;
    bit dropped_any;
    drain();
    stall_mode = 2;
    first = issued;
    for (int i = 0; i < count; i++) begin
      issue_event(1'b1);
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    wait_ring();
    repeat (4) @(negedge clk);
    drain();
    buffered = 0;
    dropped_any = 0;
    for (int unsigned index = first; index < issued; index++) begin
      if (event_sent.exists(index)) begin
        buffered += packet_beats(index);
      end else begin
        dropped_any = 1;
        if (buffered + packet_beats(index) <= MinCapacity) begin
          $error("event %0d dropped with %0d beats buffered and %0d needed", index, buffered,
                 packet_beats(index));
          window_errors++;
        end
      end
    end
    if (dropped_any) windows_with_drops++;

    // The next header carries the drops of the window
    issue_event(1'b1);
  endtask

  // MAIN
  initial begin
    int unsigned errors;
    rst_n = 1'b0;
    fmt_valid = 1'b0;
    fmt = '0;
    stage_load = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (scenario)
      ScenarioStall: begin
        // Enough drops in one stall to saturate the header count
        stall_window(340);
        while (issued < 341 + event_total) begin
          if ($urandom_range(0, 1) == 0) begin
            stall_window($urandom_range(5, 40));
          end else begin
            stall_mode = 1;
            repeat ($urandom_range(
                1, 10
            )) begin
              issue_event(1'b0);
              repeat ($urandom_range(0, 6)) @(negedge clk);
            end
          end
        end
      end
      default: begin
        stall_mode = scenario inside {ScenarioDense, ScenarioCeded} ? 1 : 0;
        while (issued < event_total) begin
          issue_event(1'b0);
          // Largest packets follow each other without a gap
          if (scenario != ScenarioLargest) begin
            repeat ($urandom_range(0, 4)) @(negedge clk);
          end
        end
      end
    endcase

    drain();

    errors = merger_errors + ring_errors + window_errors;
    if (packets_seen + packets_dropped + (issued - next_expected) != issued) begin
      $error("%0d packets and %0d drops for %0d events", packets_seen, packets_dropped, issued);
      errors++;
    end
    if (drop_pulses != packets_dropped + (issued - next_expected)) begin
      $error("%0d drop pulses for %0d dropped packets", drop_pulses,
             packets_dropped + (issued - next_expected));
      errors++;
    end
    if ((scenario == ScenarioFlow || scenario == ScenarioLargest) && drop_pulses != 0) begin
      $error("%0d packets dropped with the merger always ready", drop_pulses);
      errors++;
    end
    if (status_reports == 0) begin
      $error("no trk_done carried an exchange status");
      errors++;
    end
    if (scenario == ScenarioCeded) begin
      $display("%0d events with ceded tracks, %0d with every survivor ceded", ceded_seen,
               all_ceded_seen);
      if (ceded_seen == 0 || all_ceded_seen == 0) begin
        $error("ceded tracks or fully ceded events missing");
        errors++;
      end
    end
    if (ring_event != issued && next_slotted(ring_event) != issued) begin
      $error("track ring stopped at event %0d of %0d", ring_event, issued);
      errors++;
    end
    $display(
        "%0d events, %0d packets, %0d dropped, %0d releases, %0d windows with drops, max dropped field %0d",
        issued, packets_seen, drop_pulses, releases_seen, windows_with_drops, max_dropped_field);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
