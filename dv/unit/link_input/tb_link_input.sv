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
  logic                                          clk;
  logic                                          rst_n;
  logic                                          link_valid;
  logic           [            31:0]             link_data;
  logic                                          link_parity;
  logic                                          ev_open;
  tt_tag_t                                       ev_tag;
  tt_evcfg_t      [             1:0]             evcfg;
  tt_xchg_cfg_t   [             1:0]             xcfg;
  tt_time_t                                      now;
  logic                                          close_valid;
  tt_close_t                                     close;
  logic                                          raw_valid;
  tt_raw_wr_t                                    raw;
  logic                                          proj_valid;
  tt_proj_t                                      proj;
  tt_store_rd_t   [MAX_CHANNELS-1:0]             store_rd;
  tt_stored_seg_t [MAX_CHANNELS-1:0]             store_rd_data;
  tt_link_count_t                                link_count;
  logic                                          edge_valid;
  logic           [            31:0]             edge_word;
  logic           [             1:0]             edge_band;
  logic                                          edge_late;
  logic                                          edge_deadline;
  logic                                          edge_close_valid;
  logic                                          edge_close_ontime;
  logic           [             1:0]             withhold;
  logic           [             1:0]             fwd_valid;
  logic           [             1:0][XIDX_W-1:0] fwd_number;

  tt_link_input #(
      .BUILD(BUILD),
      .LINK (LINK)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .link_valid_i       (link_valid),
      .link_data_i        (link_data),
      .link_parity_i      (link_parity),
      .ev_open_i          (ev_open),
      .ev_tag_i           (ev_tag),
      .evcfg_i            (evcfg),
      .xcfg_i             (xcfg),
      .now_i              (now),
      .close_valid_o      (close_valid),
      .close_o            (close),
      .raw_valid_o        (raw_valid),
      .raw_o              (raw),
      .proj_valid_o       (proj_valid),
      .proj_o             (proj),
      .edge_valid_o       (edge_valid),
      .edge_word_o        (edge_word),
      .edge_band_o        (edge_band),
      .edge_late_o        (edge_late),
      .edge_deadline_o    (edge_deadline),
      .edge_close_valid_o (edge_close_valid),
      .edge_close_ontime_o(edge_close_ontime),
      .withhold_i         (withhold),
      .fwd_valid_i        (fwd_valid),
      .fwd_number_i       (fwd_number),
      .store_rd_i         (store_rd),
      .store_rd_data_o    (store_rd_data),
      .count_o            (link_count)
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
    int      deadline;     // port cycle of the exchange deadline
  } model_event_t;

  // Answer of the collector stub to an edge word
  typedef enum int {
    REPLY_NONE,
    REPLY_WITHHOLD,
    REPLY_LOWER,
    REPLY_UPPER
  } reply_e;

  typedef struct {
    int unsigned due;     // cycle in which the output is present
    logic [31:0] word;
    logic [1:0]  band;
    logic        late;
    reply_e      reply;
    int unsigned number;
  } expected_edge_t;

  typedef struct {
    int unsigned due;
    bit          checked;  // on-time bit only for processed events with the link enabled
    bit          ontime;
  } expected_edge_close_t;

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

  model_event_t         open_events        [$];
  expected_raw_t        expected_raw       [$];
  expected_proj_t       expected_proj      [$];
  expected_close_t      expected_close     [$];
  expected_edge_t       expected_edge      [$];
  expected_edge_close_t expected_edge_close[$];
  int unsigned          expected_pulse     [$];
  bit                   random_replies;
  int unsigned          edge_seen;
  int unsigned          covered            [string];
  tt_stored_seg_t       expected_store     [2]      [SEGS];
  bit                   store_written      [2]      [SEGS];
  int                   serial_count;
  int unsigned          model_count        [6];
  int unsigned          dut_count          [6];
  int unsigned          raw_seen;
  int unsigned          proj_seen;
  int unsigned          close_seen;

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
    result.fwd = '{side: FWD_NONE, number: '0};
    return result;
  endfunction

  function automatic void cover_point(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  // Edge marks and deadline flag of a word used for tracking, and the answer the stub will give
  function automatic expected_edge_t model_edge(tt_seg_t segment, int now_cycle,
                                                model_event_t event_state);
    expected_edge_t item;
    int y;
    int edge_lo;
    int edge_hi;
    y = int'(segment.y);
    edge_lo = int'($signed(xcfg[event_state.tag.cfg_bank].edge_lo[LAYER]));
    edge_hi = int'($signed(xcfg[event_state.tag.cfg_bank].edge_hi[LAYER]));
    item.due = now_cycle + 3;
    item.word = segment;
    item.band[0] = y < 0 && y <= edge_lo;
    item.band[1] = y >= 0 && y >= edge_hi;
    item.late = now_cycle >= event_state.deadline;
    item.reply = REPLY_NONE;
    item.number = 0;
    if (random_replies && item.band != 2'b00) begin
      int unsigned pick;
      pick = $urandom_range(0, 3);
      if (pick == 0) item.reply = REPLY_WITHHOLD;
      else if (pick != 1) item.reply = item.band[0] ? REPLY_LOWER : REPLY_UPPER;
      item.number = $urandom_range(0, 2 ** XIDX_W - 1);
    end
    if (y == edge_lo && item.band[0]) cover_point("lower_at_limit");
    if (y == edge_lo + 1 && y < 0 && !item.band[0]) cover_point("lower_above_limit");
    if (y == edge_hi && item.band[1]) cover_point("upper_at_limit");
    if (y == edge_hi - 1 && y >= 0 && !item.band[1]) cover_point("upper_below_limit");
    if (y == 0 && item.band[1]) cover_point("zero_upper");
    if (y == 0 && edge_lo >= 0) cover_point("zero_never_lower");
    if (y == -1 && edge_hi < 0) cover_point("minus_one_never_upper");
    if (now_cycle + 1 == event_state.deadline) cover_point("word_before_deadline");
    if (now_cycle == event_state.deadline) cover_point("word_in_deadline_cycle");
    if (item.reply == REPLY_WITHHOLD) cover_point("withheld");
    if (item.reply == REPLY_WITHHOLD && event_state.tag.slot_valid)
      cover_point("withheld_buffered");
    if (item.reply == REPLY_LOWER) cover_point("forwarded_lower");
    if (item.reply == REPLY_UPPER) cover_point("forwarded_upper");
    return item;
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
    begin
      expected_edge_close_t edge_item;
      edge_item.due = now_cycle + 3;
      edge_item.checked = event_state.tag.processed
          && evcfg[event_state.tag.cfg_bank].link_enable[LINK];
      edge_item.ontime = by_timer ? now_cycle < event_state.deadline
                                  : now_cycle <= event_state.deadline;
      if (edge_item.checked && now_cycle == event_state.deadline) begin
        cover_point(by_timer ? "timer_in_deadline_cycle" : "marker_in_deadline_cycle");
      end
      if (edge_item.checked && by_timer && now_cycle + 1 == event_state.deadline) begin
        cover_point("timer_before_deadline_cycle");
      end
      expected_edge_close.push_back(edge_item);
    end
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
      event_state.deadline = now_cycle + int'(xcfg[pretrigger_tag.cfg_bank].deadline);
      open_events.push_back(event_state);
    end

    // A link that has not closed a processed event by its deadline cycle sends the pulse
    foreach (open_events[n]) begin
      if (open_events[n].tag.processed && open_events[n].deadline == now_cycle
          && evcfg[open_events[n].tag.cfg_bank].link_enable[LINK]
          && (expected_pulse.size() == 0 || expected_pulse[$] != now_cycle + 3)) begin
        expected_pulse.push_back(now_cycle + 3);
      end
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
              expected_edge_t edge_item;
              edge_item = model_edge(segment, now_cycle, open_events[0]);
              expected_edge.push_back(edge_item);
              item.serial = open_events[0].serial;
              item.proj   = project(segment, cfg, index);
              case (edge_item.reply)
                REPLY_LOWER:
                item.proj.fwd = '{side: FWD_LOWER, number: XIDX_W'(edge_item.number)};
                REPLY_UPPER:
                item.proj.fwd = '{side: FWD_UPPER, number: XIDX_W'(edge_item.number)};
                default: ;
              endcase
              if (edge_item.reply != REPLY_WITHHOLD) expected_proj.push_back(item);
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

        check_edge();
        model_cycle();
      end
    end
  end

  // Edge path with exact timing, and the stub's answer in the cycle after each edge word
  reply_e      next_reply;
  int unsigned next_number;

  task automatic check_edge();
    bit want_pulse;
    withhold   = '0;
    fwd_valid  = '0;
    fwd_number = '0;
    case (next_reply)
      REPLY_WITHHOLD: withhold[$urandom_range(0, 1)] = 1'b1;
      REPLY_LOWER: begin
        fwd_valid[0]  = 1'b1;
        fwd_number[0] = XIDX_W'(next_number);
      end
      REPLY_UPPER: begin
        fwd_valid[1]  = 1'b1;
        fwd_number[1] = XIDX_W'(next_number);
      end
      default: ;
    endcase
    next_reply = REPLY_NONE;

    if (expected_edge.size() != 0 && expected_edge[0].due == cycle) begin
      expected_edge_t item;
      item = expected_edge.pop_front();
      if (!edge_valid || edge_word !== item.word || edge_band !== item.band
          || edge_late !== item.late) begin
        $error(
            "cycle %0d: edge valid %0b word %h band %b late %b, expected word %h band %b late %b",
            cycle, edge_valid, edge_word, edge_band, edge_late, item.word, item.band, item.late);
        errors++;
      end
      next_reply  = item.reply;
      next_number = item.number;
      edge_seen++;
    end else if (edge_valid) begin
      $error("cycle %0d: unexpected edge word %h", cycle, edge_word);
      errors++;
    end

    want_pulse = expected_pulse.size() != 0 && expected_pulse[0] == cycle;
    if (want_pulse) void'(expected_pulse.pop_front());
    if (edge_deadline !== want_pulse) begin
      $error("cycle %0d: deadline pulse %b, expected %b", cycle, edge_deadline, want_pulse);
      errors++;
    end

    if (expected_edge_close.size() != 0 && expected_edge_close[0].due == cycle) begin
      expected_edge_close_t item;
      item = expected_edge_close.pop_front();
      if (!edge_close_valid || (item.checked && edge_close_ontime !== item.ontime)) begin
        $error("cycle %0d: edge close %b on time %b, expected on time %b", cycle, edge_close_valid,
               edge_close_ontime, item.ontime);
        errors++;
      end
    end else if (edge_close_valid) begin
      $error("cycle %0d: unexpected edge close", cycle);
      errors++;
    end
  endtask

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

  // EXCHANGE
  function automatic tt_xchg_cfg_t xchg_cfg(int deadline, int edge_lo, int edge_hi);
    tt_xchg_cfg_t cfg;
    cfg = '0;
    cfg.enable = 4'b1100;
    cfg.deadline = TIMER_W'(deadline);
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      cfg.edge_lo[layer] = 14'(edge_lo + int'(layer) - int'(LAYER));
      cfg.edge_hi[layer] = 14'(edge_hi - int'(layer) + int'(LAYER));
    end
    return cfg;
  endfunction

  function automatic logic [31:0] word_at(int y);
    tt_seg_t segment;
    segment   = tt_seg_t'(random_word());
    segment.y = Y_W'(y);
    return segment;
  endfunction

  task automatic send_y(int y);
    drive(1'b0, '0, 1'b1, word_at(y), 1'b1);
  endtask

  // Waits until the link has closed every processed event
  task automatic processed_closed();
    bit open;
    do begin
      open = 1'b0;
      foreach (open_events[n]) open |= open_events[n].tag.processed;
      if (open) @(negedge clk);
    end while (open);
  endtask

  task automatic xchg_rules();
    int band_y[];
    random_replies = 1'b1;

    // Band limits
    xcfg[0] = xchg_cfg(1000, -300, 300);
    evcfg[0] = random_cfg(1'b1, 50, 400);
    band_y = '{-300, -299, -301, 300, 299, 301, 0, -1, 4095, -4095, 1};
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    foreach (band_y[n]) send_y(band_y[n]);
    send_marker(band_y.size());
    settle();

    // Lower limit above zero and upper limit below it, in the other bank
    xcfg[1]  = xchg_cfg(1000, 5, -5);
    evcfg[1] = random_cfg(1'b1, 50, 400);
    band_y   = '{0, -1, 1, 5, -5, 4, -4096 + 1};
    open_event(1'b1, 1'b1, 1'b1, 1'b1);
    foreach (band_y[n]) send_y(band_y[n]);
    send_marker(band_y.size());
    settle();

    // Empty bands of the reset values
    xcfg[0] = xchg_cfg(1000, -4096, 4096);
    band_y  = '{-4095, 4095, 0, -1};
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    foreach (band_y[n]) send_y(band_y[n]);
    send_marker(band_y.size());
    settle();

    // Words around the deadline cycle, pretrigger plus 12
    xcfg[0] = xchg_cfg(12, -300, 300);
    open_event(1'b1, 1'b1, 1'b0, 1'b1);
    idle(9);
    for (int n = 0; n < 5; n++) send_y(n % 2 == 0 ? -1000 : 1000);
    send_marker(5);
    settle();

    // Marker in the deadline cycle, then in the cycle after it
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    idle(11);
    send_marker(0);
    settle();
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    idle(12);
    send_marker(0);
    settle();

    // Inactivity timer expiring in the deadline cycle and in the cycle before it
    evcfg[0] = random_cfg(1'b1, 12, 0);
    open_event(1'b1, 1'b1, 1'b0, 1'b1);
    settle();
    evcfg[0] = random_cfg(1'b1, 11, 0);
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    settle();

    // Zero deadline, with a word in the pretrigger cycle
    xcfg[0]  = xchg_cfg(0, -300, 300);
    evcfg[0] = random_cfg(1'b1, 50, 400);
    drive(1'b1, make_tag(1'b1, 1'b1, 1'b0, 1'b1), 1'b1, word_at(-2000), 1'b1);
    send_y(2000);
    send_marker(2);
    settle();

    // Disabled link and not-processed event send no edge word and no pulse
    xcfg[0]  = xchg_cfg(3, -300, 300);
    evcfg[0] = random_cfg(1'b0, 50, 400);
    open_event(1'b1, 1'b0, 1'b0, 1'b1);
    send_y(-2000);
    send_marker(1);
    settle();
    evcfg[0] = random_cfg(1'b1, 50, 400);
    open_event(1'b0, 1'b0, 1'b0, 1'b1);
    send_y(-2000);
    send_marker(1);
    settle();

    // Random mix with one processed event at a time, as the front end allows. Processed events
    // take bank 0, which changes only while none of its events is open, and the others bank 1.
    evcfg[1] = random_cfg(1'b1, 7, 0);
    for (int unsigned event_number = 0; event_number < RANDOM_EVENTS; event_number++) begin
      int unsigned words;
      bit processed;
      bit short_timer;
      processed = $urandom_range(0, 2) != 0;
      if (open_events.size() >= QUEUE_DEPTH - 2) processed_closed();
      if (processed) begin
        processed_closed();
        idle(4);
        short_timer = $urandom_range(0, 3) != 0;
        xcfg[0] = xchg_cfg($urandom_range(0, 30), -int'($urandom_range(0, 4095)),
                           int'($urandom_range(0, 4095)));
        evcfg[0] = random_cfg($urandom_range(0, 7) != 0, short_timer ? 9 : 0, short_timer ? 0 : 25);
      end
      open_event(processed, $urandom_range(0, 1) == 1, !processed, $urandom_range(0, 4) != 0);
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 20));
      words = $urandom_range(0, SEGS + 2);
      for (int unsigned word = 0; word < words; word++) begin
        drive(1'b0, '0, 1'b1, random_word(), $urandom_range(0, 19) != 0);
        if ($urandom_range(0, 5) == 0) idle($urandom_range(1, 6));
      end
      if ($urandom_range(0, 5) != 0) send_marker(words);
    end
    settle();

    foreach (covered[name]) $display("cover %s %0d", name, covered[name]);
    foreach (xchg_required[n]) begin
      if (!covered.exists(xchg_required[n])) begin
        $error("exchange rules never reached %s", xchg_required[n]);
        errors++;
      end
    end
  endtask

  string xchg_required[] = '{
      "lower_at_limit",
      "lower_above_limit",
      "upper_at_limit",
      "upper_below_limit",
      "zero_upper",
      "zero_never_lower",
      "minus_one_never_upper",
      "word_before_deadline",
      "word_in_deadline_cycle",
      "marker_in_deadline_cycle",
      "timer_in_deadline_cycle",
      "timer_before_deadline_cycle",
      "withheld",
      "withheld_buffered",
      "forwarded_lower",
      "forwarded_upper"
  };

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
    xcfg = '0;
    withhold = '0;
    fwd_valid = '0;
    fwd_number = '0;
    next_reply = REPLY_NONE;
    next_number = 0;
    random_replies = 1'b0;
    edge_seen = 0;
    evcfg[0] = random_cfg(1'b1, 50, 400);
    evcfg[1] = random_cfg(1'b0, 0, 0);

    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    if (test_name == "timer_saturation") begin
      timer_saturation();
    end else if (test_name == "exchange") begin
      xchg_rules();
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
    if (expected_raw.size() != 0 || expected_proj.size() != 0 || expected_close.size() != 0
        || expected_edge.size() != 0 || expected_edge_close.size() != 0
        || expected_pulse.size() != 0) begin
      $error(
          "outputs missing: %0d raw, %0d projected, %0d closes, %0d edge words, %0d edge closes, %0d pulses",
          expected_raw.size(), expected_proj.size(), expected_close.size(), expected_edge.size(),
          expected_edge_close.size(), expected_pulse.size());
      errors++;
    end
    $display(
        "link input: %0d closes, %0d raw words, %0d projected segments, %0d edge words, %0d cycles",
        close_seen, raw_seen, proj_seen, edge_seen, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
