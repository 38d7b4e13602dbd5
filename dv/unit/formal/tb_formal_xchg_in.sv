// Random stimulus for the exchange receiver harness at the proof's size and at the default build.
module tb_formal_xchg_in;
  import tt_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 40000;
  localparam int unsigned RESET_CYCLES = 3;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  function automatic logic chance(int unsigned percent_tenths);
    return $urandom_range(999) < percent_tenths;
  endfunction

  // RESET
  // A few resets in the run, with traffic on the lanes, besides the first one
  int unsigned resets = 0;
  int unsigned reset_left = RESET_CYCLES + 1;

  task automatic drive_reset();
    if (reset_left != 0) begin
      reset_left--;
      rst_n = reset_left == 0;
    end else if (chance(1) && chance(400)) begin
      reset_left = RESET_CYCLES;
      rst_n = 1'b0;
      resets++;
    end
  endtask

  // HARNESSES
  // Size 0 is the proof's small task (two layers, lower side, deadline up to 3) and size 1 the
  // default build (six layers, 16 events, upper side, deadline up to 40).
  localparam int unsigned SIZES = 2;
  localparam int unsigned SIZE_LAYERS[SIZES] = '{2, 6};
  localparam int unsigned SIZE_EVENTS[SIZES] = '{2, 16};
  localparam int unsigned SIZE_SIDE[SIZES] = '{0, 1};
  localparam int unsigned SIZE_DEADLINE[SIZES] = '{3, 40};

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int unsigned LAYERS = SIZE_LAYERS[size];
    localparam int unsigned EDGE_SEGS = LAYERS <= 4 ? 12 : LAYERS == 5 ? 9 : LAYERS == 6 ? 7 : LAYERS == 7 ? 5 : 4;
    localparam int unsigned DEADLINE_MAX = SIZE_DEADLINE[size];

    logic    [ LAYERS-1:0]              xin_valid = '0;
    logic    [ LAYERS-1:0][       31:0] xin_data = '0;
    logic    [ LAYERS-1:0]              xin_half = '0;
    logic    [ LAYERS-1:0]              xin_parity = '0;
    logic                               ev_open = 1'b0;
    tt_tag_t                            ev_tag = '0;
    logic    [EVNUM_W-1:0]              ev_evnum = '0;
    logic    [        1:0]              enable = 2'b11;
    logic    [        1:0][TIMER_W-1:0] deadline = '0;
    logic    [        1:0][CFGID_W-1:0] cfg_id = '0;

    tt_xchg_in_formal #(
        .LAYERS      (LAYERS),
        .EVENTS      (SIZE_EVENTS[size]),
        .SIDE        (SIZE_SIDE[size]),
        .DEADLINE_MAX(DEADLINE_MAX)
    ) u_harness (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .xin_valid_i (xin_valid),
        .xin_data_i  (xin_data),
        .xin_half_i  (xin_half),
        .xin_parity_i(xin_parity),
        .ev_open_i   (ev_open),
        .ev_tag_i    (ev_tag),
        .ev_evnum_i  (ev_evnum),
        .enable_i    (enable),
        .deadline_i  (deadline),
        .cfg_id_i    (cfg_id)
    );

    // Harness state that the drivers read
    logic               held;
    logic               held_bank;
    logic [CFGID_W-1:0] held_cfg_id;

    assign held        = u_harness.held_q;
    assign held_bank   = u_harness.held_bank_q;
    assign held_cfg_id = u_harness.held_cfg_id_q;

    // PRETRIGGERS
    // A pretrigger is drawn one cycle ahead of its ev_open, so a lane can put the header of its
    // number at the port in the pretrigger cycle itself.
    logic                  pretrigger_q = 1'b0;
    tt_tag_t               pretrigger_tag_q = '0;
    logic    [EVNUM_W-1:0] pretrigger_evnum_q = '0;
    logic    [EVNUM_W-1:0] last_evnum = '0;
    logic    [EVNUM_W-1:0] numbers                 [$];  // recent pretrigger numbers, newest last
    event                  lanes_due;

    task automatic drive_events();
      logic busy;
      logic processed;
      logic [EVNUM_W-1:0] step;

      ev_open = pretrigger_q;
      ev_tag = pretrigger_tag_q;
      ev_evnum = pretrigger_evnum_q;

      // Settings of a bank change only while no held event uses it
      busy = held || ev_open && ev_tag.processed;
      for (int bank = 0; bank < 2; bank++) begin
        if (!(busy && (held ? held_bank : ev_tag.cfg_bank) == 1'(bank)) && chance(5)) begin
          enable[bank]   = chance(850);
          deadline[bank] = TIMER_W'($urandom_range(DEADLINE_MAX));
          cfg_id[bank]   = chance(500) ? CFGID_W'(8'h5A) : CFGID_W'($urandom);
        end
      end

      pretrigger_q = chance(40);
      if (pretrigger_q) begin
        processed = !busy && chance(700);
        step = chance(900) ? EVNUM_W'($urandom_range(1, 2)) : EVNUM_W'($urandom_range(1, 2 ** 22));
        last_evnum = last_evnum + step;
        pretrigger_evnum_q = last_evnum;
        pretrigger_tag_q = '0;
        pretrigger_tag_q.qidx = QIDX_W'($urandom);
        pretrigger_tag_q.processed = processed;
        pretrigger_tag_q.be_bank = processed && 1'($urandom);
        pretrigger_tag_q.cfg_bank = 1'($urandom);
        numbers.push_back(last_evnum);
        if (numbers.size() > 4) void'(numbers.pop_front());
      end
    endtask

    // NEIGHBOUR LANES
    // Each lane sends exchange events of recent, older, newer or random numbers, sometimes with
    // a wrong count, parity errors, stray beats or a cut, and sometimes nothing for a while, so
    // the awaited event times out.
    for (genvar lane = 0; lane < LAYERS; lane++) begin : g_lane
      int unsigned beats_left = 0;
      int unsigned beats_sent = 0;
      int unsigned quiet = 0;
      logic        sending = 1'b0;

      function automatic logic [EVNUM_W-1:0] pick_number();
        int unsigned pick = $urandom_range(99);
        if (numbers.size() == 0 || pick < 10) return EVNUM_W'($urandom);
        if (pick < 70) return numbers[numbers.size()-1];
        if (pick < 85) return numbers[$urandom_range(numbers.size()-1)];
        if (pick < 95) return numbers[numbers.size()-1] + EVNUM_W'($urandom_range(1, 3));
        return numbers[numbers.size()-1] - EVNUM_W'($urandom_range(1, 2 ** 23));
      endfunction

      task automatic send(logic [31:0] word);
        xin_valid[lane]  = 1'b1;
        xin_data[lane]   = word;
        xin_half[lane]   = word[XCHG_CONTROL_BIT] ? 1'b0 : 1'($urandom);
        xin_parity[lane] = !(^{xin_half[lane], word}) ^ chance(15);
      endtask

      task automatic drive();
        logic [EVNUM_W-1:0] number;
        logic [31:0] word;

        xin_valid[lane] = 1'b0;
        xin_data[lane]  = 32'($urandom);
        if (quiet != 0) begin
          quiet--;
        end else if (!sending) begin
          if (chance(3)) begin
            quiet = $urandom_range(20, 120);
          end else if (chance(5)) begin
            word = 32'($urandom);
            word[XCHG_CONTROL_BIT] = chance(500);
            send(word);
          end else if (chance(150)) begin
            number = pick_number();
            word = '0;
            word[24:13] = number[23:12];
            word[XCHG_CONTROL_BIT] = 1'b1;
            word[11:0] = number[11:0];
            send(word);
            sending = 1'b1;
            beats_sent = 0;
            beats_left = chance(200) ? $urandom_range(EDGE_SEGS, EDGE_SEGS + 3) :
                $urandom_range(EDGE_SEGS);
          end
        end else if (chance(3)) begin
          sending = 1'b0;  // the neighbour was reset
        end else if (chance(600)) begin
          if (beats_left != 0) begin
            word = 32'($urandom);
            word[XCHG_CONTROL_BIT] = 1'b0;
            send(word);
            beats_left--;
            beats_sent++;
          end else begin
            word = 32'($urandom) & 32'hF81F_F0FF;
            word[31] = 1'b1;
            word[XCHG_CONTROL_BIT] = 1'b1;
            if (chance(900)) word[20:13] = held ? held_cfg_id : cfg_id[0];
            word[7:0] = chance(900) ? 8'(beats_sent) : 8'($urandom);
            if (chance(800)) word[30:27] = '0;
            send(word);
            sending = 1'b0;
          end
        end
      endtask

      always @(lanes_due) drive();
    end

    task automatic drive();
      if (!rst_n) begin
        pretrigger_q = 1'b0;
        ev_open = 1'b0;
        for (int lane = 0; lane < int'(LAYERS); lane++) xin_valid[lane] = 1'($urandom);
      end else begin
        drive_events();
        ->lanes_due;
      end
    endtask

    // REACHED CASES
    int unsigned              imports = 0;
    int unsigned              last_index = 0;
    int unsigned              matched = 0;
    int unsigned              stale = 0;
    int unsigned              newer = 0;
    int unsigned              unawaited = 0;
    int unsigned              parity_closes = 0;
    int unsigned              capacity_drops = 0;
    int unsigned              dropped_data = 0;
    int unsigned              timeouts = 0;
    int unsigned              timeout_imports = 0;
    int unsigned              closes = 0;

    logic                     closing;
    logic                     timing_out;
    logic        [LAYERS-1:0] importing;
    logic        [LAYERS-1:0] last_importing;
    logic        [LAYERS-1:0] matching;
    logic        [LAYERS-1:0] staling;
    logic        [LAYERS-1:0] newer_header;
    logic        [LAYERS-1:0] unawaited_header;
    logic        [LAYERS-1:0] parity_closing;
    logic        [LAYERS-1:0] capacity_dropping;
    logic        [LAYERS-1:0] data_dropping;
    logic        [LAYERS-1:0] timeout_importing;

    assign closing    = u_harness.xin_close_valid;
    assign timing_out = u_harness.xin_close_valid && u_harness.xin_close.status.timeout;

    for (genvar lane = 0; lane < LAYERS; lane++) begin : g_count
      logic               header;
      logic               data_beat;
      logic               good;
      logic               awaiting;
      logic [EVNUM_W-1:0] distance;
      logic [        1:0] open;  // none, matching, dropped

      assign header = u_harness.g_lane[lane].header;
      assign data_beat = u_harness.g_lane[lane].data_beat;
      assign good = u_harness.g_lane[lane].beat_good_q;
      assign awaiting = u_harness.active && !u_harness.closed[lane];
      assign distance = u_harness.g_lane[lane].distance;
      assign open = 2'(u_harness.g_lane[lane].open_q);

      assign importing[lane] = u_harness.imp_valid[lane];
      assign last_importing[lane] = u_harness.imp_valid[lane]
          && int'(u_harness.imp[lane].index) == EDGE_SEGS - 1;
      assign matching[lane] = header && good && awaiting && open != 2'd1 && distance == '0;
      assign staling[lane] = header && good && awaiting && open != 2'd1 && distance[EVNUM_W-1];
      assign newer_header[lane] = header && good && awaiting && open != 2'd1 && distance != '0
          && !distance[EVNUM_W-1];
      assign unawaited_header[lane] = header && good && !awaiting;
      assign parity_closing[lane] = u_harness.g_lane[lane].beat_valid_q && !good && awaiting
          && open != 2'd2 && u_harness.lane_close[lane];
      assign capacity_dropping[lane] = data_beat && open == 2'd1
          && int'(u_harness.g_lane[lane].number_q) == EDGE_SEGS;
      assign data_dropping[lane] = data_beat && open == 2'd2;
      assign timeout_importing[lane] = u_harness.g_lane[lane].take && u_harness.lane_timeout[lane];
    end

    task automatic count();
      if (rst_n) begin
        closes += int'(closing);
        timeouts += int'(timing_out);
        imports += $countones(importing);
        last_index += $countones(last_importing);
        matched += $countones(matching);
        stale += $countones(staling);
        newer += $countones(newer_header);
        unawaited += $countones(unawaited_header);
        parity_closes += $countones(parity_closing);
        capacity_drops += $countones(capacity_dropping);
        dropped_data += $countones(data_dropping);
        timeout_imports += $countones(timeout_importing);
      end
    endtask

    always @(posedge clk) count();

    function automatic logic report();
      $display("size %0d: %0d closes, %0d timeouts", size, closes, timeouts);
      $display("size %0d: %0d imports, %0d at the last index, %0d in a timeout cycle", size,
               imports, last_index, timeout_imports);
      $display("size %0d: headers %0d matched, %0d stale, %0d newer, %0d unawaited", size, matched,
               stale, newer, unawaited);
      $display("size %0d: %0d parity closes, %0d capacity drops, %0d dropped data beats", size,
               parity_closes, capacity_drops, dropped_data);
      return closes != 0 && timeouts != 0 && imports != 0 && last_index != 0 && matched != 0
          && stale != 0 && newer != 0 && unawaited != 0 && parity_closes != 0
          && capacity_drops != 0 && dropped_data != 0;
    endfunction
  end

  // DRIVERS
  // Inputs change on the falling edge, from the state the rising edge left.
  always @(negedge clk) begin
    drive_reset();
    g_size[0].drive();
    g_size[1].drive();
  end

  // SEQUENCE
  initial begin
    logic reached;
    repeat (CYCLES) @(posedge clk);
    reached = g_size[0].report();
    reached = g_size[1].report() && reached;
    $display("%0d resets", resets);
    if (!reached || resets == 0) begin
      $fatal(1, "xchg_in: a size reached no close, timeout, import, header kind, drop or reset");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
