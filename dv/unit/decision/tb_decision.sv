// Unit testbench of the trigger decision against a model of the trigger conditions.
module tb_decision;
  import tt_pkg::*;

  // The large build lets the survivor count pass 255
  localparam tt_build_t BUILD = '{
      layers: 8,
      channels: 3,
      segs_per_link: 128,
      events: 16,
      min_layers: 4
  };
  localparam int unsigned SLOTS = tt_cand_slots(BUILD);
  localparam int unsigned PORTS = tt_ports(BUILD);
  localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned WordLatency = 3;  // accept to word
  localparam int unsigned SelectLatency = 4;  // current request to counts of its bank
  localparam int unsigned FinalLatency = 3;  // final to counts marked final
  localparam int unsigned MaxDecideCycles = 8;  // last result, final or transfer to word
  localparam int unsigned MaxWaitCycles = 2000;

  // SCENARIOS
  // Each scenario biases the random configuration towards one part of the rules.
  typedef enum int unsigned {
    ScenarioMixed,
    ScenarioPair,
    ScenarioPrescale,
    ScenarioLate,
    ScenarioDense,
    ScenarioCeded,
    ScenarioHold
  } scenario_e;

  string       scenario_name;
  scenario_e   scenario;
  string       seed_name;
  int unsigned seed;
  int unsigned event_total;
  int unsigned errors = 0;
  int unsigned check_errors = 0;
  int unsigned checked_words = 0;
  int unsigned seen_trigger = 0;
  int unsigned seen_late = 0;
  int unsigned seen_saturated = 0;
  int unsigned seen_raw_unscaled = 0;
  int unsigned seen_xchg_error = 0;
  int unsigned seen_status_error = 0;
  int unsigned seen_status_cleared = 0;
  int unsigned seen_status_bit[2][7];
  int unsigned checked_records;
  int unsigned concurrent_writes = 0;
  int unsigned widest_cycle = 0;
  int unsigned seen_last_port = 0;
  int unsigned seen_ceded = 0;
  int unsigned seen_all_ceded = 0;
  int unsigned seen_imported_reference = 0;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario_name)) scenario_name = "mixed";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "flint";
    seed = 0;
    foreach (seed_name[i]) seed = seed * 31 + int'(seed_name[i]);
    if (!$value$plusargs("events=%d", event_total)) event_total = 200;
    case (scenario_name)
      "mixed":    scenario = ScenarioMixed;
      "pair":     scenario = ScenarioPair;
      "prescale": scenario = ScenarioPrescale;
      "late":     scenario = ScenarioLate;
      "dense":    scenario = ScenarioDense;
      "ceded":    scenario = ScenarioCeded;
      "hold":     scenario = ScenarioHold;
      default:    $fatal(1, "unknown scenario %s", scenario_name);
    endcase
    void'($urandom(seed));
  end

  // CLOCK, RESET AND TIME
  logic        clk;
  logic        rst_n;
  tt_time_t    now;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 16'd1;
  end

  initial begin
    cycle = 0;
    now   = 16'hff00;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // DUT
  logic                                            ev_open;
  tt_tag_t                                         ev_tag;
  logic                                            dec_req_valid;
  tt_dec_req_t                                     dec_req;
  logic                                            dec_req_ready;
  logic        [  PORTS-1:0]                       res_valid;
  tt_fit_res_t [  PORTS-1:0]                       res;
  logic        [        1:0][SLOTS-1:0]            live;
  logic        [        1:0][SLOTS-1:0][GEN_W-1:0] gen;
  logic        [        1:0]                       survivors_final;
  tt_evcfg_t   [        1:0]                       evcfg;
  logic                                            contrib_valid;
  tt_contrib_t                                     contrib;
  logic                                            dec_done;
  logic        [ QIDX_W-1:0]                       dec_done_qidx;
  logic                                            fmt_valid;
  tt_fmt_req_t                                     fmt;
  logic                                            fmt_ready;
  logic                                            rec_rd_bank;
  logic        [CSLOT_W-1:0]                       rec_rd_slot;
  tt_record_t                                      rec_rd;
  logic                                            late;
  logic                                            trigger;
  logic        [QUEUE_DEPTH-1:0]                   late_entries;
  logic        [QUEUE_DEPTH-1:0]                   late_entries_q;
  logic                                            xchg_error;
  logic        [        1:0][SLOTS-1:0]            slot_ceded;
  logic        [ TRACKS_W-1:0]                     ceded;

  tt_decision #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ev_open_i      (ev_open),
      .ev_tag_i       (ev_tag),
      .dec_req_valid_i(dec_req_valid),
      .dec_req_i      (dec_req),
      .dec_req_ready_o(dec_req_ready),
      .late_entries_i (late_entries),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .live_i         (live),
      .gen_i          (gen),
      .final_i        (survivors_final),
      .evcfg_i        (evcfg),
      .now_i          (now),
      .contrib_valid_o(contrib_valid),
      .contrib_o      (contrib),
      .dec_done_o     (dec_done),
      .dec_done_qidx_o(dec_done_qidx),
      .fmt_valid_o    (fmt_valid),
      .fmt_o          (fmt),
      .fmt_ready_i    (fmt_ready),
      .rec_rd_bank_i  (rec_rd_bank),
      .rec_rd_slot_i  (rec_rd_slot),
      .rec_rd_o       (rec_rd),
      .slot_ceded_o   (slot_ceded),
      .ceded_o        (ceded),
      .late_o         (late),
      .trigger_o      (trigger),
      .xchg_error_o   (xchg_error)
  );

  // MODEL
  logic [NUM_CONDITIONS-1:0][15:0] model_prescale_count;
  logic [NUM_CONDITIONS-1:0][15:0] fixed_prescale;

  function automatic int signed_qpt(tt_record_t record);
    return int'(signed'(record.qpt));
  endfunction

  function automatic bit model_base_pass(tt_condition_t cond, tt_record_t record, int hits);
    int qpt;
    int magnitude;
    qpt = signed_qpt(record);
    magnitude = qpt < 0 ? -qpt : qpt;
    return magnitude <= int'(cond.qpt_limit) && int'(record.pid_sum) >= int'(cond.pid_thr) * hits;
  endfunction

  // Expected word of a processed event, prescalers advanced in event order
  function automatic tt_contrib_t model_word(tt_dec_req_t request, tt_evcfg_t cfg, bit survivor[],
                                             tt_record_t records[], int hits[]);
    tt_contrib_t word;
    int tracks;
    word = '0;
    word.evnum = request.evnum;
    word.cfg_id = request.cfg_id;
    word.link_error = request.link_error;
    word.timeout = request.timeout;
    word.overflow = !request.slot_valid;
    word.not_processed = !request.processed;
    if (!request.processed) return word;
    tracks = 0;
    foreach (survivor[s]) if (survivor[s]) tracks++;
    word.tracks = tracks > 255 ? 8'd255 : 8'(tracks);
    for (int k = 0; k < NUM_CONDITIONS; k++) begin
      tt_condition_t cond;
      int passing;
      int positive;
      int negative;
      cond = cfg.cond[k];
      passing = 0;
      positive = 0;
      negative = 0;
      foreach (survivor[s]) begin
        if (survivor[s] && model_base_pass(cond, records[s], hits[s])) begin
          int qpt;
          qpt = signed_qpt(records[s]);
          if (qpt > 0) positive++;
          if (qpt < 0) negative++;
          if (cond.charge == 2'd1 && qpt > 0) passing++;
          else if (cond.charge == 2'd2 && qpt < 0) passing++;
          else if (cond.charge == 2'd0 || cond.charge == 2'd3) passing++;
        end
      end
      if (cond.pair) begin
        word.raw[k] = cond.enable && (positive < negative ? positive : negative) >= int'(cond.min_count);
      end else begin
        word.raw[k] = cond.enable && passing >= int'(cond.min_count);
      end
      if (word.raw[k]) begin
        word.prescaled[k] = model_prescale_count[k] == 0;
        if (int'(model_prescale_count[k]) + 1 >= int'(cond.prescale)) model_prescale_count[k] = 0;
        else model_prescale_count[k] = model_prescale_count[k] + 1;
      end
    end
    word.trigger = |word.prescaled;
    return word;
  endfunction

  // STIMULUS HELPERS
  function automatic logic signed [QPT_W-1:0] random_qpt(logic [15:0] limit);
    case ($urandom_range(
        0, 9
    ))
      0: return 16'sh8000;
      1: return 16'sh7fff;
      2: return 16'sh0000;
      3: return QPT_W'(limit);
      4: return -QPT_W'(limit);
      5: return QPT_W'(limit) + 16'sd1;
      6: return -QPT_W'(limit) - 16'sd1;
      default: return QPT_W'($urandom_range(0, 8000)) - 16'sd4000;
    endcase
  endfunction

  function automatic tt_condition_t random_condition(int k);
    tt_condition_t cond;
    cond.enable = $urandom_range(0, 9) < 8;
    cond.pair = scenario == ScenarioPair ? $urandom_range(0, 3) != 0 : $urandom_range(0, 3) == 0;
    cond.charge = 2'($urandom_range(0, 3));
    cond.min_count = 8'($urandom_range(0, 4));
    if (scenario == ScenarioDense && $urandom_range(0, 1) == 1)
      cond.min_count = 8'($urandom_range(100, 255));
    cond.pid_thr   = $urandom_range(0, 3) == 0 ? 8'd0 : 8'($urandom_range(0, 60));
    cond.qpt_limit = $urandom_range(0, 5) == 0 ? 16'hffff : 16'($urandom_range(0, 4000));
    if ($urandom_range(0, 9) == 0) cond.qpt_limit = 16'h8000;
    cond.prescale = fixed_prescale[k];
    return cond;
  endfunction

  function automatic tt_evcfg_t random_config();
    tt_evcfg_t cfg;
    cfg = '0;
    cfg.cfg_id = 8'($urandom);
    cfg.budget = scenario == ScenarioLate ? 16'($urandom_range(0, 12)) : 16'($urandom_range(0, 40));
    for (int k = 0; k < NUM_CONDITIONS; k++) cfg.cond[k] = random_condition(k);
    return cfg;
  endfunction

  function automatic tt_record_t random_record(logic [15:0] limit);
    tt_record_t record;
    record = tt_record_t'({$urandom, $urandom});
    record.kind = KIND_TRACK;
    if (scenario == ScenarioCeded && $urandom_range(0, 2) == 0) record.kind = 2'b00;
    record.qpt = random_qpt(limit);
    record.pid_sum = $urandom_range(0, 3) == 0 ? 11'($urandom) : 11'($urandom_range(0, 400));
    return record;
  endfunction

  // DRIVERS
  tt_contrib_t              expected_words    [$];
  tt_fmt_req_t              expected_fmts     [$];
  tt_time_t                 expected_last_time[$];
  logic                     expected_cfg_bank [$];
  logic        [QIDX_W-1:0] expected_qidx     [$];
  tt_xside_status_t [1:0]   expected_xstatus  [$];
  bit                       word_xchg_error;
  logic                     request_taken;
  int unsigned              transfer_cycles   [$];
  logic                     expected_be_bank  [$];
  int unsigned              word_cycles       [$];
  int unsigned              fmt_cycles        [$];
  int unsigned              last_fmt_cycle = 0;
  int unsigned              final_cycle       [2];
  int unsigned              last_result_cycle [2];
  bit                       ready_trace       [int unsigned];
  logic                     selected_bank;
  int unsigned              words_seen = 0;
  int unsigned              fmts_seen = 0;

  typedef struct packed {
    int unsigned ready;
    tt_fit_res_t res;
  } tt_pending_t;

  tt_pending_t pending[$];

  // A transferred request leaves the port, which then carries noise
  task automatic retire_request();
    if (request_taken) begin
      request_taken = 1'b0;
      dec_req_valid = 1'b0;
    end
    if (!dec_req_valid) begin
      dec_req = tt_dec_req_t'({$urandom, $urandom, $urandom, $urandom});
    end
  endtask

  // Up to one result per port and cycle, each to a different slot, on randomly chosen ports
  task automatic deliver_results();
    int unsigned taken;
    logic [CSLOT_W-1:0] used[$];
    retire_request();

    // The late bits may change at any time, so every cycle before the word matters
    if ($urandom_range(0, 9) == 0) late_entries = QUEUE_DEPTH'({$urandom, $urandom});
    taken = 0;
    res_valid = '0;
    res = '0;
    for (int i = 0; i < pending.size() && taken < PORTS; i++) begin
      bit clash;
      clash = 0;
      foreach (used[u]) if (used[u] == pending[i].res.cslot) clash = 1;
      if (pending[i].ready <= cycle && !clash && $urandom_range(0, 3) != 0) begin
        int unsigned port;
        port = $urandom_range(0, PORTS - 1);
        while (res_valid[port]) port = (port + 1) % PORTS;
        res_valid[port] = 1'b1;
        res[port] = pending[i].res;
        last_result_cycle[pending[i].res.be_bank] = cycle;
        if (port == PORTS - 1) seen_last_port++;
        used.push_back(pending[i].res.cslot);
        pending.delete(i);
        i--;
        taken++;
      end
    end
    if (taken > widest_cycle) widest_cycle = taken;
  endtask

  always @(negedge clk) begin
    fmt_ready <= $urandom_range(0, 9) < 7;
  end

  // CHECKERS

  // The handshake is the transfer into the decision, which may accept the request later
  always @(posedge clk) begin
    if (scenario == ScenarioHold) ready_trace[cycle] = dec_req_ready;
    if (rst_n && dec_req_valid && dec_req_ready) request_taken <= 1'b1;
  end

  // The word takes the late bit of its entry from the cycle before it leaves
  always @(posedge clk) begin
    late_entries_q <= late_entries;
  end

  always @(posedge clk) begin
    if (rst_n && dec_req_valid && dec_req_ready) transfer_cycles.push_back(cycle);
    if (rst_n && contrib_valid) begin
      tt_contrib_t expected;
      tt_time_t latency;
      logic [QIDX_W-1:0] qidx;
      tt_xside_status_t [1:0] xstatus;
      bit status_set;
      bit entry_late;
      int unsigned start;
      int unsigned decidable;
      logic bank;
      if (expected_words.size() == 0 || transfer_cycles.size() == 0) begin
        $error("unexpected contribution word %h", contrib);
        check_errors++;
      end else begin
        expected = expected_words.pop_front();
        latency = now - expected_last_time.pop_front();
        expected.late = 32'(latency) > 32'(evcfg[expected_cfg_bank.pop_front()].budget);
        qidx = expected_qidx.pop_front();
        xstatus = expected_xstatus.pop_front();
        status_set = 0;
        for (int side = 0; side < 2; side++) begin
          if (status_has_bit(xstatus[side])) status_set = 1;
        end
        entry_late = late_entries_q[qidx[$clog2(QUEUE_DEPTH)-1:0]];
        expected.xchg_error = !expected.not_processed && (status_set || entry_late);
        word_xchg_error = expected.xchg_error;
        if (expected.not_processed && status_set) seen_status_cleared++;
        if (!expected.not_processed && status_set && !entry_late) begin
          seen_status_error++;
          for (int side = 0; side < 2; side++) begin
            for (int k = 0; k < 7; k++) begin
              if (xstatus == single_status(side, k)) seen_status_bit[side][k]++;
            end
          end
        end
        if (contrib !== expected) begin
          $error("event %0d word %h, expected %h", words_seen, contrib, expected);
          check_errors++;
        end
        // A not-processed event is accepted once it is transferred and the previous formatter
        // request is taken, and a processed one no later than its counts can be ready
        start = transfer_cycles.pop_front();
        bank  = expected_be_bank.pop_front();
        if (last_fmt_cycle + 1 > start) start = last_fmt_cycle + 1;
        decidable = start;
        if (!expected.not_processed) begin
          if (final_cycle[bank] > decidable) decidable = final_cycle[bank];
          if (last_result_cycle[bank] > decidable) decidable = last_result_cycle[bank];
        end
        if (expected.not_processed && cycle != start + WordLatency) begin
          $error("not-processed word left %0d cycles after its transfer, expected %0d",
                 cycle - start, WordLatency);
          check_errors++;
        end
        if (cycle < start + WordLatency || cycle > decidable + MaxDecideCycles) begin
          $error("word left %0d cycles after the event could be decided", cycle - decidable);
          check_errors++;
        end
        word_cycles.push_back(cycle);
        if (!dec_done || dec_done_qidx !== qidx) begin
          $error("dec_done missing or wrong queue entry");
          check_errors++;
        end
        if (late !== expected.late || trigger !== expected.trigger
            || xchg_error !== expected.xchg_error) begin
          $error("late, trigger or xchg_error pulse differs from the word");
          check_errors++;
        end
        checked_words++;
        if (contrib.trigger) seen_trigger++;
        if (contrib.late) seen_late++;
        if (contrib.xchg_error) seen_xchg_error++;
        if (contrib.tracks == 8'hff) seen_saturated++;
        if (contrib.raw != contrib.prescaled) seen_raw_unscaled++;
      end
      words_seen++;
    end else if (rst_n && (dec_done || late || trigger || xchg_error)) begin
      $error("decision pulse without a contribution word");
      check_errors++;
    end
    if (rst_n && fmt_valid && fmt_ready) begin
      tt_fmt_req_t expected;
      if (expected_fmts.size() == 0) begin
        $error("unexpected formatter request");
        check_errors++;
      end else begin
        expected = expected_fmts.pop_front();
        last_fmt_cycle = cycle;
        fmt_cycles.push_back(cycle);
        expected.contrib.late = fmt.contrib.late;
        expected.contrib.xchg_error = word_xchg_error;
        if (fmt !== expected) begin
          $error("event %0d formatter request %h, expected %h", fmts_seen, fmt, expected);
          check_errors++;
        end
      end
      fmts_seen++;
    end
  end

  // The ceded count leaves with the word and is zero in every other cycle
  int unsigned expected_ceded[$];
  int unsigned ceded_words = 0;
  int unsigned ceded_errors = 0;

  always @(posedge clk) begin
    if (rst_n && contrib_valid) begin
      if (expected_ceded.size() == 0 || 32'(ceded) != expected_ceded[0]) begin
        $error("word %0d ceded count %0d, expected %0d", ceded_words, ceded,
               expected_ceded.size() == 0 ? 0 : expected_ceded[0]);
        ceded_errors++;
      end
      if (ceded != 0) seen_ceded++;
      if (expected_ceded.size() != 0) void'(expected_ceded.pop_front());
      ceded_words++;
    end else if (rst_n && ceded != 0) begin
      $error("ceded count %0d without a contribution word", ceded);
      ceded_errors++;
    end
  end

  // EVENT SEQUENCE
  logic       [1:0][SLOTS-1:0] model_live;
  tt_record_t                  model_record[2][SLOTS];
  logic       [1:0][SLOTS-1:0] model_ceded;
  logic                        next_bank;

  task automatic idle_cycles(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      deliver_results();
    end
  endtask

  // Results for slots that are not live in either bank keep the register files written while
  // the records are read.
  task automatic drive_idle_slot_results();
    logic [1:0][SLOTS-1:0] used;
    used = '0;
    res_valid = '0;
    res = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      int unsigned slot;
      logic bank;
      bank = 1'($urandom);
      slot = $urandom_range(0, SLOTS - 1);
      if ($urandom_range(0, 1) == 1 && !model_live[bank][slot] && !used[bank][slot]) begin
        used[bank][slot] = 1'b1;
        res_valid[port] = 1'b1;
        res[port].cslot = CSLOT_W'(slot);
        res[port].gen = gen[bank][slot];
        res[port].be_bank = bank;
        res[port].hits = 4'($urandom_range(1, 8));
        res[port].ceded = scenario == ScenarioCeded && $urandom_range(0, 1) == 1;
        res[port].record = random_record(16'd1000);
        concurrent_writes++;
      end
    end
  endtask

  // The formatter reads one record per cycle and takes each two cycles after its address, so the
  // addresses go out back to back and every record is checked two cycles later.
  task automatic check_records(logic bank);
    int unsigned slots[$];
    int unsigned s;

    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (model_live[bank][slot]) slots.push_back(slot);
    end

    for (int unsigned i = 0; i < slots.size() + 2; i++) begin
      @(negedge clk);
      drive_idle_slot_results();
      if (i >= 2) begin
        s = slots[i-2];
        if (rec_rd !== model_record[bank][s]) begin
          $error("bank %0d slot %0d record %h, expected %h", bank, s, rec_rd,
                 model_record[bank][s]);
          errors++;
        end
        if (slot_ceded[bank][s] !== model_ceded[bank][s]) begin
          $error("bank %0d slot %0d ceded bit %0b, expected %0b", bank, s, slot_ceded[bank][s],
                 model_ceded[bank][s]);
          errors++;
        end
        if (rec_rd.kind == 2'b00) seen_imported_reference++;
        checked_records++;
      end
      if (i < slots.size()) begin
        rec_rd_bank = bank;
        rec_rd_slot = CSLOT_W'(slots[i]);
      end
    end
    @(negedge clk);
    res_valid = '0;
  endtask

  // Noise on the other bank uses generations that never match
  task automatic add_noise(logic bank, int unsigned count);
    repeat (count) begin
      tt_pending_t item;
      int unsigned slot;
      slot = $urandom_range(0, SLOTS - 1);
      item.ready = cycle + $urandom_range(0, 30);
      item.res = '0;
      item.res.cslot = CSLOT_W'(slot);
      item.res.gen = gen[bank][slot] + GEN_W'($urandom_range(1, 15));
      item.res.be_bank = bank;
      item.res.hits = 4'($urandom_range(1, 8));
      item.res.record = random_record(16'd1000);
      pending.push_back(item);
    end
  endtask

  task automatic wait_decision(int unsigned words_before);
    int unsigned waited;
    waited = 0;
    while (words_seen == words_before) begin
      @(negedge clk);
      deliver_results();
      waited++;
      if (waited > MaxWaitCycles) $fatal(1, "no word for event %0d", words_before);
    end
    while (fmts_seen == words_before) begin
      @(negedge clk);
      deliver_results();
    end
  endtask

  task automatic present_request(tt_dec_req_t request);
    dec_req = request;
    dec_req_valid = 1'b1;
    expected_xstatus.push_back(request.xstatus);
    expected_be_bank.push_back(request.be_bank);
    selected_bank = request.be_bank;
  endtask

  // EXCHANGE STATUS
  // Bit +k of a side in the layout of the DAQ trailer
  function automatic bit status_bit(tt_xside_status_t status, int k);
    case (k)
      0: return status.in.error;
      1: return status.in.missing;
      2: return status.in.timeout;
      3: return status.in.flagged;
      4: return status.in.cut;
      5: return status.out[0];
      default: return status.out[1];
    endcase
  endfunction

  function automatic bit status_has_bit(tt_xside_status_t status);
    for (int k = 0; k < 7; k++) if (status_bit(status, k)) return 1;
    return 0;
  endfunction

  function automatic tt_xside_status_t [1:0] single_status(int side, int k);
    tt_xside_status_t [1:0] status;
    status = '0;
    case (k)
      0: status[side].in.error = 1'b1;
      1: status[side].in.missing = 1'b1;
      2: status[side].in.timeout = 1'b1;
      3: status[side].in.flagged = 1'b1;
      4: status[side].in.cut = 1'b1;
      5: status[side].out[0] = 1'b1;
      default: status[side].out[1] = 1'b1;
    endcase
    return status;
  endfunction

  // Half the requests carry no status, a quarter one bit and a quarter any bits of both sides
  function automatic tt_xside_status_t [1:0] random_xstatus();
    case ($urandom_range(0, 3))
      0: return single_status($urandom_range(0, 1), $urandom_range(0, 6));
      1: return {7'($urandom), 7'($urandom)};
      default: return '0;
    endcase
  endfunction

  function automatic tt_dec_req_t random_request(int unsigned index, tt_tag_t tag, tt_evcfg_t cfg);
    tt_dec_req_t request;
    request = tt_dec_req_t'({$urandom, $urandom, $urandom, $urandom});
    request.qidx = tag.qidx;
    request.evnum = EVNUM_W'(index * 7 + 3);
    request.cfg_id = cfg.cfg_id;
    request.cfg_bank = tag.cfg_bank;
    request.processed = tag.processed;
    request.be_bank = tag.be_bank;
    request.slot_valid = tag.slot_valid;
    request.slot = tag.slot;
    request.xstatus = random_xstatus();
    return request;
  endfunction

  function automatic tt_fmt_req_t model_fmt(tt_dec_req_t request, tt_contrib_t word, int tracks);
    tt_fmt_req_t expected;
    expected.processed = request.processed;
    expected.be_bank = request.be_bank;
    expected.slot_valid = request.slot_valid;
    expected.slot = request.slot;
    expected.tracks = TRACKS_W'(tracks);
    expected.contrib = word;
    expected.summary = request.summary;
    expected.xstatus = request.xstatus;
    return expected;
  endfunction

  task automatic run_not_processed(int unsigned index);
    tt_tag_t tag;
    tt_evcfg_t cfg;
    tt_dec_req_t request;
    logic cfg_bank;
    int unsigned words_before;
    bit no_survivor[];
    tt_record_t no_record[];
    int no_hits[];
    cfg_bank = 1'($urandom);
    cfg = random_config();
    evcfg[cfg_bank] = cfg;
    tag = tt_tag_t'($urandom);
    tag.processed = 1'b0;
    tag.cfg_bank = cfg_bank;
    @(negedge clk);
    ev_open = 1'b1;
    ev_tag  = tag;
    deliver_results();
    @(negedge clk);
    ev_open = 1'b0;
    deliver_results();
    idle_cycles($urandom_range(0, 5));
    request = random_request(index, tag, cfg);
    request.last_time = now - 16'($urandom_range(0, 20));
    expected_words.push_back(model_word(request, cfg, no_survivor, no_record, no_hits));
    expected_fmts.push_back(model_fmt(request, expected_words[$], 0));
    expected_last_time.push_back(request.last_time);
    expected_cfg_bank.push_back(cfg_bank);
    expected_qidx.push_back(request.qidx);
    expected_ceded.push_back(0);
    words_before = words_seen;
    present_request(request);
    wait_decision(words_before);
  endtask

  task automatic run_processed(int unsigned index);
    tt_tag_t tag;
    tt_evcfg_t cfg;
    tt_dec_req_t request;
    logic bank;
    logic cfg_bank;
    int unsigned survivor_target;
    int unsigned words_before;
    int unsigned phase_cycles;
    int unsigned final_delay;
    int unsigned request_delay;
    bit survivor[];
    bit kept[];
    bit ceded_slot[];
    int unsigned ceded_share;
    int unsigned ceded_total;
    tt_record_t records[];
    int hits[];
    logic [SLOTS-1:0][GEN_W-1:0] old_gen;
    logic [SLOTS-1:0][GEN_W-1:0] new_gen;
    logic [SLOTS-1:0] reused;

    bank = next_bank;
    next_bank = $urandom_range(0, 3) == 0 ? next_bank : !next_bank;
    cfg_bank = 1'($urandom);
    cfg = random_config();
    evcfg[cfg_bank] = cfg;
    tag = tt_tag_t'($urandom);
    tag.processed = 1'b1;
    tag.be_bank = bank;
    tag.cfg_bank = cfg_bank;

    survivor = new[SLOTS];
    kept = new[SLOTS];
    ceded_slot = new[SLOTS];
    records = new[SLOTS];
    hits = new[SLOTS];
    case (scenario)
      ScenarioDense:
      survivor_target = $urandom_range(0, 2) == 0 ? SLOTS : $urandom_range(200, SLOTS);
      default: survivor_target = $urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, 24);
    endcase
    // Some events cede none of their survivors and some all of them, and a few have over 300
    ceded_share = 0;
    if (scenario == ScenarioCeded) begin
      case ($urandom_range(0, 7))
        0: ceded_share = 0;
        1: ceded_share = 100;
        default: ceded_share = $urandom_range(10, 90);
      endcase
      if ($urandom_range(0, 7) == 0) survivor_target = $urandom_range(300, SLOTS);
    end
    for (int s = 0; s < SLOTS; s++) begin
      survivor[s] = $urandom_range(0, SLOTS - 1) < survivor_target;
      ceded_slot[s] = ceded_share != 0 && $urandom_range(0, 99) < ceded_share;
      kept[s] = survivor[s] && !ceded_slot[s];
      records[s] = random_record(cfg.cond[$urandom_range(0, NUM_CONDITIONS-1)].qpt_limit);
      hits[s] = $urandom_range(1, 8);
      old_gen[s] = GEN_W'($urandom);
      reused[s] = $urandom_range(0, 3) == 0;
      new_gen[s] = reused[s] ? old_gen[s] + 1'b1 : old_gen[s];
    end

    // Open the event on its bank
    @(negedge clk);
    ev_open = 1'b1;
    ev_tag = tag;
    survivors_final[bank] = 1'b0;
    deliver_results();
    for (int s = 0; s < SLOTS; s++) begin
      gen[bank][s]  = old_gen[s];
      live[bank][s] = 1'($urandom);
    end
    @(negedge clk);
    ev_open = 1'b0;
    deliver_results();

    // Results of candidates that are dropped later
    phase_cycles = $urandom_range(2, 20);
    for (int s = 0; s < SLOTS; s++) begin
      if (reused[s] && $urandom_range(0, 1) == 1) begin
        tt_pending_t item;
        item.ready = cycle + $urandom_range(0, phase_cycles);
        item.res.cslot = CSLOT_W'(s);
        item.res.gen = old_gen[s];
        item.res.be_bank = bank;
        item.res.hits = 4'($urandom_range(1, 8));
        item.res.ceded = scenario == ScenarioCeded && $urandom_range(0, 1) == 1;
        item.res.record = random_record(16'd2000);
        pending.push_back(item);
      end
    end
    add_noise(!bank, $urandom_range(0, 10));
    idle_cycles(phase_cycles);
    while (pending.size() != 0) idle_cycles(1);

    // Final generations and live set, then the surviving results in any order
    @(negedge clk);
    for (int s = 0; s < SLOTS; s++) begin
      gen[bank][s]  = new_gen[s];
      live[bank][s] = survivor[s];
    end
    deliver_results();
    for (int s = 0; s < SLOTS; s++) begin
      if (survivor[s] || $urandom_range(0, 7) == 0) begin
        tt_pending_t item;
        item.ready = cycle + $urandom_range(0, 40);
        item.res.cslot = CSLOT_W'(s);
        item.res.gen = new_gen[s];
        item.res.be_bank = bank;
        item.res.hits = 4'(hits[s]);
        item.res.ceded = ceded_slot[s];
        item.res.record = records[s];
        pending.push_back(item);
      end
      if (reused[s] && $urandom_range(0, 3) == 0) begin
        tt_pending_t item;
        item.ready = cycle + $urandom_range(0, 40);
        item.res.cslot = CSLOT_W'(s);
        item.res.gen = old_gen[s];
        item.res.be_bank = bank;
        item.res.hits = 4'($urandom_range(1, 8));
        item.res.ceded = scenario == ScenarioCeded && !ceded_slot[s];
        item.res.record = random_record(16'd2000);
        pending.push_back(item);
      end
    end
    add_noise(!bank, $urandom_range(0, 20));

    request = random_request(index, tag, cfg);
    final_delay = $urandom_range(0, 45);
    request_delay = $urandom_range(0, 45);
    for (int t = 0; t <= 46; t++) begin
      if (t == final_delay) begin
        survivors_final[bank] = 1'b1;
        final_cycle[bank] = cycle;
      end
      if (t == request_delay) begin
        request.last_time = now -
            (scenario == ScenarioLate ? 16'($urandom_range(0, 8)) : 16'($urandom_range(0, 30)));
        if ($urandom_range(0, 30) == 0) request.last_time = now - 16'd40000;
        expected_words.push_back(model_word(request, cfg, kept, records, hits));
        expected_fmts.push_back(model_fmt(request, expected_words[$], count_survivors(kept)));
        expected_last_time.push_back(request.last_time);
        expected_cfg_bank.push_back(cfg_bank);
        expected_qidx.push_back(request.qidx);
        ceded_total = count_survivors(survivor) - count_survivors(kept);
        expected_ceded.push_back(request.processed ? ceded_total : 0);
        if (ceded_total != 0 && ceded_total == count_survivors(survivor)) seen_all_ceded++;
        words_before = words_seen;
        present_request(request);
      end
      if (t < 46) idle_cycles(1);
    end
    wait_decision(words_before);

    // Record read port on both banks
    for (int s = 0; s < SLOTS; s++) begin
      model_live[bank][s]   = survivor[s];
      model_record[bank][s] = records[s];
      model_ceded[bank][s]  = ceded_slot[s];
    end
    while (pending.size() != 0) idle_cycles(1);
    check_records(bank);
    check_records(!bank);
  endtask

  function automatic int count_survivors(bit survivor[]);
    int total;
    total = 0;
    foreach (survivor[s]) if (survivor[s]) total++;
    return total;
  endfunction

  // HOLDING REGISTER STEPS
  // Each step waits until the decision is idle and every earlier word and formatter request has
  // left, so its cycles count from a known state. The bank select then holds the bank of the
  // last request, which selected_bank follows.
  int unsigned directed_words = 0;
  int unsigned directed_index = 0;

  task automatic expect_request(tt_dec_req_t request, tt_evcfg_t cfg, logic cfg_bank, bit kept[],
                                tt_record_t records[], int hits[]);
    expected_words.push_back(model_word(request, cfg, kept, records, hits));
    expected_fmts.push_back(model_fmt(request, expected_words[$], count_survivors(kept)));
    expected_last_time.push_back(request.last_time);
    expected_cfg_bank.push_back(cfg_bank);
    expected_qidx.push_back(request.qidx);
    expected_ceded.push_back(0);
    directed_words++;
  endtask

  task automatic prepare_not_processed(output tt_dec_req_t request);
    tt_tag_t tag;
    logic cfg_bank;
    bit no_survivor[];
    tt_record_t no_record[];
    int no_hits[];
    cfg_bank = 1'($urandom);
    tag = tt_tag_t'($urandom);
    tag.processed = 1'b0;
    tag.cfg_bank = cfg_bank;
    @(negedge clk);
    ev_open = 1'b1;
    ev_tag  = tag;
    deliver_results();
    @(negedge clk);
    ev_open = 1'b0;
    deliver_results();
    request = random_request(directed_index++, tag, evcfg[cfg_bank]);
    request.last_time = now - 16'($urandom_range(0, 10));
    expect_request(request, evcfg[cfg_bank], cfg_bank, no_survivor, no_record, no_hits);
  endtask

  // Opens a processed event on the bank and delivers the results of its survivors. The survivor
  // set is made final at once or left for the step to raise.
  task automatic prepare_processed(logic bank, logic cfg_bank, bit final_now,
                                   output tt_dec_req_t request);
    tt_tag_t tag;
    tt_evcfg_t cfg;
    bit kept[];
    tt_record_t records[];
    int hits[];
    cfg = random_config();
    evcfg[cfg_bank] = cfg;
    tag = tt_tag_t'($urandom);
    tag.processed = 1'b1;
    tag.be_bank = bank;
    tag.cfg_bank = cfg_bank;
    kept = new[SLOTS];
    records = new[SLOTS];
    hits = new[SLOTS];
    @(negedge clk);
    ev_open = 1'b1;
    ev_tag = tag;
    survivors_final[bank] = 1'b0;
    deliver_results();
    for (int s = 0; s < SLOTS; s++) begin
      kept[s] = $urandom_range(0, 15) == 0;
      records[s] = random_record(cfg.cond[$urandom_range(0, NUM_CONDITIONS-1)].qpt_limit);
      hits[s] = $urandom_range(1, 8);
      gen[bank][s] = GEN_W'($urandom);
      live[bank][s] = kept[s];
      if (kept[s]) begin
        tt_pending_t item;
        item.ready = cycle;
        item.res = '0;
        item.res.cslot = CSLOT_W'(s);
        item.res.gen = gen[bank][s];
        item.res.be_bank = bank;
        item.res.hits = 4'(hits[s]);
        item.res.record = records[s];
        pending.push_back(item);
      end
    end
    @(negedge clk);
    ev_open = 1'b0;
    deliver_results();
    while (pending.size() != 0) idle_cycles(1);
    idle_cycles(2);
    if (final_now) begin
      survivors_final[bank] = 1'b1;
      final_cycle[bank] = cycle;
    end
    request = random_request(directed_index++, tag, cfg);
    request.last_time = now - 16'($urandom_range(0, 10));
    expect_request(request, cfg, cfg_bank, kept, records, hits);
  endtask

  task automatic offer(tt_dec_req_t request, output int unsigned offered);
    @(negedge clk);
    deliver_results();
    present_request(request);
    offered = cycle;
  endtask

  // The sequencer offers its next request in the cycle after the transfer of the previous one
  task automatic offer_next(tt_dec_req_t request, output int unsigned offered);
    do begin
      @(negedge clk);
      deliver_results();
    end while (dec_req_valid);
    present_request(request);
    offered = cycle;
  endtask

  // Runs beside the offers, so it leaves the results to them
  task automatic raise_final(logic bank, int unsigned delay, output int unsigned raised);
    repeat (delay) begin
      @(negedge clk);
      retire_request();
    end
    survivors_final[bank] = 1'b1;
    final_cycle[bank] = cycle;
    raised = cycle;
  endtask

  task automatic wait_words(int unsigned total);
    int unsigned waited;
    waited = 0;
    while (words_seen < total || fmts_seen < total) begin
      @(negedge clk);
      deliver_results();
      waited++;
      if (waited > MaxWaitCycles) $fatal(1, "word %0d never came", total - 1);
    end
    idle_cycles(2);
  endtask

  function automatic int unsigned latest(int unsigned first, int unsigned second);
    return first > second ? first : second;
  endfunction

  task automatic check_cycle(string what, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      $error("%s in cycle %0d, expected %0d", what, seen, expected);
      errors++;
    end
  endtask

  task automatic check_ready(string what, int unsigned first, int unsigned last, bit expected);
    for (int unsigned c = first; c <= last; c++) begin
      if (ready_trace[c] !== expected) begin
        $error("%s: dec_req_ready %0b in cycle %0d", what, ready_trace[c], c);
        errors++;
        break;
      end
    end
  endtask

  task automatic run_hold_steps();
    tt_dec_req_t first_request;
    tt_dec_req_t second_request;
    int unsigned first_offer;
    int unsigned second_offer;
    int unsigned raised;
    int unsigned accepted;
    int unsigned second_accepted;
    int unsigned word;
    logic bank;

    // Not processed, idle decision: accepted in its cycle and never held
    prepare_not_processed(first_request);
    idle_cycles(4);
    word = words_seen;
    offer(first_request, first_offer);
    wait_words(word + 1);
    check_cycle("idle not-processed word", word_cycles[word], first_offer + WordLatency);
    check_ready("idle not-processed request", first_offer, word_cycles[word], 1'b1);

    // Processed, counts not ready: held until the survivor set is final
    bank = !selected_bank;
    prepare_processed(bank, 1'b0, 1'b0, first_request);
    word = words_seen;
    offer(first_request, first_offer);
    raise_final(bank, 7, raised);
    wait_words(word + 1);
    accepted = latest(first_offer + SelectLatency, raised + FinalLatency);
    check_cycle("held processed word", word_cycles[word], accepted + WordLatency);
    check_ready("held processed request, transfer", first_offer, first_offer, 1'b1);
    check_ready("held processed request, waiting", first_offer + 1, accepted, 1'b0);
    check_ready("held processed request, after accept", accepted + 1, word_cycles[word], 1'b1);

    // Processed on the selected bank with final counts: accepted in its cycle
    bank = selected_bank;
    prepare_processed(bank, 1'b1, 1'b1, first_request);
    idle_cycles(FinalLatency + 2);
    word = words_seen;
    offer(first_request, first_offer);
    wait_words(word + 1);
    check_cycle("ready processed word", word_cycles[word], first_offer + WordLatency);
    check_ready("ready processed request", first_offer, word_cycles[word], 1'b1);

    // Held processed request with a not-processed one offered right behind it
    bank = !selected_bank;
    prepare_processed(bank, 1'b0, 1'b0, first_request);
    prepare_not_processed(second_request);
    idle_cycles(2);
    word = words_seen;
    offer(first_request, first_offer);
    fork
      offer_next(second_request, second_offer);
      raise_final(bank, 5, raised);
    join
    wait_words(word + 2);
    accepted = latest(first_offer + SelectLatency, raised + FinalLatency);
    second_accepted = latest(accepted + 1, fmt_cycles[word] + 1);
    check_cycle("held processed word ahead of a request", word_cycles[word],
                accepted + WordLatency);
    check_cycle("not-processed word behind a held request", word_cycles[word+1],
                second_accepted + WordLatency);
    check_ready("request behind a held one, waiting", second_offer, accepted, 1'b0);
    check_ready("request behind a held one, transfer", accepted + 1, accepted + 1, 1'b1);

    // Two not-processed requests back to back: the second waits for the formatter
    word = words_seen;
    prepare_not_processed(first_request);
    prepare_not_processed(second_request);
    idle_cycles(2);
    offer(first_request, first_offer);
    offer_next(second_request, second_offer);
    wait_words(word + 2);
    second_accepted = fmt_cycles[word] + 1;
    check_cycle("first of two not-processed words", word_cycles[word], first_offer + WordLatency);
    check_cycle("second of two not-processed words", word_cycles[word+1],
                second_accepted + WordLatency);
    check_ready("second not-processed request, transfer", second_offer, second_offer, 1'b1);
    check_ready("second not-processed request, held", second_offer + 1, second_accepted, 1'b0);

    // Held processed request with a processed one behind it on the other bank, already final
    bank = !selected_bank;
    prepare_processed(bank, 1'b0, 1'b0, first_request);
    prepare_processed(!bank, 1'b1, 1'b1, second_request);
    idle_cycles(FinalLatency + 2);
    word = words_seen;
    offer(first_request, first_offer);
    fork
      offer_next(second_request, second_offer);
      raise_final(bank, 4, raised);
    join
    wait_words(word + 2);
    accepted = latest(first_offer + SelectLatency, raised + FinalLatency);
    second_accepted = latest(fmt_cycles[word] + 1, accepted + 1 + SelectLatency);
    check_cycle("held processed word ahead of a processed one", word_cycles[word],
                accepted + WordLatency);
    check_cycle("processed word behind a held request", word_cycles[word+1],
                second_accepted + WordLatency);
    check_ready("processed request behind a held one, waiting", second_offer, accepted, 1'b0);
    check_ready("processed request behind a held one, transfer", accepted + 1, accepted + 1, 1'b1);
  endtask

  // MAIN
  initial begin
    int unsigned processed_share;
    rst_n = 1'b0;
    ev_open = 1'b0;
    ev_tag = '0;
    dec_req_valid = 1'b0;
    dec_req = '0;
    res_valid = '0;
    res = '0;
    live = '0;
    gen = '0;
    survivors_final = '0;
    rec_rd_bank = 1'b0;
    rec_rd_slot = '0;
    checked_records = 0;
    request_taken = 1'b0;
    late_entries = '0;
    next_bank = 1'b0;
    selected_bank = 1'b0;
    final_cycle = '{default: 0};
    last_result_cycle = '{default: 0};
    model_live = '0;
    model_ceded = '0;
    model_prescale_count = '0;
    #0;
    for (int k = 0; k < NUM_CONDITIONS; k++) begin
      case (scenario)
        ScenarioPrescale: fixed_prescale[k] = 16'($urandom_range(0, 6));
        default: fixed_prescale[k] = $urandom_range(0, 1) == 0 ? 16'd1 : 16'($urandom_range(0, 4));
      endcase
    end
    evcfg[0] = random_config();
    evcfg[1] = random_config();
    processed_share = scenario == ScenarioDense ? 90 : 70;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (scenario == ScenarioHold) run_hold_steps();
    for (int unsigned index = 0; index < event_total; index++) begin
      if ($urandom_range(0, 99) < processed_share) run_processed(index);
      else run_not_processed(index);
    end
    idle_cycles(10);

    if (expected_words.size() != 0 || expected_fmts.size() != 0) begin
      $error("%0d words and %0d formatter requests never came", expected_words.size(),
             expected_fmts.size());
      errors++;
    end
    $display(
        "%0d words, %0d records checked, %0d triggers, %0d late, %0d saturated, %0d prescaled away",
        checked_words, checked_records, seen_trigger, seen_late, seen_saturated, seen_raw_unscaled);
    $display("up to %0d results in one cycle over %0d ports, %0d on the last port", widest_cycle,
             PORTS, seen_last_port);
    $display("%0d results written to idle slots while records were read", concurrent_writes);
    $display("%0d words with xchg_error, %0d of them from the exchange status alone",
             seen_xchg_error, seen_status_error);
    $display("%0d not-processed words with a status and no xchg_error", seen_status_cleared);
    for (int side = 0; side < 2; side++) begin
      string line;
      line = "";
      for (int k = 0; k < 7; k++) line = {line, $sformatf(" +%0d:%0d", k, seen_status_bit[side][k])};
      $display("side %0d single status bits that gave xchg_error:%s", side, line);
    end
    $display("%0d words with ceded tracks, %0d with every survivor ceded, %0d imported references",
             seen_ceded, seen_all_ceded, seen_imported_reference);
    if (scenario == ScenarioCeded && (seen_ceded == 0 || seen_all_ceded == 0
        || seen_imported_reference == 0)) begin
      $error("ceded tracks, fully ceded events or imported references missing");
      errors++;
    end
    if (scenario != ScenarioCeded && seen_ceded != 0) begin
      $error("ceded tracks without ceded results");
      errors++;
    end
    if (seen_xchg_error == 0 || seen_xchg_error == checked_words) begin
      $error("xchg_error took only one value over the run");
      errors++;
    end
    if (seen_status_error == 0) begin
      $error("no word had xchg_error from the exchange status alone");
      errors++;
    end
    errors += check_errors + ceded_errors;
    if (errors != 0 || checked_words != event_total + directed_words) begin
      $fatal(1, "decision test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
