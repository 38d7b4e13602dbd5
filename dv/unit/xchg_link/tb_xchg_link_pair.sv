// Two link inputs of one layer with both exchange collectors, checked against the exchange model.
module tb_xchg_link_pair
  import tt_pkg::*;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
#(
    parameter int LAYERS = 6
) (
    output logic done_o,
    output int   errors_o
);

  typedef tt_xchg_model_pkg::tt_xchg_beat_t lane_beat_t;

  localparam tt_build_t Build = '{
      layers: LAYERS,
      channels: 3,
      segs_per_link: 16,
      events: 4,
      min_layers: 4
  };
  localparam int Links = 2 * LAYERS;
  localparam int Layer = 1;  // layer of the two link inputs
  localparam int FirstLink = 2 * Layer;
  localparam int Segs = Build.segs_per_link;
  localparam int Limit = edge_segs(LAYERS);
  localparam int QueueDepth = tt_queue_depth(Build);
  localparam int EdgeLo = -2000;
  localparam int EdgeHi = 2000;
  localparam int CfgId = 'h3C;
  localparam int Spacing = 120;  // between processed events, past the walk of the previous one

  logic clk;
  logic rst_n;

  initial begin
    clk = 0;
    forever #1.3 clk = ~clk;
  end

  // PLAN
  typedef struct {
    int unsigned evnum;
    longint pretrigger;
    bit processed;
    bit [1:0] output_enable;
    bit [1:0] link_enable;  // the two links of the layer
    int deadline;
    int bank;
    int qidx;
    tt_xchg_port_t port[$];  // words and markers of both links
  } plan_event_t;

  plan_event_t plan[$];
  longint link_free[2] = '{0, 0};  // first cycle after the last planned item of each link
  longint last_cycle = 0;
  bit bursty = 0;
  string test_name = "truncation";
  string seed_name = "oak";
  int errors = 0;
  int covered[string];
  logic signed [CONST_W-1:0] yproj_c;
  logic signed [CONST_W-1:0] alpha_c;

  string required[string][$] = '{
      "truncation": '{"tie_at_last_place", "truncated", "forwarded"},
      "deadline": '{
          "word_before_deadline_forwarded",
          "cut_deadline",
          "closed_at_deadline",
          "last_marker_in_deadline_cycle"
      },
      "disabled": '{"disabled_marker", "tracked_with_output_disabled", "forwarded"},
      "not_processed": '{"not_processed_marker", "forwarded"},
      "random": '{"forwarded", "truncated", "cut_deadline", "not_processed_marker"}
  };

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("%%Error: layers %0d: %s", LAYERS, what);
  endfunction

  function automatic void cover_point(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function automatic int band_y(int band);
    case (band)
      0: return EdgeLo - $urandom_range(2000);
      1: return EdgeHi + $urandom_range(2000);
      default: return $urandom_range(2 * EdgeHi - 2) - EdgeHi + 1;
    endcase
  endfunction

  function automatic plan_event_t new_event(longint pretrigger, bit processed = 1,
                                            bit [1:0] output_enable = 2'b11, int deadline = 200);
    plan_event_t item;
    item.evnum = plan.size() == 0 ? 24'hFFFFFE : (plan[$].evnum + 1) & 32'hFF_FFFF;
    item.pretrigger = pretrigger;
    item.processed = processed;
    item.output_enable = output_enable;
    item.link_enable = 2'b11;
    item.deadline = deadline;
    item.bank = 0;
    item.qidx = plan.size() % QueueDepth;
    return item;
  endfunction

  function automatic void add_word(ref plan_event_t item, input int half, longint cycle, int band,
                                   bit good = 1);
    tt_xchg_port_t word;
    word.link = FirstLink + half;
    word.cycle = cycle;
    word.data = make_segment($urandom_range(255), $urandom_range(15), $urandom_range(60) - 30,
                             band_y(band));
    word.parity = good ? ~^word.data : ^word.data;
    item.port.push_back(word);
    if (cycle >= link_free[half]) link_free[half] = cycle + 1;
  endfunction

  function automatic void add_marker(ref plan_event_t item, input int half, longint cycle);
    tt_xchg_port_t marker;
    int count = 0;
    foreach (item.port[n]) if (item.port[n].link == FirstLink + half) count++;
    marker.link   = FirstLink + half;
    marker.cycle  = cycle;
    marker.data   = make_marker(count);
    marker.parity = ~^marker.data;
    item.port.push_back(marker);
    if (cycle >= link_free[half]) link_free[half] = cycle + 1;
  endfunction

  // Random words on both links from the given cycle on, once the link has ended its last event,
  // and the two markers
  function automatic longint fill(ref plan_event_t item, input longint start, int per_link,
                                  int band_share);
    longint last = start;
    for (int half = 0; half < 2; half++) begin
      longint cycle = (start > link_free[half] ? start : link_free[half]) + $urandom_range(2);
      for (int n = 0; n < per_link; n++) begin
        int pick = $urandom_range(99);
        add_word(item, half, cycle, pick < band_share ? 0 : pick < 2 * band_share ? 1 : 2,
                 $urandom_range(19) != 0);
        cycle += 1 + $urandom_range(2);
      end
      add_marker(item, half, cycle);
      if (cycle > last) last = cycle;
    end
    return last;
  endfunction

  function automatic void build_plan();
    longint p = 20;
    longint last;
    plan_event_t item;
    case (test_name)
      "truncation": begin
        // Upper-band pairs in the same cycles, so that a pair meets the last forward place, and
        // lower-band words past the capacity from one link
        item = new_event(p);
        if (Limit % 2 == 0) add_word(item, 0, p + 3, 1);
        for (int k = 0; k < Limit / 2 + 2; k++) begin
          add_word(item, 0, p + 4 + k, 1);
          add_word(item, 1, p + 4 + k, 1);
        end
        last = p + 4 + Limit / 2 + 2;
        for (int k = 0; k < Limit + 2; k++) add_word(item, 0, last + k, k % 3 == 2 ? 2 : 0);
        add_word(item, 1, last + 1, 2);
        add_marker(item, 0, last + Limit + 3);
        add_marker(item, 1, last + 2);
        plan.push_back(item);
        p += Spacing;
        // The next event starts from empty counters
        item = new_event(p);
        void'(fill(item, p + 2, 4, 30));
        plan.push_back(item);
      end
      "deadline": begin
        // Link 1 open past the deadline with words before, in and after the deadline cycle
        item = new_event(p, 1, 2'b11, 40);
        add_word(item, 1, p + 5, 1);
        add_word(item, 1, p + 6, 0);
        add_marker(item, 1, p + 20);
        add_word(item, 0, p + 38, 1);
        add_word(item, 0, p + 39, 0);
        add_word(item, 0, p + 40, 1);
        add_word(item, 0, p + 41, 0);
        add_word(item, 0, p + 43, 2);
        add_marker(item, 0, p + 60);
        plan.push_back(item);
        p += Spacing;
        // The last marker in the deadline cycle, after a word in the cycle before it
        item = new_event(p, 1, 2'b11, 40);
        add_word(item, 1, p + 8, 0);
        add_marker(item, 1, p + 12);
        add_word(item, 0, p + 39, 1);
        add_marker(item, 0, p + 40);
        plan.push_back(item);
        p += Spacing;
        // Zero deadline: every word is after it
        item = new_event(p, 1, 2'b11, 0);
        void'(fill(item, p + 1, 3, 40));
        plan.push_back(item);
      end
      "disabled": begin
        for (int n = 0; n < 4; n++) begin
          item = new_event(p, 1, 2'(n));
          void'(fill(item, p + 2, 5, 35));
          plan.push_back(item);
          p += Spacing;
        end
        // A link disabled in the event's configuration
        item = new_event(p);
        item.link_enable = 2'b01;
        void'(fill(item, p + 2, 5, 35));
        plan.push_back(item);
      end
      "not_processed": begin
        bursty = 1;
        item   = new_event(p);
        last   = fill(item, p + 2, 4, 35);
        plan.push_back(item);
        p = last + 2;
        for (int n = 0; n < 3; n++) begin
          item = new_event(p, 0);
          last = fill(item, p + 1, 2, 35);
          plan.push_back(item);
          p += 2;
        end
        p = last + Spacing;
        item = new_event(p);
        void'(fill(item, p + 2, 4, 35));
        plan.push_back(item);
      end
      "random": begin
        bursty = 1;
        for (int n = 0; n < 24; n++) begin
          bit processed = $urandom_range(3) != 0;
          bit heavy;
          item = new_event(
              p,
              processed,
              $urandom_range(
                  3
              ) == 0 ? 2'($urandom_range(
                  3
              )) : 2'b11,
              10 + $urandom_range(
                  50)
          );
          if ($urandom_range(7) == 0) item.link_enable = 2'($urandom_range(1, 2));
          // A burst of not-processed events keeps the settings, so that it shares the bank
          if (!processed && n > 0) begin
            item.output_enable = plan[$].output_enable;
            item.link_enable = plan[$].link_enable;
            item.deadline = plan[$].deadline;
          end
          // One event in three fills a band past EDGE_SEGS well before its deadline, and half
          // of the others have band words in the cycle before the deadline and in the deadline
          // cycle.
          heavy = processed && $urandom_range(2) == 0;
          if (heavy) item.deadline = 200;
          if (processed && !heavy && $urandom_range(1) == 0) begin
            add_word(item, 0, p + item.deadline - 1, $urandom_range(1));
            add_word(item, 0, p + item.deadline, $urandom_range(1));
          end
          if (heavy) last = fill(item, p + $urandom_range(4), Limit + 4, 45);
          else
            last = fill(
                item, p + $urandom_range(4), $urandom_range(Limit + 4), 10 + $urandom_range(35)
            );
          plan.push_back(item);
          p = processed ? p + Spacing + $urandom_range(40) : last + 1 + $urandom_range(3);
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    choose_banks();
    foreach (plan[n])
    foreach (plan[n].port[k])
    if (plan[n].port[k].cycle + 200 > last_cycle) last_cycle = plan[n].port[k].cycle + 200;
  endfunction

  // Settings key of an event, the same key sharing a bank
  function automatic string settings(plan_event_t item);
    return $sformatf("%0d %0d %0d", item.output_enable, item.link_enable, item.deadline);
  endfunction

  // A bank changes only while none of its events is open on a link
  function automatic void choose_banks();
    string held[2] = '{"", ""};
    longint busy_until[2] = '{-1, -1};
    foreach (plan[n]) begin
      longint closes = 0;
      int bank = -1;
      foreach (plan[n].port[k]) if (plan[n].port[k].cycle > closes) closes = plan[n].port[k].cycle;
      for (int b = 0; b < 2; b++) if (bank < 0 && held[b] == settings(plan[n])) bank = b;
      for (int b = 0; b < 2; b++) if (bank < 0 && busy_until[b] + 4 < plan[n].pretrigger) bank = b;
      if (bank < 0) begin
        fail($sformatf("test %s: no free bank for event %0d", test_name, n));
        bank = 0;
      end
      held[bank] = settings(plan[n]);
      if (closes > busy_until[bank]) busy_until[bank] = closes;
      plan[n].bank = bank;
    end
  endfunction

  function automatic tt_xchg_config model_config(plan_event_t item);
    tt_xchg_config cfg = new(LAYERS);
    cfg.write(ADDR_CFG_ID, CfgId);
    cfg.write(ADDR_LINK_ENABLE, 32'(item.link_enable) << FirstLink);
    cfg.write(ADDR_XCHG_ENABLE, 32'(item.output_enable) << 2);
    cfg.write(ADDR_XCHG_DEADLINE, item.deadline);
    for (int layer = 0; layer < LAYERS; layer++)
    cfg.write(ADDR_EDGE + 4 * layer, (32'(EdgeHi) & 32'h3FFF) << 16 | (32'(EdgeLo) & 32'h3FFF));
    return cfg;
  endfunction

  // EXPECTED
  typedef struct {
    lane_beat_t  beat;
    int unsigned evnum;
  } expected_beat_t;

  expected_beat_t lanes_due[2][LAYERS][$];
  logic [1:0] done_due[2][$];
  tt_proj_t proj_due[2][$];
  int raw_due[2];
  longint model_counters[2][3];
  longint dut_counters[2][3];

  function automatic void expect_event(plan_event_t item);
    tt_xchg_config cfg = model_config(item);
    tt_xchg_output out[2];
    longint closed = last_close(cfg, item.port);
    int index[2] = '{0, 0};

    for (int s = 0; s < 2; s++) begin
      out[s] = send(cfg, Segs, s, item.evnum, item.processed, item.pretrigger, closed, item.port);
      for (int layer = 0; layer < LAYERS; layer++)
      foreach (out[s].lanes[layer][b]) begin
        expected_beat_t beat;
        beat.beat  = out[s].lanes[layer][b];
        beat.evnum = item.evnum;
        if (bursty) beat.beat.latest += 2 * QueueDepth + Limit;
        if (beat.beat.link < 0 && b > 0) begin
          if (beat.beat.data[30]) cover_point("not_processed_marker");
          if (beat.beat.data[29]) cover_point("disabled_marker");
        end
        lanes_due[s][layer].push_back(beat);
      end
      done_due[s].push_back({out[s].closed_at_deadline, out[s].left_truncated > 0});
      if (out[s].closed_at_deadline) cover_point("closed_at_deadline");
      if (out[s].left_truncated > 0) cover_point("truncated");
      foreach (out[s].cut[c]) if (out[s].cut[c].deadline) cover_point("cut_deadline");
      model_counters[s][0] += out[s].sent;
      model_counters[s][1] += out[s].left_truncated;
      model_counters[s][2] += out[s].left_deadline;
    end
    if (item.processed && closed == item.pretrigger + item.deadline)
      cover_point("last_marker_in_deadline_cycle");

    // Tracked words of each link in port order, with the forwarding of either side
    foreach (item.port[n]) begin
      tt_xchg_port_t word = item.port[n];
      int half = word.link - FirstLink;
      int fate[2];
      tt_proj_t proj;
      longint y;
      longint defl;
      longint yproj;
      longint alpha;
      if (is_marker(word.data) || !cfg.link_enabled(word.link)) continue;
      if (index[half] >= Segs) continue;
      raw_due[half]++;
      index[half]++;
      if (!item.processed || !odd_parity(word.data, word.parity)) continue;
      for (int s = 0; s < 2; s++) fate[s] = local_fate(out[s], word.link, index[half] - 1);
      if (fate[0] == -1 || fate[1] == -1) continue;
      y = sext(word.data[12:0], 13);
      defl = sext(word.data[19:13], 7);
      project(y, defl, longint'(yproj_c), longint'(alpha_c), yproj, alpha);
      proj.yproj = YPROJ_W'(yproj);
      proj.alpha = ALPHA_W'(alpha);
      proj.source = half == 1 ? SOURCE_HALF1 : SOURCE_HALF0;
      proj.index = INDEX_W'(index[half] - 1);
      proj.padrow = word.data[23:20];
      proj.fwd = '{side: FWD_NONE, number: '0};
      if (fate[0] >= 0) proj.fwd = '{side: FWD_LOWER, number: XIDX_W'(fate[0])};
      if (fate[1] >= 0) proj.fwd = '{side: FWD_UPPER, number: XIDX_W'(fate[1])};
      if (fate[0] >= 0 || fate[1] >= 0) cover_point("forwarded");
      if (word.cycle + 1 == item.pretrigger + item.deadline && (fate[0] >= 0 || fate[1] >= 0))
        cover_point("word_before_deadline_forwarded");
      if (edge_marks(cfg, Layer, word.data) != 0 && (fate[0] == -2 && fate[1] == -2))
        cover_point("tracked_with_output_disabled");
      proj_due[half].push_back(proj);
    end
  endfunction

  // Two words of the layer in one cycle at the last forward place
  function automatic void cover_ties(plan_event_t item);
    tt_xchg_config cfg = model_config(item);
    tt_xchg_output out[2];
    longint closed = last_close(cfg, item.port);
    for (int s = 0; s < 2; s++)
    out[s] = send(cfg, Segs, s, item.evnum, item.processed, item.pretrigger, closed, item.port);
    foreach (item.port[a])
    foreach (item.port[b])
    if (item.port[a].link == FirstLink && item.port[b].link == FirstLink + 1 &&
        item.port[a].cycle == item.port[b].cycle) begin
      int index_a = 0;
      int index_b = 0;
      for (int k = 0; k < a; k++) if (item.port[k].link == FirstLink) index_a++;
      for (int k = 0; k < b; k++) if (item.port[k].link == FirstLink + 1) index_b++;
      for (int s = 0; s < 2; s++)
      if (local_fate(
              out[s], FirstLink, index_a
          ) == Limit - 1 && local_fate(
              out[s], FirstLink + 1, index_b
          ) == -1)
        cover_point("tie_at_last_place");
    end
  endfunction

  // DUT
  logic ev_open;
  tt_tag_t ev_tag;
  logic [EVNUM_W-1:0] ev_evnum;
  tt_evcfg_t [1:0] evcfg;
  tt_xchg_cfg_t [1:0] xcfg;
  tt_time_t now;
  logic [1:0] link_valid;
  logic [1:0][31:0] link_data;
  logic [1:0] link_parity;

  logic [1:0] close_valid;
  tt_close_t [1:0] close;
  logic [1:0] raw_valid;
  tt_raw_wr_t [1:0] raw;
  logic [1:0] proj_valid;
  tt_proj_t [1:0] proj;
  tt_store_rd_t [1:0][MAX_CHANNELS-1:0] store_rd;
  tt_stored_seg_t [1:0][MAX_CHANNELS-1:0] store_rd_data;
  tt_link_count_t [1:0] link_count;

  logic [Links-1:0] edge_valid;
  logic [Links-1:0][31:0] edge_word;
  logic [Links-1:0][1:0] edge_band;
  logic [Links-1:0] edge_late;
  logic [Links-1:0] edge_deadline;
  logic [Links-1:0] edge_close_valid;
  logic [Links-1:0] edge_close_ontime;
  logic [1:0][Links-1:0] side_band;

  logic [1:0][Links-1:0] withhold;
  logic [1:0][Links-1:0] fwd_valid;
  logic [1:0][Links-1:0][XIDX_W-1:0] fwd_number;
  logic [1:0][LAYERS-1:0] xout_valid;
  logic [1:0][LAYERS-1:0][31:0] xout_data;
  logic [1:0][LAYERS-1:0] xout_half;
  logic [1:0][LAYERS-1:0] xout_parity;
  logic [1:0] done;
  logic [1:0][1:0] done_status;
  logic [1:0][$clog2(Links+1)-1:0] count_sent;
  logic [1:0][$clog2(Links+1)-1:0] count_truncated;
  logic [1:0][$clog2(Links+1)-1:0] count_late;

  assign store_rd = '0;

  for (genvar half = 0; half < 2; half++) begin : g_link
    tt_link_input #(
        .BUILD(Build),
        .LINK (FirstLink + half)
    ) u_link_input (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .link_valid_i       (link_valid[half]),
        .link_data_i        (link_data[half]),
        .link_parity_i      (link_parity[half]),
        .ev_open_i          (ev_open),
        .ev_tag_i           (ev_tag),
        .evcfg_i            (evcfg),
        .xcfg_i             (xcfg),
        .now_i              (now),
        .close_valid_o      (close_valid[half]),
        .close_o            (close[half]),
        .raw_valid_o        (raw_valid[half]),
        .raw_o              (raw[half]),
        .proj_valid_o       (proj_valid[half]),
        .proj_o             (proj[half]),
        .edge_valid_o       (edge_valid[FirstLink+half]),
        .edge_word_o        (edge_word[FirstLink+half]),
        .edge_band_o        (edge_band[FirstLink+half]),
        .edge_late_o        (edge_late[FirstLink+half]),
        .edge_deadline_o    (edge_deadline[FirstLink+half]),
        .edge_close_valid_o (edge_close_valid[FirstLink+half]),
        .edge_close_ontime_o(edge_close_ontime[FirstLink+half]),
        .withhold_i         ({withhold[1][FirstLink+half], withhold[0][FirstLink+half]}),
        .fwd_valid_i        ({fwd_valid[1][FirstLink+half], fwd_valid[0][FirstLink+half]}),
        .fwd_number_i       ({fwd_number[1][FirstLink+half], fwd_number[0][FirstLink+half]}),
        .store_rd_i         (store_rd[half]),
        .store_rd_data_o    (store_rd_data[half]),
        .count_o            (link_count[half])
    );
  end

  // The other layers have no link input here, and their links are disabled in every event.
  for (genvar link = 0; link < Links; link++) begin : g_edge
    if (link < FirstLink || link > FirstLink + 1) begin : g_idle
      assign edge_valid[link] = 1'b0;
      assign edge_word[link] = '0;
      assign edge_band[link] = '0;
      assign edge_late[link] = 1'b0;
      assign edge_deadline[link] = 1'b0;
      assign edge_close_valid[link] = 1'b0;
      assign edge_close_ontime[link] = 1'b0;
    end
    assign side_band[0][link] = edge_band[link][0];
    assign side_band[1][link] = edge_band[link][1];
  end

  for (genvar s = 0; s < 2; s++) begin : g_side
    tt_xchg_out #(
        .BUILD(Build),
        .SIDE (1'(s))
    ) u_collector (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .ev_open_i        (ev_open),
        .ev_evnum_i       (ev_evnum),
        .ev_processed_i   (ev_tag.processed),
        .ev_cfg_bank_i    (ev_tag.cfg_bank),
        .ev_enable_i      ({xcfg[1].enable[2+s], xcfg[0].enable[2+s]}),
        .ev_cfg_id_i      ({evcfg[1].cfg_id, evcfg[0].cfg_id}),
        .ev_link_enable_i ({evcfg[1].link_enable[Links-1:0], evcfg[0].link_enable[Links-1:0]}),
        .edge_valid_i     (edge_valid),
        .edge_word_i      (edge_word),
        .edge_band_i      (side_band[s]),
        .edge_late_i      (edge_late),
        .edge_deadline_i  (edge_deadline),
        .close_valid_i    (edge_close_valid),
        .close_ontime_i   (edge_close_ontime),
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

  // DRIVE
  tt_xchg_port_t port_at[2][longint];

  function automatic void index_ports();
    foreach (plan[n])
    foreach (plan[n].port[k]) begin
      int half = plan[n].port[k].link - FirstLink;
      if (port_at[half].exists(plan[n].port[k].cycle))
        fail($sformatf(
             "test %s: two items on link %0d in cycle %0d",
             test_name,
             plan[n].port[k].link,
             plan[n].port[k].cycle
             ));
      port_at[half][plan[n].port[k].cycle] = plan[n].port[k];
    end
  endfunction

  function automatic void set_bank(plan_event_t item);
    int b = item.bank;
    evcfg[b] = '0;
    evcfg[b].cfg_id = CFGID_W'(CfgId);
    evcfg[b].link_enable[FirstLink+:2] = item.link_enable;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      evcfg[b].yproj_c[layer] = yproj_c;
      evcfg[b].alpha_c[layer] = alpha_c;
    end
    xcfg[b] = '0;
    xcfg[b].enable = {item.output_enable, 2'b00};
    xcfg[b].deadline = TIMER_W'(item.deadline);
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      xcfg[b].edge_lo[layer] = 14'(EdgeLo);
      xcfg[b].edge_hi[layer] = 14'(EdgeHi);
    end
  endfunction

  function automatic void drive(longint cycle);
    ev_open = 0;
    ev_tag = '0;
    ev_evnum = '0;
    now = tt_time_t'(cycle);
    foreach (plan[n]) begin
      // Settings are written at the pretrigger and taken with the tag a cycle later
      if (plan[n].pretrigger == cycle) set_bank(plan[n]);
      if (plan[n].pretrigger + 1 == cycle) begin
        ev_open = 1;
        ev_tag.qidx = QIDX_W'(plan[n].qidx);
        ev_tag.processed = plan[n].processed;
        ev_tag.be_bank = 1'(n % 2);
        ev_tag.cfg_bank = 1'(plan[n].bank);
        ev_tag.slot_valid = 1;
        ev_tag.slot = SLOT_W'(n % 4);
        ev_evnum = EVNUM_W'(plan[n].evnum);
      end
    end
    for (int half = 0; half < 2; half++) begin
      link_valid[half]  = port_at[half].exists(cycle);
      link_data[half]   = link_valid[half] ? port_at[half][cycle].data : 32'($urandom);
      link_parity[half] = link_valid[half] ? port_at[half][cycle].parity : 1'($urandom);
    end
  endfunction

  // CHECK
  function automatic void check_outputs(longint cycle);
    for (int half = 0; half < 2; half++) begin
      if (raw_valid[half]) raw_due[half]--;
      if (proj_valid[half]) begin
        if (proj_due[half].size() == 0)
          fail($sformatf(
               "test %s cycle %0d link %0d: projected segment %p, the model has none",
               test_name,
               cycle,
               FirstLink + half,
               proj[half]
               ));
        else begin
          tt_proj_t want = proj_due[half].pop_front();
          if (proj[half] !== want)
            fail($sformatf(
                 "test %s cycle %0d link %0d: projected segment %p, expected %p",
                 test_name,
                 cycle,
                 FirstLink + half,
                 proj[half],
                 want
                 ));
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      for (int layer = 0; layer < LAYERS; layer++)
      if (xout_valid[s][layer]) begin
        expected_beat_t want;
        if (lanes_due[s][layer].size() == 0) begin
          fail($sformatf(
               "test %s cycle %0d side %0d lane %0d: beat %08h, the model has none",
               test_name,
               cycle,
               s,
               layer,
               xout_data[s][layer]
               ));
          continue;
        end
        want = lanes_due[s][layer].pop_front();
        if (xout_data[s][layer] !== want.beat.data || xout_half[s][layer] !== want.beat.half ||
            xout_parity[s][layer] !== want.beat.parity)
          fail($sformatf(
               "test %s cycle %0d side %0d lane %0d event %06h: beat %08h half %0b, expected %08h %0b",
               test_name,
               cycle,
               s,
               layer,
               want.evnum,
               xout_data[s][layer],
               xout_half[s][layer],
               want.beat.data,
               want.beat.half
               ));
        else if (cycle > want.beat.latest)
          fail($sformatf(
               "test %s side %0d lane %0d event %06h: beat %08h in cycle %0d, bound %0d",
               test_name,
               s,
               layer,
               want.evnum,
               want.beat.data,
               cycle,
               want.beat.latest
               ));
      end
      if (done[s]) begin
        if (done_due[s].size() == 0)
          fail($sformatf(
               "test %s cycle %0d side %0d: xout_done, the model has none", test_name, cycle, s));
        else begin
          logic [1:0] want = done_due[s].pop_front();
          if (done_status[s] !== want)
            fail($sformatf(
                 "test %s cycle %0d side %0d: output status %02b, expected %02b",
                 test_name,
                 cycle,
                 s,
                 done_status[s],
                 want
                 ));
        end
      end
      dut_counters[s][0] += count_sent[s];
      dut_counters[s][1] += count_truncated[s];
      dut_counters[s][2] += count_late[s];
    end
  endfunction

  function automatic void check_end();
    for (int half = 0; half < 2; half++) begin
      if (proj_due[half].size() != 0)
        fail($sformatf(
             "test %s link %0d: %0d projected segments of the model never came",
             test_name,
             FirstLink + half,
             proj_due[half].size()
             ));
      if (raw_due[half] != 0)
        fail($sformatf(
             "test %s link %0d: raw words off by %0d", test_name, FirstLink + half, raw_due[half]));
    end
    for (int s = 0; s < 2; s++) begin
      for (int layer = 0; layer < LAYERS; layer++)
      if (lanes_due[s][layer].size() != 0)
        fail($sformatf(
             "test %s side %0d lane %0d: %0d beats never came, first %08h",
             test_name,
             s,
             layer,
             lanes_due[s][layer].size(),
             lanes_due[s][layer][0].beat.data
             ));
      if (done_due[s].size() != 0)
        fail($sformatf(
             "test %s side %0d: %0d xout_done pulses never came", test_name, s, done_due[s].size()
             ));
      for (int k = 0; k < 3; k++)
      if (dut_counters[s][k] != model_counters[s][k])
        fail($sformatf(
             "test %s side %0d: exchange counter %0d is %0d, expected %0d",
             test_name,
             s,
             XCNT_SENT + k,
             dut_counters[s][k],
             model_counters[s][k]
             ));
    end
    foreach (required[test_name][n])
    if (!covered.exists(required[test_name][n]))
      fail($sformatf("test %s never reached %s", test_name, required[test_name][n]));
  endfunction

  initial begin
    automatic int unsigned seed = 0;
    longint cycle;
    done_o = 0;
    errors_o = 0;
    rst_n = 0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%s", seed_name));
    foreach (seed_name[n]) seed = seed * 31 + seed_name[n];
    void'($urandom(seed + LAYERS));
    yproj_c = CONST_W'($urandom);
    alpha_c = CONST_W'($urandom);
    evcfg = '0;
    xcfg = '0;
    build_plan();
    index_ports();
    raw_due = '{0, 0};
    foreach (model_counters[s, k]) begin
      model_counters[s][k] = 0;
      dut_counters[s][k]   = 0;
    end
    foreach (plan[n]) begin
      expect_event(plan[n]);
      cover_ties(plan[n]);
    end
    drive(-1);

    repeat (3) @(negedge clk);
    rst_n = 1;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      if (cycle > 0) check_outputs(cycle);
      drive(cycle);
    end
    check_end();
    foreach (covered[name]) $display("layers %0d cover %s %0d", LAYERS, name, covered[name]);
    errors_o = errors;
    done_o   = 1;
  end

endmodule
