// Exchange collector of both sides against the reference model, with directed and random events.
module tb_xchg_out_env
  import tt_pkg::*;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT
) (
    input logic enable_i
);

  typedef tt_xchg_model_pkg::tt_xchg_beat_t lane_beat_t;

  localparam tt_build_t Build = BUILD;
  localparam int Layers = Build.layers;
  localparam int Links = 2 * Layers;
  localparam int Limit = edge_segs(Layers);
  localparam int EdgeLo = -3000;
  localparam int EdgeHi = 3000;
  localparam int Spacing = 260;
  localparam int EdgeDelay = 3;  // edge words and link closes after the port
  // Random events at four layers need more words per link to pass EDGE_SEGS (12) on a lane
  localparam int RandomWords = Limit + 1 > 8 ? Limit + 1 : 8;

  logic clk;
  logic rst_n;

  initial begin
    clk = 0;
    wait (enable_i);
    forever #1.3 clk = ~clk;
  end

  // STIMULUS
  typedef struct {
    int unsigned evnum;
    longint pretrigger;
    bit processed;
    bit [1:0] enable;  // output of each side
    bit bank;  // configuration bank
    int deadline;
    logic [Links-1:0] link_enable;
    longint marker_at[Links];  // close cycle of each link at its port
    bit timer[Links];  // the link closes by its timer, marker_at is the expiry cycle
    tt_xchg_port_t words[$];
  } plan_event_t;

  plan_event_t plan[$];
  longint resets[$];
  longint last_cycle = 0;
  longint reset_end = -100;
  int cfg_id = 0;
  bit backlog = 0;

  string test_name = "clean";
  string seed_name = "oak";
  int unsigned seed = 0;
  int errors = 0;
  int covered[string];
  string required[string][$] = '{
      "clean": '{"done_clean"},
      "full_bands": '{"truncated", "tie_at_last_place"},
      "deadline": '{
          "closed_at_deadline",
          "word_before_deadline",
          "cut_deadline",
          "cut_deadline_past_limit",
          "last_marker_in_deadline_cycle"
      },
      "not_processed": '{"not_processed_marker"},
      "disabled": '{"disabled_marker"},
      "backlog": '{"not_processed_marker", "done_clean"},
      "reset_mid_traffic": '{"reset_mid_traffic"},
      "cfg_id": '{"done_clean"},
      "timer_deadline": '{"timer_in_deadline_cycle", "timer_before_deadline", "disabled_marker"},
      "random": '{"done_clean", "truncated"}
  };

  // DUT
  logic ev_open;
  logic [EVNUM_W-1:0] ev_evnum;
  logic ev_processed;
  logic [1:0] ev_enable;
  logic [CFGID_W-1:0] ev_cfg_id;
  logic [Links-1:0] ev_link_enable;
  logic ev_bank;
  logic [1:0][1:0] bank_enable;  // side and bank
  logic [1:0][CFGID_W-1:0] bank_cfg_id;
  logic [1:0][Links-1:0] bank_link_enable;
  logic [Links-1:0] edge_valid;
  logic [Links-1:0][31:0] edge_word;
  logic [1:0][Links-1:0] edge_band;
  logic [Links-1:0] edge_late;
  logic [Links-1:0] edge_deadline;
  logic [Links-1:0] close_valid;
  logic [Links-1:0] close_ontime;

  logic [1:0][Links-1:0] withhold;
  logic [1:0][Links-1:0] fwd_valid;
  logic [1:0][Links-1:0][3:0] fwd_number;
  logic [1:0][Layers-1:0] xout_valid;
  logic [1:0][Layers-1:0][31:0] xout_data;
  logic [1:0][Layers-1:0] xout_half;
  logic [1:0][Layers-1:0] xout_parity;
  logic [1:0] done;
  logic [1:0][1:0] done_status;
  logic [1:0][$clog2(Links+1)-1:0] count_sent;
  logic [1:0][$clog2(Links+1)-1:0] count_truncated;
  logic [1:0][$clog2(Links+1)-1:0] count_late;

  // The other bank holds the complement of the event's settings
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_enable[0][b]   = 1'(b) == ev_bank ? ev_enable[0] : !ev_enable[0];
    assign bank_enable[1][b]   = 1'(b) == ev_bank ? ev_enable[1] : !ev_enable[1];
    assign bank_cfg_id[b]      = 1'(b) == ev_bank ? ev_cfg_id : ~ev_cfg_id;
    assign bank_link_enable[b] = 1'(b) == ev_bank ? ev_link_enable : ~ev_link_enable;
  end

  for (genvar s = 0; s < 2; s++) begin : g_side
    tt_xchg_out #(
        .BUILD(Build),
        .SIDE (1'(s))
    ) u_dut (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .ev_open_i        (ev_open),
        .ev_evnum_i       (ev_evnum),
        .ev_processed_i   (ev_processed),
        .ev_cfg_bank_i    (ev_bank),
        .ev_enable_i      (bank_enable[s]),
        .ev_cfg_id_i      (bank_cfg_id),
        .ev_link_enable_i (bank_link_enable),
        .edge_valid_i     (edge_valid),
        .edge_word_i      (edge_word),
        .edge_band_i      (edge_band[s]),
        .edge_late_i      (edge_late),
        .edge_deadline_i  (edge_deadline),
        .close_valid_i    (close_valid),
        .close_ontime_i   (close_ontime),
        .withhold_o       (withhold[s]),
        .fwd_valid_o      (fwd_valid[s]),
        .fwd_number_o     (fwd_number[s]),
        .xout_valid_o     (xout_valid[s]),
        .xout_data_o      (xout_data[s]),
        .xout_half_o      (xout_half[s]),
        .xout_parity_o    (xout_parity[s]),
        .xout_done_o      (done[s]),
        .xout_status_o    (done_status[s]),
        .count_sent_o     (count_sent[s]),
        .count_truncated_o(count_truncated[s]),
        .count_late_o     (count_late[s])
    );
  end

  // EXPECTED
  typedef struct {
    lane_beat_t  beat;
    int unsigned evnum;
  } expected_beat_t;

  typedef struct {
    int unsigned evnum;
    logic [1:0]  status;
  } expected_done_t;

  expected_beat_t lanes_due[2][Layers][$];
  expected_done_t done_due[2][$];
  int word_fate[2][string];  // -1 withheld, 0 to 15 forwarding number, else no answer
  longint model_counters[2][3];
  longint dut_counters[2][3];

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("%%Error: %s", what);
  endfunction

  function automatic void cover_point(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function automatic string word_key(int link, longint cycle);
    return $sformatf("%0d %0d", link, cycle);
  endfunction

  // PLAN
  function automatic logic [31:0] segment(int band);
    int y;
    case (band)
      0: y = EdgeLo - $urandom_range(1000);
      1: y = EdgeHi + $urandom_range(1000);
      default: y = $urandom_range(5000) - 2500;
    endcase
    return make_segment($urandom_range(255), $urandom_range(15), $urandom_range(60) - 30, y);
  endfunction

  function automatic void add_word(ref plan_event_t item, input int link, longint cycle, int band);
    tt_xchg_port_t word;
    word.link   = link;
    word.cycle  = cycle;
    word.data   = segment(band);
    word.parity = ~^word.data;
    item.words.push_back(word);
  endfunction

  function automatic plan_event_t new_event(longint pretrigger, bit processed = 1,
                                            bit [1:0] enable = 2'b11, int deadline = 120);
    plan_event_t item;
    item.evnum = plan.size() == 0 ? 24'hABCFF0 + seed % 9 : plan[$].evnum + 1;
    item.evnum &= 32'hFF_FFFF;
    item.pretrigger = pretrigger;
    item.processed = processed;
    item.enable = enable;
    item.deadline = deadline;
    item.link_enable = '1;
    item.bank = ^item.evnum[2:0];
    // Links close an event without words early, so closes stay in event order
    foreach (item.marker_at[n]) item.marker_at[n] = pretrigger + 2;
    foreach (item.timer[n]) item.timer[n] = 0;
    return item;
  endfunction

  // A few words on every link, some in each band, port cycles per link increasing
  function automatic void fill(ref plan_event_t item, input int per_link, int band_share);
    for (int link = 0; link < Links; link++) begin
      longint cycle = item.pretrigger + 3 + $urandom_range(3);
      for (int n = 0; n < per_link; n++) begin
        int pick = $urandom_range(99);
        add_word(item, link, cycle, pick < band_share ? 0 : pick < 2 * band_share ? 1 : 2);
        cycle += 1 + $urandom_range(2);
      end
      item.marker_at[link] = cycle + 1;
    end
  endfunction

  function automatic void build_plan();
    longint p = 100;
    plan_event_t item;
    case (test_name)
      "clean", "cfg_id": begin
        if (test_name == "cfg_id") cfg_id = 'h5A;
        for (int n = 0; n < 4; n++) begin
          item = new_event(p);
          fill(item, 4, 15);
          plan.push_back(item);
          p += Spacing;
        end
      end
      "full_bands": begin
        for (int n = 0; n < 3; n++) begin
          item = new_event(p);
          // Both links of every layer send band words in the same cycles
          for (int link = 0; link < Links; link++) begin
            // With an even limit one single word first, so a pair meets the last forward place
            if (link % 2 == 0 && Limit % 2 == 0) add_word(item, link, p + 3, n % 2);
            for (int k = 0; k < Limit + 2; k++) add_word(item, link, p + 4 + 2 * k, n % 2);
            item.marker_at[link] = p + 4 + 2 * (Limit + 2);
          end
          plan.push_back(item);
          p += Spacing;
        end
      end
      "deadline": begin
        // Link 3 stays open past the deadline with words before, in and after the deadline cycle
        item = new_event(p, 1, 2'b11, 60);
        fill(item, 2, 20);
        for (int k = 0; k < Limit + 1; k++) add_word(item, 2, p + 30 + k, 1);
        add_word(item, 3, p + 59, 1);
        add_word(item, 3, p + 60, 1);
        add_word(item, 3, p + 61, 0);
        add_word(item, 5, p + 59, 1);
        item.marker_at[3] = p + 90;
        plan.push_back(item);
        p += Spacing;
        // Open past the deadline with no word after it
        item = new_event(p, 1, 2'b11, 60);
        fill(item, 2, 20);
        item.marker_at[7] = p + 100;
        plan.push_back(item);
        p += Spacing;
        // The last link marker in the deadline cycle
        item = new_event(p, 1, 2'b11, 60);
        fill(item, 2, 20);
        item.marker_at[5] = p + 60;
        plan.push_back(item);
        p += Spacing;
      end
      "timer_deadline": begin
        // The timer of the last link expires in the deadline cycle
        item = new_event(p, 1, 2'b11, 30);
        fill(item, 2, 20);
        item.marker_at[Links-1] = p + 30;
        item.timer[Links-1] = 1;
        plan.push_back(item);
        p += Spacing;
        // One cycle before and one after it
        item = new_event(p, 1, 2'b11, 30);
        fill(item, 2, 20);
        item.marker_at[0] = p + 29;
        item.timer[0] = 1;
        plan.push_back(item);
        p += Spacing;
        item = new_event(p, 1, 2'b11, 30);
        fill(item, 2, 20);
        item.marker_at[0] = p + 31;
        item.timer[0] = 1;
        plan.push_back(item);
        p += Spacing;
        // A timer and a marker of two links in the deadline cycle
        item = new_event(p, 1, 2'b11, 30);
        fill(item, 2, 20);
        item.marker_at[1] = p + 30;
        item.marker_at[Links-2] = p + 30;
        item.timer[Links-2] = 1;
        plan.push_back(item);
        p += Spacing;
        // Words past EDGE_SEGS on the upper side, and one output disabled
        for (int n = 0; n < 2; n++) begin
          item = new_event(p, 1, n == 0 ? 2'b11 : 2'b01, 30);
          fill(item, 2, 20);
          for (int k = 0; k < Limit + 1; k++) add_word(item, 2, p + 14 + k, 1);
          item.marker_at[2] = p + 15 + Limit + 1;
          item.marker_at[Links-1] = p + 30;
          item.timer[Links-1] = 1;
          plan.push_back(item);
          p += Spacing;
        end
      end
      "not_processed", "disabled": begin
        for (int n = 0; n < 6; n++) begin
          bit processed = test_name == "disabled" || n % 2 == 1;
          bit [1:0] enable = test_name == "disabled" ? 2'(n % 4) : 2'b11;
          item = new_event(p, processed, enable);
          if (processed) fill(item, 3, 20);
          plan.push_back(item);
          p += processed ? Spacing : 3;
        end
      end
      "backlog": begin
        // Processed event k, then 30 not-processed pretriggers, then processed k+31
        backlog = 1;
        item = new_event(p);
        fill(item, 3, 25);
        plan.push_back(item);
        p += 20;
        for (int n = 0; n < 30; n++) begin
          item = new_event(p, 0);
          plan.push_back(item);
          p += 1;
        end
        item = new_event(p);
        fill(item, 3, 25);
        plan.push_back(item);
        p += Spacing;
      end
      "reset_mid_traffic": begin
        item = new_event(p);
        fill(item, 4, 20);
        plan.push_back(item);
        resets.push_back(p + 12);
        // Pretrigger in the last reset cycle, so ev_open and the first edge word come right after
        p += 15;
        item = new_event(p);
        fill(item, 3, 20);
        plan.push_back(item);
        p += Spacing;
        item = new_event(p);
        fill(item, 3, 20);
        plan.push_back(item);
      end
      "random": begin
        for (int n = 0; n < 20; n++) begin
          bit processed = $urandom_range(4) != 0;
          item = new_event(
              p,
              processed,
              2'($urandom_range(
                  3
              ) == 0 ? $urandom_range(
                  3
              ) : 3),
              60 + $urandom_range(
                  80)
          );
          if ($urandom_range(5) == 0) item.link_enable[$urandom_range(Links-1)] = 0;
          if (processed) fill(item, 2 + $urandom_range(RandomWords), 10 + $urandom_range(25));
          if (processed && $urandom_range(3) == 0)
            item.marker_at[$urandom_range(Links-1)] = p + item.deadline + $urandom_range(20) - 5;
          plan.push_back(item);
          p += processed ? Spacing : 2 + $urandom_range(6);
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    foreach (plan[n]) begin
      foreach (plan[n].marker_at[link])
      if (plan[n].marker_at[link] + 200 > last_cycle) last_cycle = plan[n].marker_at[link] + 200;
      if (plan[n].pretrigger + plan[n].deadline + 300 > last_cycle)
        last_cycle = plan[n].pretrigger + plan[n].deadline + 300;
    end
  endfunction

  // Cycle in which the last enabled link closed, a timer counting one cycle after its expiry
  function automatic longint closing_cycle(plan_event_t item);
    longint closed = 0;
    foreach (item.marker_at[link])
    if (item.link_enable[link] && item.marker_at[link] + item.timer[link] > closed)
      closed = item.marker_at[link] + item.timer[link];
    return closed;
  endfunction

  // Expected output of every event, from the model
  function automatic void expect_event(int n, tt_xchg_config cfg);
    plan_event_t item = plan[n];
    tt_xchg_port_t port[$] = item.words;
    longint closed = closing_cycle(item);
    cfg.write(ADDR_XCHG_DEADLINE, item.deadline);
    cfg.write(ADDR_LINK_ENABLE, 32'(item.link_enable));
    cfg.write(ADDR_XCHG_ENABLE, 32'(item.enable) << 2);
    if (closed == item.pretrigger + item.deadline) begin
      if (item.timer[0]) cover_point("timer_before_deadline");
      else cover_point("last_marker_in_deadline_cycle");
    end
    if (closed == item.pretrigger + item.deadline + 1 && item.timer[Links-1])
      cover_point("timer_in_deadline_cycle");
    foreach (item.words[w]) begin
      if (item.words[w].cycle == item.pretrigger + item.deadline - 1)
        cover_point("word_before_deadline");
    end
    for (int s = 0; s < 2; s++) begin
      tt_xchg_output out = send(
          cfg, Build.segs_per_link, s, item.evnum, item.processed, item.pretrigger, closed, port
      );
      expected_done_t finished;
      for (int layer = 0; layer < Layers; layer++)
      foreach (out.lanes[layer][b]) begin
        expected_beat_t beat;
        beat.beat  = out.lanes[layer][b];
        beat.evnum = item.evnum;
        if (beat.beat.link >= 0) begin
          foreach (item.words[w])
          if (item.words[w].link == beat.beat.link && word_index(item, w) == beat.beat.index)
            word_fate[s][word_key(beat.beat.link, item.words[w].cycle)] = b - 1;
        end else if (b > 0) begin
          if (beat.beat.data[30]) cover_point("not_processed_marker");
          if (beat.beat.data[29]) cover_point("disabled_marker");
        end
        lanes_due[s][layer].push_back(beat);
      end
      foreach (out.cut[c])
      foreach (item.words[w])
      if (item.words[w].link == out.cut[c].link && word_index(item, w) == out.cut[c].index) begin
        word_fate[s][word_key(out.cut[c].link, item.words[w].cycle)] = -1;
        if (out.cut[c].deadline) begin
          cover_point("cut_deadline");
          if (out.sent > 0) cover_point("cut_deadline_past_limit");
        end else cover_point("truncated");
      end
      finished.evnum = item.evnum;
      finished.status[0] = out.left_truncated > 0;
      finished.status[1] = out.closed_at_deadline;
      if (out.closed_at_deadline) cover_point("closed_at_deadline");
      if (finished.status == 0 && item.processed) cover_point("done_clean");
      done_due[s].push_back(finished);
      model_counters[s][0] += out.sent;
      model_counters[s][1] += out.left_truncated;
      model_counters[s][2] += out.left_deadline;
    end
  endfunction

  // Index of a word among the words of its link
  function automatic int word_index(plan_event_t item, int w);
    int index = 0;
    for (int k = 0; k < w; k++) if (item.words[k].link == item.words[w].link) index++;
    return index;
  endfunction

  // RUN
  function automatic void drive(longint cycle);
    ev_open = 0;
    ev_evnum = '0;
    ev_processed = 0;
    ev_enable = '0;
    ev_cfg_id = '0;
    ev_link_enable = '0;
    ev_bank = 0;
    edge_valid = '0;
    edge_word = '0;
    edge_band = '0;
    edge_late = '0;
    edge_deadline = '0;
    close_valid = '0;
    close_ontime = '0;
    foreach (plan[n]) begin
      // The link inputs forget the events opened before a reset
      if (plan[n].pretrigger < reset_end) continue;
      if (plan[n].pretrigger + 1 == cycle) begin
        ev_open = 1;
        ev_evnum = EVNUM_W'(plan[n].evnum);
        ev_processed = plan[n].processed;
        ev_enable = plan[n].enable;
        ev_cfg_id = CFGID_W'(cfg_id);
        ev_link_enable = plan[n].link_enable;
        ev_bank = plan[n].bank;
      end
      // Every link closes every event, a disabled one in the cycle after the pretrigger
      foreach (plan[n].marker_at[link]) begin
        longint closing = plan[n].pretrigger + 1;
        if (plan[n].link_enable[link]) closing = plan[n].marker_at[link];
        if (closing + EdgeDelay == cycle) begin
          close_valid[link]  = 1;
          close_ontime[link] =
              closing + plan[n].timer[link] <= plan[n].pretrigger + plan[n].deadline;
        end
      end
      if (!plan[n].processed) continue;
      if (plan[n].pretrigger + plan[n].deadline + EdgeDelay == cycle) edge_deadline = '1;
      foreach (plan[n].words[w])
      if (plan[n].words[w].cycle + EdgeDelay == cycle && plan[n].link_enable[plan[n].words[w].link]
          && word_index(
              plan[n], w
          ) < Build.segs_per_link) begin
        int link = plan[n].words[w].link;
        longint y = sext(plan[n].words[w].data[12:0], 13);
        edge_valid[link] = 1;
        edge_word[link] = plan[n].words[w].data;
        edge_band[0][link] = y < 0 && y <= EdgeLo;
        edge_band[1][link] = y >= 0 && y >= EdgeHi;
        edge_late[link] = plan[n].words[w].cycle >= plan[n].pretrigger + plan[n].deadline;
      end
    end
  endfunction

  // Answers to the edge words of the previous cycle
  logic [Links-1:0] last_edge_valid;
  longint last_edge_cycle[Links];

  function automatic void check_outputs(longint cycle);
    for (int s = 0; s < 2; s++) begin
      for (int link = 0; link < Links; link++) begin
        int fate = 16;
        if (last_edge_valid[link]) begin
          string key = word_key(link, last_edge_cycle[link]);
          if (word_fate[s].exists(key)) fate = word_fate[s][key];
        end
        if (withhold[s][link] !== (fate == -1) ||
            fwd_valid[s][link] !== (fate >= 0 && fate < 16) ||
            (fate >= 0 && fate < 16 && int'(fwd_number[s][link]) != fate))
          fail($sformatf(
               {
                 "seed %s cycle %0d side %0d link %0d: withhold %0b forward %0b number %0d,",
                 " expected %s"
               },
               seed_name,
               cycle,
               s,
               link,
               withhold[s][link],
               fwd_valid[s][link],
               fwd_number[s][link],
               fate == -1 ? "withhold" : fate < 16 ? $sformatf(
                   "number %0d", fate
               ) : "neither"
               ));
      end
      for (int layer = 0; layer < Layers; layer++)
      if (xout_valid[s][layer]) begin
        expected_beat_t want;
        longint bound;
        if (lanes_due[s][layer].size() == 0) begin
          fail($sformatf(
               "seed %s cycle %0d side %0d lane %0d: beat %08h, the model has none",
               seed_name,
               cycle,
               s,
               layer,
               xout_data[s][layer]
               ));
          continue;
        end
        want  = lanes_due[s][layer].pop_front();
        bound = want.beat.latest;
        if (backlog) bound += 2 * tt_queue_depth(Build) + Limit;
        if (xout_data[s][layer] !== want.beat.data || xout_half[s][layer] !== want.beat.half ||
            xout_parity[s][layer] !== want.beat.parity)
          fail($sformatf(
               {
                 "seed %s cycle %0d side %0d lane %0d event %0d: beat %08h half %0b parity %0b,",
                 " expected %08h %0b %0b"
               },
               seed_name,
               cycle,
               s,
               layer,
               want.evnum,
               xout_data[s][layer],
               xout_half[s][layer],
               xout_parity[s][layer],
               want.beat.data,
               want.beat.half,
               want.beat.parity
               ));
        else if (cycle > bound)
          fail($sformatf(
               "seed %s side %0d lane %0d event %0d: beat %08h in cycle %0d, bound %0d",
               seed_name,
               s,
               layer,
               want.evnum,
               want.beat.data,
               cycle,
               bound
               ));
      end
      if (done[s]) begin
        expected_done_t want;
        if (done_due[s].size() == 0)
          fail($sformatf(
               "seed %s cycle %0d side %0d: xout_done, the model has none", seed_name, cycle, s));
        else begin
          want = done_due[s].pop_front();
          if (done_status[s] !== want.status)
            fail($sformatf(
                 "seed %s cycle %0d side %0d event %0d: output status %02b, expected %02b",
                 seed_name,
                 cycle,
                 s,
                 want.evnum,
                 done_status[s],
                 want.status
                 ));
        end
      end
      dut_counters[s][0] += count_sent[s];
      dut_counters[s][1] += count_truncated[s];
      dut_counters[s][2] += count_late[s];
    end
  endfunction

  // The same-cycle pair at the last forward place
  function automatic void cover_ties();
    foreach (plan[n])
    foreach (plan[n].words[w])
    foreach (plan[n].words[v])
    if (plan[n].words[w].link % 2 == 0 && plan[n].words[v].link == plan[n].words[w].link + 1 &&
        plan[n].words[w].cycle == plan[n].words[v].cycle) begin
      string a = word_key(plan[n].words[w].link, plan[n].words[w].cycle);
      string b = word_key(plan[n].words[v].link, plan[n].words[v].cycle);
      for (int s = 0; s < 2; s++)
      if (word_fate[s].exists(
              a
          ) && word_fate[s][a] == Limit - 1 && word_fate[s].exists(
              b
          ) && word_fate[s][b] == -1)
        cover_point("tie_at_last_place");
    end
  endfunction

  initial begin
    tt_xchg_config cfg;
    longint cycle;
    int reset_left;
    reset_left = 0;
    rst_n = 0;
    wait (enable_i);
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%s", seed_name));
    foreach (seed_name[n]) seed = seed * 31 + seed_name[n];
    void'($urandom(seed));
    build_plan();
    cfg = new(Layers);
    cfg.write(ADDR_CFG_ID, cfg_id);
    for (int layer = 0; layer < Layers; layer++)
    cfg.write(ADDR_EDGE + 4 * layer, (32'(EdgeHi) & 32'h3FFF) << 16 | (32'(EdgeLo) & 32'h3FFF));
    foreach (plan[n]) expect_event(n, cfg);
    cover_ties();
    foreach (model_counters[s, k]) dut_counters[s][k] = 0;
    last_edge_valid = '0;
    drive(-1);

    repeat (3) @(negedge clk);
    rst_n = 1;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      // Outputs present in this cycle, from the edge that ended the last one
      if (cycle > 0) check_outputs(cycle);
      foreach (resets[n])
      if (resets[n] == cycle) begin
        reset_left = 4;
        cover_point("reset_mid_traffic");
      end
      rst_n = reset_left == 0;
      if (reset_left > 0) begin
        reset_left--;
        // Events opened before the reset are forgotten on both sides
        if (reset_left == 0) reset_end = cycle;
        if (reset_left == 0)
          for (int s = 0; s < 2; s++) begin
            foreach (plan[n])
            if (plan[n].pretrigger < cycle) begin
              for (int layer = 0; layer < Layers; layer++)
              while (lanes_due[s][layer].size() > 0 &&
                     lanes_due[s][layer][0].evnum == plan[n].evnum)
              void'(lanes_due[s][layer].pop_front());
              while (done_due[s].size() > 0 && done_due[s][0].evnum == plan[n].evnum)
              void'(done_due[s].pop_front());
            end
            foreach (model_counters[s][k]) begin
              model_counters[s][k] = 0;
              dut_counters[s][k]   = 0;
            end
            foreach (plan[n]) if (plan[n].pretrigger >= cycle) expect_counters(s, n, cfg);
          end
      end
      drive(rst_n ? cycle : -10);
      for (int link = 0; link < Links; link++) begin
        last_edge_valid[link] = edge_valid[link];
        last_edge_cycle[link] = cycle - EdgeDelay;
      end
    end
    @(negedge clk);
    check_outputs(cycle);

    for (int s = 0; s < 2; s++) begin
      for (int layer = 0; layer < Layers; layer++)
      if (lanes_due[s][layer].size() != 0)
        fail($sformatf(
             {
               "seed %s side %0d lane %0d: %0d beats of the model never came,",
               " first %08h of event %0d"
             },
             seed_name,
             s,
             layer,
             lanes_due[s][layer].size(),
             lanes_due[s][layer][0].beat.data,
             lanes_due[s][layer][0].evnum
             ));
      if (done_due[s].size() != 0)
        fail($sformatf(
             "seed %s side %0d: %0d xout_done pulses never came, first for event %0d",
             seed_name,
             s,
             done_due[s].size(),
             done_due[s][0].evnum
             ));
      for (int k = 0; k < 3; k++)
      if (dut_counters[s][k] != model_counters[s][k])
        fail($sformatf(
             "seed %s side %0d: exchange counter %0d is %0d, expected %0d",
             seed_name,
             s,
             XCNT_SENT + k,
             dut_counters[s][k],
             model_counters[s][k]
             ));
    end
    foreach (covered[name]) $display("cover %s %0d", name, covered[name]);
    foreach (required[test_name][n])
    if (!covered.exists(required[test_name][n]))
      fail($sformatf("test %s never reached %s", test_name, required[test_name][n]));
    if (errors == 0) $display("TEST PASSED");
    else $display("%%Error: %0d mismatches", errors);
    $finish;
  end

  // Counter share of one event, for the events after a reset
  function automatic void expect_counters(int s, int n, tt_xchg_config cfg);
    plan_event_t item = plan[n];
    tt_xchg_port_t port[$] = item.words;
    longint closed = closing_cycle(item);
    tt_xchg_output out;
    cfg.write(ADDR_XCHG_DEADLINE, item.deadline);
    cfg.write(ADDR_LINK_ENABLE, 32'(item.link_enable));
    cfg.write(ADDR_XCHG_ENABLE, 32'(item.enable) << 2);
    out = send(cfg, Build.segs_per_link, s, item.evnum, item.processed, item.pretrigger, closed,
               port);
    model_counters[s][0] += out.sent;
    model_counters[s][1] += out.left_truncated;
    model_counters[s][2] += out.left_deadline;
  endfunction

endmodule
