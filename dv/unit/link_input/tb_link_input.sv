// Unit testbench of one link input against a cycle model of the link rules.
module tb_link_input;
  import tt_pkg::*;

  localparam tt_build_t BUILD = '{
      layers: 4,
      channels: 3,
      segs_per_link: 16,
      events: 4,
      min_layers: 4
  };
  localparam int unsigned LINK = 3;
  localparam int unsigned LAYER = LINK / 2;
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned CLOSE_LATENCY_LIMIT = 8;
  localparam int unsigned RANDOM_EVENTS = 300;
  // Longer than the 16-bit timers can count
  localparam int unsigned SILENT_CYCLES = 2 ** TIMER_W + 4000;
  localparam int unsigned SHORT_TIMEOUT = 40;

  // DUT
  logic                              clk;
  logic                              rst_n;
  logic                              link_valid;
  logic           [            31:0] link_data;
  logic                              link_parity;
  logic                              ev_open;
  tt_tag_t                           ev_tag;
  tt_evcfg_t      [             1:0] evcfg;
  tt_time_t                          now;
  logic                              close_valid;
  tt_close_t                         close;
  logic                              raw_valid;
  tt_raw_wr_t                        raw;
  logic                              proj_valid;
  tt_proj_t                          proj;
  tt_store_rd_t   [MAX_CHANNELS-1:0] store_rd;
  tt_stored_seg_t [MAX_CHANNELS-1:0] store_rd_data;
  tt_link_count_t                    link_count;

  tt_link_input #(
      .BUILD(BUILD),
      .LINK (LINK)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_valid_i   (link_valid),
      .link_data_i    (link_data),
      .link_parity_i  (link_parity),
      .ev_open_i      (ev_open),
      .ev_tag_i       (ev_tag),
      .evcfg_i        (evcfg),
      .now_i          (now),
      .close_valid_o  (close_valid),
      .close_o        (close),
      .raw_valid_o    (raw_valid),
      .raw_o          (raw),
      .proj_valid_o   (proj_valid),
      .proj_o         (proj),
      .store_rd_i     (store_rd),
      .store_rd_data_o(store_rd_data),
      .count_o        (link_count)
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
    if (!$value$plusargs("test=%s", test_name)) test_name = "rules";
  end

  // CLOCK AND WATCHDOG
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  assign now = tt_time_t'(cycle);

  // STIMULUS STATE
  // The testbench drives a pretrigger as a model event in cycle P and the tag broadcast in P+1.
  logic    pretrigger;
  tt_tag_t pretrigger_tag;
  int unsigned next_qidx;

  always @(posedge clk) begin
    ev_open <= pretrigger;
    ev_tag  <= pretrigger_tag;
  end

  // MODEL
  typedef struct {
    tt_tag_t tag;
    int      serial;
    int      head_start;
    int      timer_start;
    int      received;
    int      accepted;
    bit      parity;
    bit      capacity;
  } model_event_t;

  typedef struct {
    int         serial;
    tt_raw_wr_t raw;
  } expected_raw_t;

  typedef struct {
    int       serial;
    tt_proj_t proj;
  } expected_proj_t;

  typedef struct {
    int        serial;
    tt_close_t close;
  } expected_close_t;

  model_event_t    open_events   [$];
  expected_raw_t   expected_raw  [$];
  expected_proj_t  expected_proj [$];
  expected_close_t expected_close[$];
  tt_stored_seg_t  expected_store[2] [SEGS];
  bit              store_written [2] [SEGS];
  int              serial_count;
  int unsigned     model_count   [6];
  int unsigned     dut_count     [6];
  int unsigned     raw_seen;
  int unsigned     proj_seen;
  int unsigned     close_seen;

  function automatic int sat12(int value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return value;
  endfunction

  function automatic tt_proj_t project(tt_seg_t segment, tt_evcfg_t cfg, int unsigned index);
    int c_yproj;
    int c_alpha;
    int y;
    int defl;
    tt_proj_t result;
    c_yproj = int'($signed(cfg.yproj_c[LAYER]));
    c_alpha = int'($signed(cfg.alpha_c[LAYER]));
    y = int'(segment.y);
    defl = int'(segment.defl);
    result.yproj = YPROJ_W'(y + ((c_yproj * defl + 32) >>> 6));
    result.alpha = ALPHA_W'(sat12(defl + ((c_alpha * y + 2048) >>> 12)));
    result.source = LINK % 2 == 1 ? SOURCE_HALF1 : SOURCE_HALF0;
    result.index = INDEX_W'(index);
    result.padrow = segment.padrow;
    return result;
  endfunction

  task automatic model_close(int now_cycle, bit by_timer, bit framing);
    expected_close_t item;
    model_event_t event_state;
    event_state = open_events.pop_front();
    item.serial = event_state.serial;
    item.close = '0;
    item.close.qidx = event_state.tag.qidx;
    item.close.slot_valid = event_state.tag.slot_valid;
    item.close.slot = event_state.tag.slot;
    item.close.count = COUNT_W'(event_state.accepted);
    item.close.err.timeout = by_timer;
    item.close.err.framing = framing;
    item.close.err.parity = event_state.parity;
    item.close.err.capacity = event_state.capacity;
    item.close.last_time = tt_time_t'(now_cycle);
    expected_close.push_back(item);
    model_count[2] += framing;
    model_count[5] += by_timer;
  endtask

  // One port cycle of the link rules, evaluated just after the edge that samples it
  task automatic model_cycle();
    int now_cycle;
    bit word;
    bit marker;
    bit parity_error;
    bit closed;
    tt_seg_t segment;
    tt_evcfg_t cfg;
    now_cycle = int'(cycle) - 1;
    word = link_valid && link_data[12:0] != 13'h1000;
    marker = link_valid && link_data[12:0] == 13'h1000;
    parity_error = link_valid && ^{link_parity, link_data} == 1'b0;
    segment = tt_seg_t'(link_data);
    closed = 1'b0;

    if (pretrigger) begin
      model_event_t event_state;
      event_state.tag = pretrigger_tag;
      event_state.serial = serial_count++;
      event_state.head_start = -1;
      event_state.timer_start = -1;
      event_state.received = 0;
      event_state.accepted = 0;
      event_state.parity = 1'b0;
      event_state.capacity = 1'b0;
      open_events.push_back(event_state);
    end

    model_count[0] += word;
    model_count[1] += parity_error;

    if (open_events.size() == 0) begin
      model_count[3] += link_valid;
      return;
    end

    if (open_events[0].head_start < 0) begin
      open_events[0].head_start  = now_cycle;
      open_events[0].timer_start = now_cycle;
    end
    cfg = evcfg[open_events[0].tag.cfg_bank];

    if (marker) begin
      model_close(now_cycle, 1'b0, int'(link_data[31:16]) != open_events[0].received);
      closed = 1'b1;
    end else if (word) begin
      open_events[0].received++;
      open_events[0].timer_start = now_cycle;
      if (parity_error) open_events[0].parity = 1'b1;
      if (cfg.link_enable[LINK]) begin
        if (open_events[0].accepted < SEGS) begin
          int index;
          index = open_events[0].accepted++;
          if (open_events[0].tag.slot_valid) begin
            expected_raw_t item;
            item.serial = open_events[0].serial;
            item.raw.slot = open_events[0].tag.slot;
            item.raw.index = INDEX_W'(index);
            item.raw.word = link_data;
            expected_raw.push_back(item);
          end
          if (open_events[0].tag.processed) begin
            expected_store[open_events[0].tag.be_bank][index].y = segment.y;
            expected_store[open_events[0].tag.be_bank][index].padrow = segment.padrow;
            expected_store[open_events[0].tag.be_bank][index].pid = segment.pid;
            store_written[open_events[0].tag.be_bank][index] = 1'b1;
            if (!parity_error) begin
              expected_proj_t item;
              item.serial = open_events[0].serial;
              item.proj   = project(segment, cfg, index);
              expected_proj.push_back(item);
            end
          end
        end else begin
          open_events[0].capacity = 1'b1;
          model_count[4]++;
        end
      end
    end

    if (!closed) begin
      if (!word && cfg.timeout != 0
          && now_cycle - open_events[0].timer_start == int'(cfg.timeout)) begin
        model_close(now_cycle, 1'b1, 1'b0);
      end else if (cfg.event_limit != 0
          && now_cycle - open_events[0].head_start == int'(cfg.event_limit)) begin
        model_close(now_cycle, 1'b1, 1'b0);
      end
    end
  endtask

  // CHECKS
  initial begin
    forever begin
      // Outputs are read just after the edge, and the port inputs it sampled are still held
      @(posedge clk);
      #0.1;
      if (rst_n) begin
        dut_count[0] += link_count.words;
        dut_count[1] += link_count.parity;
        dut_count[2] += link_count.framing;
        dut_count[3] += link_count.stray;
        dut_count[4] += link_count.capacity;
        dut_count[5] += link_count.timeout;

        if (raw_valid) begin
          raw_seen++;
          if (expected_raw.size() == 0) begin
            $error("unexpected raw word %h", raw);
            errors++;
          end else begin
            expected_raw_t item;
            item = expected_raw.pop_front();
            if (raw !== item.raw) begin
              $error("raw word %h, expected %h", raw, item.raw);
              errors++;
            end
          end
        end

        if (proj_valid) begin
          proj_seen++;
          if (expected_proj.size() == 0) begin
            $error("unexpected projected segment %h", proj);
            errors++;
          end else begin
            expected_proj_t item;
            item = expected_proj.pop_front();
            if (proj !== item.proj) begin
              $error(
                  "projected segment yproj %0d alpha %0d index %0d, expected yproj %0d alpha %0d index %0d",
                  proj.yproj, proj.alpha, proj.index, item.proj.yproj, item.proj.alpha,
                  item.proj.index);
              errors++;
            end
          end
        end

        // The close may share its cycle with the last word but never come before it
        if (close_valid) begin
          close_seen++;
          if (expected_close.size() == 0) begin
            $error("unexpected close %p", close);
            errors++;
          end else begin
            expected_close_t item;
            item = expected_close.pop_front();
            if (close !== item.close) begin
              $error("close %p, expected %p", close, item.close);
              errors++;
            end
            if (tt_time_t'(now - close.last_time) > tt_time_t'(CLOSE_LATENCY_LIMIT)) begin
              $error("close %0d cycles after its last input", tt_time_t'(now - close.last_time));
              errors++;
            end
            if (expected_raw.size() != 0 && expected_raw[0].serial <= item.serial) begin
              $error("close of event %0d before its last raw word", item.serial);
              errors++;
            end
            if (expected_proj.size() != 0 && expected_proj[0].serial <= item.serial) begin
              $error("close of event %0d before its last projected segment", item.serial);
              errors++;
            end
          end
        end

        model_cycle();
      end
    end
  end

  // DRIVER
  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives one cycle: optional pretrigger and optional link word
  task automatic drive(bit with_pretrigger, tt_tag_t tag, bit valid, logic [31:0] data,
                       bit parity_ok);
    pretrigger = with_pretrigger;
    pretrigger_tag = tag;
    link_valid = valid;
    link_data = data;
    link_parity = parity_ok ? ~^data : ^data;
    @(negedge clk);
    pretrigger  = 1'b0;
    link_valid  = 1'b0;
    link_data   = $urandom();
    link_parity = 1'($urandom());
  endtask

  function automatic tt_tag_t make_tag(bit processed, bit be_bank, bit cfg_bank, bit slot_valid);
    tt_tag_t tag;
    tag = '0;
    tag.qidx = QIDX_W'(next_qidx);
    tag.processed = processed;
    tag.be_bank = be_bank;
    tag.cfg_bank = cfg_bank;
    tag.slot_valid = slot_valid;
    tag.slot = SLOT_W'($urandom_range(0, 31));
    next_qidx = (next_qidx + 1) % QUEUE_DEPTH;
    return tag;
  endfunction

  function automatic logic [31:0] random_word();
    tt_seg_t segment;
    segment = tt_seg_t'($urandom());
    while (segment.y == MARKER_Y) segment.y = Y_W'($urandom());
    return segment;
  endfunction

  function automatic logic [31:0] marker_word(int unsigned count);
    return {16'(count), 3'b000, 13'h1000};
  endfunction

  task automatic open_event(bit processed, bit be_bank, bit cfg_bank, bit slot_valid);
    drive(1'b1, make_tag(processed, be_bank, cfg_bank, slot_valid), 1'b0, '0, 1'b1);
  endtask

  task automatic send_words(int unsigned words, int unsigned bad_parity_at = 9999);
    for (int unsigned word = 0; word < words; word++) begin
      drive(1'b0, '0, 1'b1, random_word(), word != bad_parity_at);
    end
  endtask

  task automatic send_marker(int unsigned count);
    drive(1'b0, '0, 1'b1, marker_word(count), 1'b1);
  endtask

  // Waits until the model and the link have no open event and every output has drained
  task automatic settle();
    int unsigned waited;
    waited = 0;
    while ((open_events.size() != 0 || expected_close.size() != 0 || expected_raw.size() != 0
            || expected_proj.size() != 0) && waited < 20_000) begin
      @(negedge clk);
      waited++;
    end
    idle(8);
    if (open_events.size() != 0 || expected_close.size() != 0) begin
      $error("events still open after the wait");
      errors++;
    end
  endtask

  function automatic tt_evcfg_t random_cfg(bit enabled, int unsigned timeout,
                                           int unsigned event_limit);
    tt_evcfg_t cfg;
    cfg = '0;
    cfg.link_enable = '1;
    cfg.link_enable[LINK] = enabled;
    cfg.timeout = TIMER_W'(timeout);
    cfg.event_limit = TIMER_W'(event_limit);
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      cfg.yproj_c[layer] = CONST_W'($urandom());
      cfg.alpha_c[layer] = CONST_W'($urandom());
    end
    return cfg;
  endfunction

  // STORE READS
  task automatic check_store();
    int unsigned port;
    port = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < int'(SEGS); index++) begin
        if (store_written[bank][index]) begin
          store_rd[port].be_bank = bank[0];
          store_rd[port].index   = INDEX_W'(index);
          @(posedge clk);
          #0.1;
          if (store_rd_data[port] !== expected_store[bank][index]) begin
            $error("store bank %0d index %0d port %0d read %h, expected %h", bank, index, port,
                   store_rd_data[port], expected_store[bank][index]);
            errors++;
          end
          port = (port + 1) % MAX_CHANNELS;
          @(negedge clk);
        end
      end
    end
  endtask

  // TESTS
  task automatic link_rules();
    // Ordinary event, then store reads
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    idle(2);
    send_words(5);
    send_marker(5);
    settle();
    check_store();

    // Framing, parity and stray words
    open_event(1'b1, 1'b1, 1'b0, 1'b1);
    send_words(3);
    send_marker(4);
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    send_words(4, 1);
    send_marker(4);
    settle();
    send_words(3);
    send_marker(3);
    settle();

    // Capacity
    open_event(1'b1, 1'b1, 1'b0, 1'b1);
    send_words(SEGS + 4);
    send_marker(SEGS + 4);
    settle();
    check_store();

    // Inactivity timer after words, and from the start of an event without words
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    send_words(3);
    idle(60);
    open_event(1'b0, 1'b0, 1'b0, 1'b1);
    idle(70);
    settle();

    // Event limit with words in every cycle
    evcfg[1] = random_cfg(1'b1, 0, 30);
    open_event(1'b1, 1'b1, 1'b1, 1'b0);
    open_event(1'b0, 1'b0, 1'b1, 1'b1);
    send_words(45);
    send_marker(15);
    settle();

    // Disabled link still closes at its marker and counts its words
    evcfg[1] = random_cfg(1'b0, 50, 400);
    open_event(1'b1, 1'b0, 1'b1, 1'b1);
    send_words(6);
    send_marker(7);
    settle();

    // Two open events, and a word in the pretrigger cycle of an event
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    open_event(1'b0, 1'b0, 1'b0, 1'b0);
    send_words(4);
    send_marker(4);
    send_words(2);
    send_marker(2);
    drive(1'b1, make_tag(1'b1, 1'b1, 1'b0, 1'b1), 1'b1, random_word(), 1'b1);
    send_marker(1);
    settle();

    // Random mix
    evcfg[0] = random_cfg(1'b1, 12, 90);
    evcfg[1] = random_cfg(1'b0, 20, 0);
    store_written = '{default: '{default: 1'b0}};
    for (int unsigned event_number = 0; event_number < RANDOM_EVENTS; event_number++) begin
      int unsigned words;
      int unsigned count;
      words = $urandom_range(0, SEGS + 3);
      count = $urandom_range(0, 9) == 0 ? words + 1 : words;
      if (open_events.size() < QUEUE_DEPTH - 2 && $urandom_range(0, 3) != 0) begin
        open_event($urandom_range(0, 1) == 1, $urandom_range(0, 1) == 1, $urandom_range(0, 3) == 0,
                   $urandom_range(0, 4) != 0);
      end
      for (int unsigned word = 0; word < words; word++) begin
        bit with_pretrigger;
        tt_tag_t tag;
        with_pretrigger = open_events.size() < QUEUE_DEPTH - 2 && $urandom_range(0, 15) == 0;
        tag = '0;
        if (with_pretrigger) begin
          tag = make_tag($urandom_range(0, 1) == 1, $urandom_range(0, 1) == 1,
                         $urandom_range(0, 3) == 0, 1'b1);
        end
        drive(with_pretrigger, tag, 1'b1, random_word(), $urandom_range(0, 19) != 0);
        if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 16));
      end
      if ($urandom_range(0, 7) != 0) send_marker(count);
      if ($urandom_range(0, 5) == 0) idle($urandom_range(1, 40));
    end
    settle();
    check_store();
  endtask

  // Both timers are disabled, so an event stays open however long its link is silent. The next
  // event must start both timers from zero.
  task automatic timer_saturation();
    evcfg[0] = random_cfg(1'b1, 0, 0);
    evcfg[1] = random_cfg(1'b1, SHORT_TIMEOUT, 0);

    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    idle(SILENT_CYCLES);
    if (close_seen != 0 || open_events.size() != 1) begin
      $error("event closed after %0d silent cycles with both timers disabled", SILENT_CYCLES);
      errors++;
    end
    send_words(4);
    send_marker(4);
    settle();

    open_event(1'b1, 1'b1, 1'b1, 1'b1);
    send_words(2);
    idle(SHORT_TIMEOUT + 10);
    settle();
    if (close_seen != 2 || dut_count[5] != 1) begin
      $error("%0d closes and %0d timeouts, expected 2 and 1", close_seen, dut_count[5]);
      errors++;
    end
    check_store();
  endtask

  initial begin
    #0;
    void'($urandom(seed_from_name(seed_name)));
    $display("seed name %s", seed_name);
    errors = 0;
    cycle = 0;
    next_qidx = 0;
    serial_count = 0;
    raw_seen = 0;
    proj_seen = 0;
    close_seen = 0;
    model_count = '{default: 0};
    dut_count = '{default: 0};
    store_written = '{default: '{default: 1'b0}};
    pretrigger = 1'b0;
    pretrigger_tag = '0;
    link_valid = 1'b0;
    link_data = '0;
    link_parity = 1'b0;
    store_rd = '0;
    evcfg[0] = random_cfg(1'b1, 50, 400);
    evcfg[1] = random_cfg(1'b0, 0, 0);

    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    if (test_name == "timer_saturation") begin
      timer_saturation();
    end else begin
      link_rules();
    end

    // TOTALS
    idle(4);
    for (int unsigned counter = 0; counter < 6; counter++) begin
      if (dut_count[counter] != model_count[counter]) begin
        $error("counter %0d counted %0d, expected %0d", counter, dut_count[counter],
               model_count[counter]);
        errors++;
      end
    end
    if (expected_raw.size() != 0 || expected_proj.size() != 0 || expected_close.size() != 0) begin
      $error("outputs missing: %0d raw, %0d projected, %0d closes", expected_raw.size(),
             expected_proj.size(), expected_close.size());
      errors++;
    end
    $display("link input: %0d closes, %0d raw words, %0d projected segments, %0d cycles",
             close_seen, raw_seen, proj_seen, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
