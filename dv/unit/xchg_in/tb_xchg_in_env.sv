// Exchange receiver of both sides against the reference model, with directed and random lanes.
module tb_xchg_in_env
  import tt_pkg::*;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT
) (
    input logic enable_i
);

  localparam tt_build_t Build = BUILD;
  localparam int Layers = Build.layers;
  localparam int NextToLast = Layers - 2;  // lane 4 at six layers
  localparam int Limit = edge_segs(Layers);
  localparam int Ports = tt_ports(Build);
  localparam int Deadline = 40;
  localparam int Spacing = 220;  // cycles between pretriggers, past the timeout
  localparam int YprojC = 150;
  localparam int AlphaC = -700;
  localparam int CfgId = 'h5A;
  localparam int CloseDelay = 8;  // xin_close after the closing beat or the timeout cycle
  // Random lanes past six layers are drawn so that an event sees about as many errors as at six
  // layers, where one lane in nine overruns EDGE_SEGS and one in five has another error
  localparam int CountRange = Limit + 1 > 8 ? Limit + 1 : 8;
  localparam int PickRange = Layers > 6 ? 40 * Layers / 6 : 40;

  logic clk;
  logic rst_n;

  initial begin
    clk = 0;
    wait (enable_i);
    forever #1.3 clk = ~clk;
  end

  typedef tt_xchg_model_pkg::tt_xchg_beat_t lane_beat_t;

  // STIMULUS
  typedef struct {
    int unsigned evnum;
    longint pretrigger;
    bit processed;
    bit cfg_bank;  // bank 1 has the upper input disabled
  } plan_event_t;

  plan_event_t plan[$];
  lane_beat_t beats[Layers][longint];
  longint resets[$];  // first cycle of a four-cycle reset
  longint last_cycle = 0;

  string test_name = "clean";
  string seed_name = "oak";
  int unsigned seed = 0;
  int errors = 0;
  int import_errors = 0;
  int covered[string];
  string required[string][$] = '{
      "clean": '{"close_clean", "store_read"},
      "full_bands": '{"close_clean"},
      "parity_header": '{"close_parity", "close_framing"},
      "parity_data": '{"close_parity"},
      "parity_marker": '{"close_parity"},
      "framing": '{"close_framing"},
      "count": '{"close_count"},
      "capacity": '{"close_capacity"},
      "stale_newer": '{"close_missing", "close_clean"},
      "missing": '{"close_missing", "close_timeout"},
      "timeout": '{"close_timeout", "close_clean", "close_missing"},
      "cfg_id": '{"close_flagged", "close_clean"},
      "header_at_pretrigger": '{"close_clean"},
      "close_behind_import": '{"close_timeout", "close_clean"},
      "late_legal": '{"close_cut", "close_clean"},
      "disabled": '{"close_flagged"},
      "neighbour_reset": '{"close_timeout", "close_framing"},
      "babbling": '{"close_capacity", "close_timeout"},
      "saturation": '{"saturation"},
      "reset_mid_traffic": '{"reset_mid_traffic"},
      "random": '{"close_clean"}
  };

  // DUT
  logic [Layers-1:0] xin_valid;
  logic [Layers-1:0][31:0] xin_data;
  logic [Layers-1:0] xin_half;
  logic [Layers-1:0] xin_parity;
  logic ev_open;
  tt_tag_t ev_tag;
  logic [EVNUM_W-1:0] ev_evnum;
  tt_evcfg_t [1:0] evcfg;
  tt_xchg_cfg_t [1:0] xcfg;
  tt_import_rd_t [Ports-1:0][Layers-1:0] imp_rd;

  logic [1:0][Layers-1:0] imp_valid;
  tt_import_t [1:0][Layers-1:0] imp;
  logic [1:0] close_valid;
  tt_xin_close_t [1:0] close_info;
  tt_stored_import_t [1:0][Ports-1:0][Layers-1:0] imp_rd_data;
  tt_xin_count_t [1:0] count;

  for (genvar s = 0; s < 2; s++) begin : g_side
    tt_xchg_in #(
        .BUILD(Build),
        .SIDE (s)
    ) u_dut (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .xin_valid_i      (xin_valid),
        .xin_data_i       (xin_data),
        .xin_half_i       (xin_half),
        .xin_parity_i     (xin_parity),
        .ev_open_i        (ev_open),
        .ev_tag_i         (ev_tag),
        .ev_evnum_i       (ev_evnum),
        .evcfg_i          (evcfg),
        .xcfg_i           (xcfg),
        .imp_valid_o      (imp_valid[s]),
        .imp_o            (imp[s]),
        .xin_close_valid_o(close_valid[s]),
        .xin_close_o      (close_info[s]),
        .imp_rd_i         (imp_rd),
        .imp_rd_data_o    (imp_rd_data[s]),
        .count_o          (count[s])
    );
  end

  // MODEL
  typedef struct {
    int unsigned evnum;
    int qidx;
    bit be_bank;
    longint cycle;
    tt_xin_status_t status;
  } expected_close_t;

  typedef struct {
    tt_xchg_import_t item;
    bit be_bank;
    int layer;
  } expected_import_t;

  tt_xchg_config cfg;
  tt_xchg_lane lanes[2][Layers];
  int closes_taken[2];
  int imports_taken[2][Layers];
  expected_close_t closes_due[2][$];
  expected_import_t imports_due[2][Layers][$];
  longint model_counters[2][XCHG_SIDE_COUNTERS];
  longint last_import[2][int unsigned];
  expected_import_t reads_due[2][Layers][$];  // store reads after the close, port s for side s
  expected_import_t reads_out[2][Layers][$];  // read in the last cycle, data due now
  expected_import_t imported[2][int unsigned][$];  // imports of an event as they came
  longint dut_counters[2][XCHG_SIDE_COUNTERS];
  plan_event_t awaited_plan[2][$];  // events each side awaits, in order

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("%%Error: %s", what);
  endfunction

  function automatic void cover_point(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function automatic tt_xin_status_t side_bits(tt_xchg_close_t status);
    tt_xin_status_t bits;
    bits.error = status.parity | status.framing | status.count | status.capacity;
    bits.missing = status.missing;
    bits.timeout = status.timeout;
    bits.flagged = status.not_processed | status.disabled | status.mismatch;
    bits.cut = status.truncated | status.deadline;
    return bits;
  endfunction

  function automatic void new_lanes();
    for (int s = 0; s < 2; s++) begin
      for (int layer = 0; layer < Layers; layer++) begin
        if (lanes[s][layer] != null)
          foreach (lanes[s][layer].counters[n]) model_counters[s][n] += lanes[s][layer].counters[n];
        lanes[s][layer] = new(cfg, s, layer);
        imports_taken[s][layer] = 0;
        imports_due[s][layer].delete();
      end
      closes_taken[s] = 0;
      closes_due[s].delete();
      awaited_plan[s].delete();
    end
  endfunction

  function automatic bit input_enabled(int side, bit cfg_bank);
    return !(cfg_bank && side == SIDE_UPPER);
  endfunction

  // SETTINGS
  function automatic void set_settings();
    cfg = new(Layers);
    cfg.write(ADDR_XCHG_DEADLINE, Deadline);
    xcfg  = '0;
    evcfg = '0;
    for (int bank = 0; bank < 2; bank++) begin
      xcfg[bank].enable   = bank == 0 ? 4'b0011 : 4'b0001;
      xcfg[bank].deadline = TIMER_W'(Deadline);
      for (int layer = 0; layer < Layers; layer++) begin
        evcfg[bank].cfg_id = CFGID_W'(CfgId);
        evcfg[bank].yproj_c[layer] = CONST_W'(YprojC + 7 * layer);
        evcfg[bank].alpha_c[layer] = CONST_W'(AlphaC - 11 * layer);
      end
    end
    for (int s = 0; s < 2; s++)
    for (int layer = 0; layer < Layers; layer++) begin
      int a = s == 0 ? 3000 - 97 * layer : -2900 + 83 * layer;
      int b = 16000 + 311 * layer - 600 * s;
      int k = 14;
      int c = s == 0 ? -5 + layer : 4 - layer;
      if (test_name == "saturation") begin
        a = s == 0 ? 8000 : -8000;
        b = 30000;
        k = 12;
        c = s == 0 ? 100 : -100;
      end
      cfg.write(ADDR_XFORM_OFS + 64 * s + 8 * layer, (32'(c) & 32'hFF) << 16 | (32'(a) & 32'h3FFF));
      cfg.write(ADDR_XFORM_MUL + 64 * s + 8 * layer, 32'(k) << 16 | (32'(b) & 32'hFFFF));
      for (int bank = 0; bank < 2; bank++) begin
        xcfg[bank].xform_a[s][layer] = 14'(a);
        xcfg[bank].xform_b[s][layer] = 16'(b);
        xcfg[bank].xform_k[s][layer] = 4'(k);
        xcfg[bank].xform_c[s][layer] = 8'(c);
      end
    end
  endfunction

  // PLAN HELPERS
  function automatic void put(int layer, longint cycle, logic [31:0] data, logic half = 0,
                              bit bad = 0);
    lane_beat_t beat;
    beat.data   = data;
    beat.half   = half;
    beat.parity = beat_parity(data, half) ^ bad;
    beat.latest = 0;
    beat.link   = -1;
    beat.index  = -1;
    if (beats[layer].exists(cycle))
      fail($sformatf("plan puts two beats on lane %0d in cycle %0d", layer, cycle));
    beats[layer][cycle] = beat;
    if (cycle > last_cycle) last_cycle = cycle;
  endfunction

  function automatic logic [31:0] marker(int count, logic [31:0] flags = 0, int cfg_id = CfgId);
    return marker_word(count, 0, 0, 0, 0, cfg_id) | flags;
  endfunction

  function automatic logic [31:0] payload();
    int pid = $urandom_range(255);
    int padrow = $urandom_range(15);
    int defl = $urandom_range(80) - 40;
    int y = $urandom_range(4095);
    return 32'(pid) << 24 | 32'(padrow) << 20 | (32'(defl) & 32'h7F) << 13 | 32'(y);
  endfunction

  function automatic int unsigned add_event(longint pretrigger, bit processed = 1,
                                            bit cfg_bank = 0);
    plan_event_t item;
    item.evnum = plan.size() == 0 ? 32'h00AB_CFFE + seed % 7 : plan[$].evnum + 1;
    item.evnum &= 32'hFF_FFFF;
    item.pretrigger = pretrigger;
    item.processed  = processed;
    item.cfg_bank   = cfg_bank;
    plan.push_back(item);
    if (pretrigger + 4 * Spacing > last_cycle) last_cycle = pretrigger + 4 * Spacing;
    return item.evnum;
  endfunction

  // A well-formed exchange event on one lane, returning the cycle after its marker.
  function automatic longint send_event(int layer, longint start, int unsigned evnum, int count,
                                        int gap = 0, logic [31:0] flags = 0);
    longint cycle = start;
    put(layer, cycle++, header_word(evnum));
    for (int n = 0; n < count; n++) begin
      put(layer, cycle++, payload(), 1'($urandom_range(1)));
      cycle += gap;
    end
    put(layer, cycle++, marker(count, flags));
    return cycle;
  endfunction

  function automatic void send_all(int unsigned evnum, longint start, int count = 3);
    for (int layer = 0; layer < Layers; layer++)
    void'(send_event(layer, start + layer, evnum, count));
  endfunction

  // SCENARIOS
  function automatic void build_plan();
    longint p = 100;
    longint timeout_at;
    int unsigned ev;
    timeout_at = Deadline + queue_bound(Layers, Build.events);
    case (test_name)
      "clean": begin
        for (int n = 0; n < 4; n++) begin
          ev = add_event(p);
          send_all(ev, p + 2, n + 1);
          p += Spacing;
        end
      end
      "full_bands": begin
        for (int n = 0; n < 3; n++) begin
          ev = add_event(p);
          send_all(ev, p + 2, Limit);
          p += Spacing;
        end
      end
      "parity_header": begin
        ev = add_event(p);
        send_all(ev, p + 2);
        beats[1][p+3].parity ^= 1;
        // A flipped bit 12 turns the header of lane 2 into a stray data beat
        beats[2][p+4].data[12] = 1'b0;
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "parity_data": begin
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) void'(send_event(layer, p + 2, ev, 5));
        beats[0][p+5].parity ^= 1;
        beats[3][p+3].parity ^= 1;
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "parity_marker": begin
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) void'(send_event(layer, p + 2, ev, 2));
        beats[0][p+5].parity ^= 1;
        // A flipped bit 12 turns the marker of the next-to-last lane into a data beat with bad parity
        beats[NextToLast][p+5].data[12] = 1'b0;
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "framing": begin
        ev = add_event(p);
        // Lane 0: the header of the next event inside the open one
        put(0, p + 2, header_word(ev));
        put(0, p + 3, payload());
        put(0, p + 6, header_word(ev + 1));
        put(0, p + 7, marker(0));
        // Lane 1: a stray data beat before the header, lane 2 a stray marker
        put(1, p + 1, payload());
        void'(send_event(1, p + 3, ev, 1));
        put(2, p + 1, marker(0));
        void'(send_event(2, p + 3, ev, 1));
        for (int layer = 3; layer < Layers; layer++) void'(send_event(layer, p + 2, ev, 2));
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "count": begin
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          longint cycle = p + 2;
          put(layer, cycle++, header_word(ev));
          for (int n = 0; n < 3; n++) put(layer, cycle++, payload());
          put(layer, cycle, marker(layer == 2 ? 4 : layer == 3 ? 2 : 3));
        end
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "capacity": begin
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++)
        void'(send_event(layer, p + 2, ev, layer < 2 ? Limit + 3 : Limit));
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "stale_newer": begin
        ev = add_event(p);
        // Stale exchange events ahead of the matching one, one with a parity error inside
        for (int layer = 0; layer < Layers; layer++) begin
          longint cycle = send_event(layer, p + 1, ev - 1, 2);
          if (layer == 1) beats[1][p+2].parity ^= 1;
          if (layer == 2) cycle = send_event(layer, cycle, ev - (1 << 23), 1);
          void'(send_event(layer, cycle + 1, ev, 2));
        end
        p += Spacing;
        ev = add_event(p);
        // Newer headers: the awaited event is missing on lanes 0 and 3
        for (int layer = 0; layer < Layers; layer++)
        void'(send_event(layer, p + 2, layer == 0 || layer == 3 ? ev + 1 : ev, 2));
        void'(send_event(NextToLast, p + 60, ev + ((1 << 23) - 1), 0));
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "missing": begin
        // The neighbour never opens the first event and sends the next, which is not processed here
        ev = add_event(p);
        ev = add_event(p + 60, 0);
        send_all(ev, p + 62);
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
        // Here nothing comes at all, and the lanes time out
        p += Spacing;
        ev = add_event(p);
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "timeout": begin
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          longint cycle = p + 2;
          put(layer, cycle++, header_word(ev));
          put(layer, cycle++, payload());
          case (layer)
            0: put(layer, p + timeout_at, marker(1));  // closes without timeout
            1: put(layer, p + timeout_at, payload());  // imported, then the timeout
            2: put(layer, p + timeout_at - 1, marker(1));  // late but legal
            default: ;
          endcase
        end
        p += Spacing;
        ev = add_event(p);
        void'(send_event(0, p + 2, ev, 2));
        put(1, p + timeout_at, header_word(ev + 1));  // newer header in the timeout cycle
        put(1, p + timeout_at + 1, marker(0));
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "late_legal": begin
        // Markers and data as late as the timeout allows
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++)
        void'(send_event(layer, p + Deadline + 20 + layer, ev, 4, 9));
        p += Spacing;
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          put(layer, p, header_word(ev));
          put(layer, p + timeout_at - 2, payload());
          put(layer, p + timeout_at - 1, marker(1, 1 << 27));
        end
      end
      "disabled": begin
        ev = add_event(p, 1, 1);
        send_all(ev, p + 2);
        put(0, p + 40, payload());
        p += Spacing;
        ev = add_event(p, 0, 0);
        send_all(ev, p + 2, 0);
        p += Spacing;
        ev = add_event(p, 1, 1);
        send_all(ev, p + 2);
        p += Spacing;
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++)
        void'(send_event(layer, p + 2, ev, 0, 0, layer == 0 ? 1 << 30 : layer == 1 ? 1 << 29 : 0));
      end
      "neighbour_reset": begin
        // The neighbour stops in mid-event and starts again with the next event
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          put(layer, p + 2, header_word(ev));
          put(layer, p + 3, payload());
        end
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
        // and a second time, with the next header arriving while the old event is open
        p += Spacing;
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          put(layer, p + 2, header_word(ev));
          put(layer, p + 3, payload());
          put(layer, p + 30, header_word(ev + 1));
          put(layer, p + 31, marker(0));
        end
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "babbling": begin
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          put(layer, p + 2, header_word(ev));
          for (longint cycle = p + 3; cycle < p + timeout_at + 20; cycle++)
          if (layer < 3 || cycle % 4 == 0) put(layer, cycle, payload());
        end
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "saturation": begin
        ev = add_event(p);
        send_all(ev, p + 2, Limit);
      end
      "reset_mid_traffic": begin
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) void'(send_event(layer, p + 2, ev, 2));
        put(2, p + 7, payload());  // ignored in reset
        resets.push_back(p + 6);
        // First cycle after reset: a beat on lane 0 and the open of the next event
        p += 10;
        ev = add_event(p);
        put(0, p, payload());
        void'(send_event(1, p, ev, 2));
        for (int layer = 2; layer < Layers; layer++) void'(send_event(layer, p + 1, ev, 2));
        put(0, p + 3, header_word(ev));
        put(0, p + 4, marker(0));
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "cfg_id": begin
        // Markers of another configuration on lane 1 and the next-to-last lane, matching ones elsewhere
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          longint cycle = send_event(layer, p + 2, ev, 2);
          if (layer == 1 || layer == NextToLast)
            beats[layer][cycle-1].data = marker(2, 0, CfgId + layer);
          beats[layer][cycle-1].parity = beat_parity(beats[layer][cycle-1].data, 0);
        end
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "header_at_pretrigger": begin
        for (int n = 0; n < 3; n++) begin
          ev = add_event(p);
          for (int layer = 0; layer < Layers; layer++) void'(send_event(layer, p, ev, n + 1));
          p += Spacing;
        end
      end
      "close_behind_import": begin
        // The marker right behind the last data beat, and a data beat in the timeout cycle
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) void'(send_event(layer, p + 2 + layer, ev, 1));
        p += Spacing;
        ev = add_event(p);
        for (int layer = 0; layer < Layers; layer++) begin
          put(layer, p + 2, header_word(ev));
          put(layer, p + timeout_at, payload());
        end
        p += Spacing;
        ev = add_event(p);
        send_all(ev, p + 2);
      end
      "random": random_plan(p);
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
  endfunction

  // Random traffic with every error at a low rate
  function automatic void random_plan(longint p);
    for (int n = 0; n < 24; n++) begin
      bit processed = $urandom_range(5) != 0;
      bit cfg_bank = $urandom_range(4) == 0;
      int unsigned ev = add_event(p, processed, cfg_bank);
      for (int layer = 0; layer < Layers; layer++) begin
        longint cycle = p + $urandom_range(3);
        int count = $urandom_range(CountRange) % (Limit + 2);
        int pick = $urandom_range(PickRange);
        int unsigned number = ev;
        if (pick == 0) continue;  // missing on this lane
        if (pick == 1) number = ev + 1;
        if (pick == 2) number = ev - 1;
        if (!processed) count = 0;
        cycle = send_event(layer, cycle, number, count, $urandom_range(2), processed ? 0 : 1 << 30);
        if (pick == 3) beats[layer][cycle-1].parity ^= 1;
        if (pick == 4) begin
          beats[layer][cycle-1].data[7:0] += 1;
          beats[layer][cycle-1].parity = beat_parity(beats[layer][cycle-1].data, 0);
        end
        if (pick == 5 && count > 0) beats[layer][cycle-2].parity ^= 1;
        if (pick == 6) put(layer, cycle + 1, payload());
        if (pick == 7) beats[layer].delete(cycle - 1);
        if (pick == 2) void'(send_event(layer, cycle + 1, ev, 1));
      end
      p += Deadline + queue_bound(Layers, Build.events) + 20 + $urandom_range(100);
    end
  endfunction

  // RUN
  function automatic void drive(longint cycle);
    xin_valid = '0;
    xin_data = '0;
    xin_half = '0;
    xin_parity = '0;
    ev_open = 0;
    ev_tag = '0;
    ev_evnum = '0;
    imp_rd = '0;
    for (int s = 0; s < 2; s++)
    for (int layer = 0; layer < Layers; layer++)
    if (rst_n && reads_due[s][layer].size() > 0) begin
      expected_import_t item = reads_due[s][layer].pop_front();
      imp_rd[s][layer].valid   = 1;
      imp_rd[s][layer].be_bank = item.be_bank;
      imp_rd[s][layer].index   = XIDX_W'(item.item.index);
      reads_out[s][layer].push_back(item);
      cover_point("store_read");
    end
    for (int layer = 0; layer < Layers; layer++)
    if (beats[layer].exists(cycle)) begin
      xin_valid[layer]  = 1;
      xin_data[layer]   = beats[layer][cycle].data;
      xin_half[layer]   = beats[layer][cycle].half;
      xin_parity[layer] = beats[layer][cycle].parity;
    end
    foreach (plan[n])
    if (plan[n].pretrigger + 1 == cycle) begin
      ev_open = 1;
      ev_evnum = EVNUM_W'(plan[n].evnum);
      ev_tag.qidx = QIDX_W'(n);
      ev_tag.processed = plan[n].processed;
      ev_tag.be_bank = 1'(n);
      ev_tag.cfg_bank = plan[n].cfg_bank;
    end
  endfunction

  function automatic void model_step(longint cycle, bit in_reset);
    if (in_reset) return;
    foreach (plan[n])
    if (plan[n].pretrigger == cycle && plan[n].processed)
      for (int s = 0; s < 2; s++)
      if (input_enabled(s, plan[n].cfg_bank)) begin
        awaited_plan[s].push_back(plan[n]);
        for (int layer = 0; layer < Layers; layer++)
        lanes[s][layer].await_event(plan[n].evnum, cycle, Build.events, CfgId);
      end
    for (int s = 0; s < 2; s++)
    for (int layer = 0; layer < Layers; layer++) begin
      lane_beat_t beat;
      bit valid = beats[layer].exists(cycle);
      if (valid) beat = beats[layer][cycle];
      lanes[s][layer].step(cycle, valid, beat);
    end
    collect(cycle);
  endfunction

  // Closes that every lane of a side has made, and new imports
  function automatic void collect(longint cycle);
    for (int s = 0; s < 2; s++) begin
      for (int layer = 0; layer < Layers; layer++)
      while (imports_taken[s][layer] < lanes[s][layer].imports.size()) begin
        expected_import_t item;
        item.item = lanes[s][layer].imports[imports_taken[s][layer]++];
        item.be_bank = 0;
        foreach (plan[m]) if (plan[m].evnum == item.item.evnum) item.be_bank = 1'(m);
        imports_due[s][layer].push_back(item);
      end
      forever begin
        expected_close_t item;
        tt_xchg_close_t status = '0;
        bit done = 1;
        if (closes_taken[s] >= awaited_plan[s].size()) break;
        item.cycle = 0;
        for (int layer = 0; layer < Layers; layer++) begin
          if (lanes[s][layer].closed.size() <= closes_taken[s]) done = 0;
          else begin
            tt_xchg_closed_t one = lanes[s][layer].closed[closes_taken[s]];
            status |= one.status;
            if (one.cycle > item.cycle) item.cycle = one.cycle;
          end
        end
        if (!done) break;
        item.evnum = awaited_plan[s][closes_taken[s]].evnum;
        foreach (plan[m])
        if (plan[m].evnum == item.evnum) begin
          item.qidx = m;
          item.be_bank = 1'(m);
        end
        item.status = side_bits(status);
        if (status.parity) cover_point("close_parity");
        if (status.framing) cover_point("close_framing");
        if (status.count) cover_point("close_count");
        if (status.capacity) cover_point("close_capacity");
        if (status.missing) cover_point("close_missing");
        if (status.timeout) cover_point("close_timeout");
        if (status.not_processed | status.disabled | status.mismatch) cover_point("close_flagged");
        if (status.mismatch) cover_point("close_mismatch");
        if (status.truncated | status.deadline) cover_point("close_cut");
        if (status == '0) cover_point("close_clean");
        closes_due[s].push_back(item);
        closes_taken[s]++;
      end
    end
  endfunction

  function automatic void add_counts(int s, tt_xin_count_t c);
    dut_counters[s][XCNT_RECEIVED] += c.received;
    dut_counters[s][XCNT_PARITY] += c.parity;
    dut_counters[s][XCNT_FRAMING] += c.framing;
    dut_counters[s][XCNT_COUNT] += c.count;
    dut_counters[s][XCNT_CAPACITY] += c.capacity;
    dut_counters[s][XCNT_STALE] += c.stale;
    dut_counters[s][XCNT_NEWER] += c.newer;
    dut_counters[s][XCNT_UNAWAITED] += c.unawaited;
    dut_counters[s][XCNT_MISSING] += c.missing;
    dut_counters[s][XCNT_TIMEOUT] += c.timeout;
    dut_counters[s][XCNT_SATURATED] += c.saturated;
    dut_counters[s][XCNT_MISMATCH] += c.mismatch;
  endfunction

  // Outputs after the edge that ended the cycle
  function automatic void check_outputs(longint cycle);
    for (int s = 0; s < 2; s++) begin
      for (int layer = 0; layer < Layers; layer++)
      if (reads_out[s][layer].size() > 0) begin
        expected_import_t  want = reads_out[s][layer].pop_front();
        tt_stored_import_t got = imp_rd_data[s][s][layer];
        if (longint'(got.y) != want.item.y || got.padrow != want.item.data[23:20] ||
            got.pid != want.item.data[31:24])
          if (++import_errors > 4) errors++;
          else
            fail($sformatf(
                 {
                   "seed %s cycle %0d side %0d layer %0d event %0d: store index %0d holds",
                   " y' %0d row %0d pid %0d, expected %0d %0d %0d"
                 },
                 seed_name,
                 cycle,
                 s,
                 layer,
                 want.item.evnum,
                 want.item.index,
                 longint'(got.y),
                 got.padrow,
                 got.pid,
                 want.item.y,
                 want.item.data[23:20],
                 want.item.data[31:24]
                 ));
      end
      add_counts(s, count[s]);
      for (int layer = 0; layer < Layers; layer++)
      if (imp_valid[s][layer]) begin
        expected_import_t want;
        longint yproj;
        longint alpha;
        tt_import_t got = imp[s][layer];
        if (imports_due[s][layer].size() == 0) begin
          fail($sformatf(
               "seed %s cycle %0d side %0d layer %0d: import index %0d, the model has none",
               seed_name,
               cycle,
               s,
               layer,
               got.index
               ));
          continue;
        end
        want = imports_due[s][layer].pop_front();
        last_import[s][want.item.evnum] = cycle;
        want.layer = layer;
        imported[s][want.item.evnum].push_back(want);
        project(want.item.y, want.item.defl, sext(evcfg[0].yproj_c[layer], CONST_W), sext(
                evcfg[0].alpha_c[layer], CONST_W), yproj, alpha);
        if (int'(got.source) != SOURCE_LOWER + s || int'(got.index) != want.item.index ||
            got.padrow != want.item.data[23:20] || longint'(got.yproj) != yproj ||
            longint'(got.alpha) != alpha)
          // A wrong import repeats on every beat, so only the first few are printed
          if (
              ++import_errors
              > 4)
            errors++;
          else
            fail($sformatf(
                 {
                   "seed %s cycle %0d side %0d layer %0d event %0d: import src %0d idx %0d row %0d",
                   " yproj %0d alpha %0d, expected %0d %0d %0d %0d %0d",
                   " (word %08h, y' %0d defl' %0d)"
                 },
                 seed_name,
                 cycle,
                 s,
                 layer,
                 want.item.evnum,
                 got.source,
                 got.index,
                 got.padrow,
                 longint'(got.yproj),
                 longint'(got.alpha),
                 SOURCE_LOWER + s,
                 want.item.index,
                 want.item.data[23:20],
                 yproj,
                 alpha,
                 want.item.data,
                 want.item.y,
                 want.item.defl
                 ));
      end
      if (close_valid[s]) begin
        expected_close_t want;
        if (closes_due[s].size() == 0) begin
          fail($sformatf(
               "seed %s cycle %0d side %0d: close of queue entry %0d, the model has none",
               seed_name,
               cycle,
               s,
               close_info[s].qidx
               ));
          continue;
        end
        want = closes_due[s].pop_front();
        if (imported[s].exists(want.evnum)) begin
          foreach (imported[s][want.evnum][n]) begin
            expected_import_t item = imported[s][want.evnum][n];
            reads_due[s][item.layer].push_back(item);
          end
          imported[s].delete(want.evnum);
        end
        if (int'(close_info[s].qidx) != want.qidx || close_info[s].status != want.status)
          fail($sformatf(
               {
                 "seed %s cycle %0d side %0d event %0d: close entry %0d status %05b,",
                 " expected entry %0d status %05b (model closed in cycle %0d)"
               },
               seed_name,
               cycle,
               s,
               want.evnum,
               close_info[s].qidx,
               close_info[s].status,
               want.qidx,
               want.status,
               want.cycle
               ));
        else if (cycle != want.cycle + CloseDelay)
          fail($sformatf(
               "seed %s side %0d event %0d: close in cycle %0d, expected %0d (lanes closed in %0d)",
               seed_name,
               s,
               want.evnum,
               cycle,
               want.cycle + CloseDelay,
               want.cycle
               ));
        if (last_import[s].exists(want.evnum) && last_import[s][want.evnum] >= cycle)
          fail($sformatf(
               "seed %s side %0d event %0d: close in cycle %0d, an import in cycle %0d",
               seed_name,
               s,
               want.evnum,
               cycle,
               last_import[s][want.evnum]
               ));
      end
    end
  endfunction

  function automatic void final_checks();
    for (int s = 0; s < 2; s++) begin
      for (int layer = 0; layer < Layers; layer++) begin
        foreach (lanes[s][layer].counters[n]) model_counters[s][n] += lanes[s][layer].counters[n];
        if (imports_due[s][layer].size() != 0)
          fail($sformatf(
               {
                 "seed %s side %0d layer %0d: %0d imports of the model never came,",
                 " first index %0d event %0d"
               },
               seed_name,
               s,
               layer,
               imports_due[s][layer].size(),
               imports_due[s][layer][0].item.index,
               imports_due[s][layer][0].item.evnum
               ));
      end
      if (closes_due[s].size() != 0 || closes_taken[s] != awaited_plan[s].size())
        fail($sformatf(
             "seed %s side %0d: %0d closes of the model never came, %0d events not closed",
             seed_name,
             s,
             closes_due[s].size(),
             awaited_plan[s].size() - closes_taken[s]
             ));
      for (int n = 0; n < XCHG_SIDE_COUNTERS; n++)
      if ((n < XCNT_SENT || n == XCNT_MISMATCH) && dut_counters[s][n] != model_counters[s][n])
        fail($sformatf(
             "seed %s side %0d: exchange counter %0d is %0d, expected %0d",
             seed_name,
             s,
             n,
             dut_counters[s][n],
             model_counters[s][n]
             ));
    end
  endfunction

  initial begin
    longint cycle;
    int reset_left;
    reset_left = 0;
    rst_n = 0;
    wait (enable_i);
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%s", seed_name));
    foreach (seed_name[n]) seed = seed * 31 + seed_name[n];
    void'($urandom(seed));
    set_settings();
    foreach (model_counters[s, n]) begin
      model_counters[s][n] = 0;
      dut_counters[s][n]   = 0;
    end
    new_lanes();
    build_plan();
    imp_rd = '0;
    drive(-1);

    repeat (3) @(negedge clk);
    rst_n = 1;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      bit in_reset;
      @(negedge clk);
      // Outputs present in this cycle, from the edge that ended the last one
      if (cycle > 0) check_outputs(cycle);
      foreach (resets[n])
      if (resets[n] == cycle) begin
        reset_left = 4;
        cover_point("reset_mid_traffic");
      end
      in_reset = reset_left > 0;
      rst_n = !in_reset;
      if (in_reset) begin
        reset_left--;
        // Counts of beats still in the pipeline are lost with the reset, like the counters
        if (reset_left == 0) begin
          new_lanes();
          foreach (model_counters[s, n]) begin
            model_counters[s][n] = 0;
            dut_counters[s][n]   = 0;
          end
        end
      end
      drive(cycle);
      model_step(cycle, in_reset);
    end
    @(negedge clk);
    check_outputs(cycle);
    final_checks();

    if (model_counters[0][XCNT_SATURATED] + model_counters[1][XCNT_SATURATED] > 0)
      cover_point("saturation");
    foreach (covered[name]) $display("cover %s %0d", name, covered[name]);
    foreach (required[test_name][n])
    if (!covered.exists(required[test_name][n]))
      fail($sformatf("test %s never reached %s", test_name, required[test_name][n]));
    if (errors == 0) $display("TEST PASSED");
    else $display("%%Error: %0d mismatches", errors);
    $finish;
  end

endmodule
