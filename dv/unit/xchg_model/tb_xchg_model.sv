// Check of the exchange functions of the reference model against the three-sector case.
module tb_xchg_model;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;

  localparam int Sectors = 3;
  localparam int ReportLimit = 20;

  // CASE CONTENTS
  typedef struct {
    string kind;
    logic [31:0] data;
    logic half;
    logic parity;
    longint cycle;
  } ring_beat_t;

  typedef struct {
    int side;
    int layer;
    int index;
    logic [31:0] data;
    logic half;
    longint y;
    longint defl;
    bit saturated;
  } ring_import_t;

  typedef struct {
    int side;
    int layer;
    longint cycle;
    int status;
  } ring_close_t;

  typedef struct {
    int tid;
    int sector;
    int link;
    int index;
  } ring_hit_t;

  class ring_sector;
    bit processed;
    tt_xchg_port_t port[$];
    ring_beat_t beats[SIDES][MAX_LAYERS][$];
    bit cut[string];  // "side link index reason"
    ring_import_t imports[$];
    ring_close_t closes[$];
    int status[4];  // lower, upper, xchg_error, ceded
    tt_xchg_output out[SIDES];
  endclass

  class ring_event;
    int unsigned evnum;
    longint pretrigger;
    ring_sector sectors[$];
    int tids[$];
    string owners[$];
    ring_hit_t hits[$];
  endclass

  class lane_case;
    string name;
    int side;
    int layer;
    int deadline;
    int coefficients[4];  // A, B, K, C
    int unsigned await_evnum[$];
    longint await_pretrigger[$];
    tt_xchg_beat_t beats[$];
    longint cycles[$];
    tt_xchg_closed_t closes[$];
    int close_bits[$];  // status bits that each close alone gives the side
    tt_xchg_import_t imports[$];
    int unsigned counters[$];
  endclass

  int layers;
  int segs_per_link;
  int build_events;
  tt_xchg_config cfg[Sectors];
  ring_event events[$];
  int unsigned expected_counters[Sectors][SIDES][XCHG_SIDE_COUNTERS];
  lane_case lanes[$];

  int errors = 0;
  int compared_beats = 0;
  int compared_imports = 0;
  int compared_closes = 0;
  int compared_tracks = 0;

  function automatic void mismatch(string what);
    errors++;
    if (errors <= ReportLimit) $display("MISMATCH: %s", what);
  endfunction

  // READER
  function automatic bit load(string path);
    int fd = $fopen(path, "r");
    string line;
    string key;
    int config_sector = -1;
    ring_event event_item;
    ring_sector sector_item;
    lane_case lane;
    if (fd == 0) begin
      $display("ERROR: cannot open case file %s", path);
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      int a, b, c, d;
      string  text;
      longint cycle;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "build": void'($sscanf(line, "build %d %d %d", layers, segs_per_link, build_events));
        "sectors": begin
          void'($sscanf(line, "sectors %d", a));
          if (a != Sectors) begin
            $display("ERROR: the case has %0d sectors", a);
            return 0;
          end
          foreach (cfg[s]) cfg[s] = new(layers);
        end
        "config": void'($sscanf(line, "config %d", config_sector));
        "apb": begin
          void'($sscanf(line, "apb %h %h", a, b));
          foreach (cfg[s]) if (config_sector < 0 || config_sector == s) cfg[s].write(a, b);
        end
        "event": begin
          event_item = new();
          void'($sscanf(line, "event %d %d", event_item.evnum, event_item.pretrigger));
          events.push_back(event_item);
        end
        "sector": begin
          sector_item = new();
          void'($sscanf(line, "sector %d %d", a, b));
          sector_item.processed = b[0];
          event_item.sectors.push_back(sector_item);
        end
        "w": begin
          tt_xchg_port_t item;
          void'($sscanf(line, "w %d %h %d %d", item.link, item.data, a, item.cycle));
          item.parity = a[0];
          sector_item.port.push_back(item);
        end
        "x": begin
          ring_beat_t beat;
          void'($sscanf(
              line, "x %d %d %s %h %d %d %d", a, b, beat.kind, beat.data, c, d, beat.cycle
          ));
          beat.half   = c[0];
          beat.parity = d[0];
          sector_item.beats[a][b].push_back(beat);
        end
        "cut": begin
          void'($sscanf(line, "cut %d %d %d %s", a, b, c, text));
          sector_item.cut[$sformatf("%0d %0d %0d %s", a, b, c, text)] = 1;
        end
        "import": begin
          if (lane == null) begin
            ring_import_t item;
            void'($sscanf(
                line,
                "import %d %d %d %h %d %d %d %d",
                item.side,
                item.layer,
                item.index,
                item.data,
                a,
                item.y,
                item.defl,
                b
            ));
            item.half = a[0];
            item.saturated = b[0];
            sector_item.imports.push_back(item);
          end else begin
            tt_xchg_import_t item;
            void'($sscanf(
                line,
                "import %d %d %h %d %d %d %d",
                item.evnum,
                item.index,
                item.data,
                a,
                item.y,
                item.defl,
                b
            ));
            item.half = a[0];
            item.saturated = b[0];
            lane.imports.push_back(item);
          end
        end
        "close": begin
          if (lane == null) begin
            ring_close_t item;
            void'($sscanf(
                line, "close %d %d %d %d", item.side, item.layer, item.cycle, item.status
            ));
            sector_item.closes.push_back(item);
          end else begin
            tt_xchg_closed_t item;
            void'($sscanf(line, "close %d %d %d %d", item.evnum, item.cycle, a, b));
            item.status = $bits(tt_xchg_close_t)'(a);
            lane.closes.push_back(item);
            lane.close_bits.push_back(b);
          end
        end
        "status":
        void'($sscanf(
            line,
            "status %d %d %d %d",
            sector_item.status[0],
            sector_item.status[1],
            sector_item.status[2],
            sector_item.status[3]
        ));
        "truth": begin
          void'($sscanf(line, "truth %d %s %s %s %d %s", a, text, text, text, b, text));
          event_item.tids.push_back(a);
          event_item.owners.push_back(text);
        end
        "hit": begin
          ring_hit_t hit;
          void'($sscanf(line, "hit %d %d %d %d", hit.tid, hit.sector, hit.link, hit.index));
          event_item.hits.push_back(hit);
        end
        "end": sector_item = null;
        "counters": begin
          if (lane == null) begin
            int values[16];
            void'($sscanf(
                line,
                "counters %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                a,
                b,
                values[0],
                values[1],
                values[2],
                values[3],
                values[4],
                values[5],
                values[6],
                values[7],
                values[8],
                values[9],
                values[10],
                values[11],
                values[12],
                values[13],
                values[14]
            ));
            for (int n = 0; n < XCHG_SIDE_COUNTERS; n++) expected_counters[a][b][n] = values[n];
          end else begin
            int values[16];
            void'($sscanf(
                line,
                "counters %d %d %d %d %d %d %d %d %d %d %d %d",
                values[0],
                values[1],
                values[2],
                values[3],
                values[4],
                values[5],
                values[6],
                values[7],
                values[8],
                values[9],
                values[10],
                values[11]
            ));
            for (int n = 0; n < XCNT_SENT; n++) lane.counters.push_back(values[n]);
            lane.counters.push_back(values[11]);
          end
        end
        "lane": begin
          lane = new();
          void'($sscanf(
              line,
              "lane %s %d %d %d %d %d %d %d",
              lane.name,
              lane.side,
              lane.layer,
              lane.deadline,
              lane.coefficients[0],
              lane.coefficients[1],
              lane.coefficients[2],
              lane.coefficients[3]
          ));
        end
        "await": begin
          void'($sscanf(line, "await %d %d", a, cycle));
          lane.await_evnum.push_back(a);
          lane.await_pretrigger.push_back(cycle);
        end
        "b": begin
          tt_xchg_beat_t beat;
          void'($sscanf(line, "b %d %h %d %d", cycle, beat.data, a, b));
          beat.half   = a[0];
          beat.parity = b[0];
          lane.beats.push_back(beat);
          lane.cycles.push_back(cycle);
        end
        "endlane": begin
          lanes.push_back(lane);
          lane = null;
        end
        default: begin
          $display("ERROR: unknown case line: %s", line);
          return 0;
        end
      endcase
    end
    $fclose(fd);
    return 1;
  endfunction

  // SENDING
  function automatic void check_sending();
    foreach (events[e])
    foreach (events[e].sectors[s]) begin
      ring_sector item = events[e].sectors[s];
      longint closed = last_close(cfg[s], item.port);
      bit cut[string];
      for (int side = 0; side < SIDES; side++) begin
        tt_xchg_output out = send(
            cfg[s],
            segs_per_link,
            side,
            events[e].evnum,
            item.processed,
            events[e].pretrigger,
            closed,
            item.port
        );
        item.out[side] = out;
        foreach (out.cut[n])
        cut[$sformatf("%0d %0d %0d %s", side, out.cut[n].link, out.cut[n].index,
                      out.cut[n].deadline?"d" : "t")] = 1;
        for (int layer = 0; layer < layers; layer++) begin
          string where = $sformatf(
              "event %0d sector %0d side %0d layer %0d", events[e].evnum, s, side, layer
          );
          if (out.lanes[layer].size() != item.beats[side][layer].size()) begin
            mismatch($sformatf(
                     "%s: %0d beats, the case has %0d",
                     where,
                     out.lanes[layer].size(),
                     item.beats[side][layer].size()
                     ));
            continue;
          end
          foreach (out.lanes[layer][n]) begin
            tt_xchg_beat_t got = out.lanes[layer][n];
            ring_beat_t want = item.beats[side][layer][n];
            compared_beats++;
            if (got.data !== want.data || got.half !== want.half || got.parity !== want.parity)
              mismatch($sformatf(
                       "%s beat %0d: %08h half %0d parity %0d, the case has %08h %0d %0d",
                       where,
                       n,
                       got.data,
                       got.half,
                       got.parity,
                       want.data,
                       want.half,
                       want.parity
                       ));
            if (want.cycle > got.latest)
              mismatch($sformatf(
                       "%s beat %0d leaves in cycle %0d, after the bound %0d",
                       where,
                       n,
                       want.cycle,
                       got.latest
                       ));
          end
        end
        expected_counters[s][side][XCNT_SENT] -= out.sent;
        expected_counters[s][side][XCNT_LEFT_TRUNCATED] -= out.left_truncated;
        expected_counters[s][side][XCNT_LEFT_DEADLINE] -= out.left_deadline;
      end
      if (cut != item.cut)
        mismatch($sformatf(
                 "event %0d sector %0d: %0d words left out, the case has %0d",
                 events[e].evnum,
                 s,
                 cut.size(),
                 item.cut.size()
                 ));
    end
  endfunction

  // RECEIVING
  function automatic void check_receiving();
    tt_xchg_closed_t closes[int unsigned][Sectors][SIDES][$];
    for (int s = 0; s < Sectors; s++)
    for (int side = 0; side < SIDES; side++) begin
      int neighbour = side == SIDE_LOWER ? s - 1 : s + 1;
      if (neighbour < 0 || neighbour >= Sectors) continue;
      for (int layer = 0; layer < layers; layer++) begin
        tt_xchg_lane lane = new(cfg[s], side, layer);
        tt_xchg_beat_t beats[$];
        longint cycles[$];
        int taken[int unsigned];
        foreach (events[e]) begin
          tt_xchg_beat_t sent[$] = events[e].sectors[neighbour].out[1-side].lanes[layer];
          ring_beat_t timed[$] = events[e].sectors[neighbour].beats[1-side][layer];
          if (events[e].sectors[s].processed && cfg[s].input_enabled(side))
            lane.await_event(events[e].evnum, events[e].pretrigger, build_events);
          foreach (sent[n]) begin
            beats.push_back(sent[n]);
            cycles.push_back(n < timed.size() ? timed[n].cycle : cycles[cycles.size()-1] + 1);
          end
        end
        lane.run(beats, cycles);
        for (int n = 0; n < XCNT_SENT; n++) expected_counters[s][side][n] -= lane.counters[n];
        expected_counters[s][side][XCNT_MISMATCH] -= lane.counters[XCNT_MISMATCH];

        foreach (lane.closed[n]) closes[lane.closed[n].evnum][s][side].push_back(lane.closed[n]);
        foreach (events[e]) begin
          ring_sector item = events[e].sectors[s];
          tt_xchg_import_t got[$];
          ring_import_t want[$];
          tt_xchg_closed_t closed[$];
          ring_close_t wanted[$];
          string where = $sformatf(
              "event %0d sector %0d side %0d layer %0d", events[e].evnum, s, side, layer
          );
          foreach (lane.imports[n])
          if (lane.imports[n].evnum == events[e].evnum) got.push_back(lane.imports[n]);
          foreach (item.imports[n])
          if (item.imports[n].side == side && item.imports[n].layer == layer)
            want.push_back(item.imports[n]);
          if (got.size() != want.size())
            mismatch($sformatf("%s: %0d imports, the case has %0d", where, got.size(), want.size()
                     ));
          else
            foreach (got[n]) begin
              compared_imports++;
              if (got[n].index != want[n].index || got[n].data !== want[n].data ||
                  got[n].half !== want[n].half || got[n].y != want[n].y ||
                  got[n].defl != want[n].defl || got[n].saturated != want[n].saturated)
                mismatch($sformatf(
                         "%s import %0d: %08h y %0d defl %0d sat %0d, expected %08h %0d %0d %0d",
                         where,
                         got[n].index,
                         got[n].data,
                         got[n].y,
                         got[n].defl,
                         got[n].saturated,
                         want[n].data,
                         want[n].y,
                         want[n].defl,
                         want[n].saturated
                         ));
            end

          foreach (lane.closed[n])
          if (lane.closed[n].evnum == events[e].evnum) closed.push_back(lane.closed[n]);
          foreach (item.closes[n])
          if (item.closes[n].side == side && item.closes[n].layer == layer)
            wanted.push_back(item.closes[n]);
          if (closed.size() != wanted.size())
            mismatch($sformatf(
                     "%s: %0d closes, the case has %0d", where, closed.size(), wanted.size()));
          else
            foreach (closed[n]) begin
              compared_closes++;
              if (closed[n].cycle != wanted[n].cycle || int'(closed[n].status) != wanted[n].status)
                mismatch($sformatf(
                         "%s: closed in cycle %0d with %03h, the case has %0d with %03h",
                         where,
                         closed[n].cycle,
                         closed[n].status,
                         wanted[n].cycle,
                         wanted[n].status
                         ));
            end
        end
      end
    end

    // Side status and the error flag of every event
    foreach (events[e])
    foreach (events[e].sectors[s]) begin
      ring_sector item = events[e].sectors[s];
      logic [6:0] bits[SIDES];
      bit error;
      for (int side = 0; side < SIDES; side++) begin
        tt_xchg_closed_t none[$];
        if (closes.exists(events[e].evnum))
          bits[side] = side_status(
              cfg[s], side, item.processed, closes[events[e].evnum][s][side], item.out[side]
          );
        else bits[side] = side_status(cfg[s], side, item.processed, none, item.out[side]);
      end
      error = xchg_error(item.processed, bits[0], bits[1], 0);
      if (int'(bits[0]) != item.status[0] || int'(bits[1]) != item.status[1] ||
          int'(error) != item.status[2])
        mismatch($sformatf(
                 "event %0d sector %0d: status %02h %02h error %0d, the case has %02h %02h %0d",
                 events[e].evnum,
                 s,
                 bits[0],
                 bits[1],
                 error,
                 item.status[0],
                 item.status[1],
                 item.status[2]
                 ));
    end

    for (int s = 0; s < Sectors; s++)
    for (int side = 0; side < SIDES; side++)
    for (int n = 0; n < XCHG_SIDE_COUNTERS; n++)
    if (expected_counters[s][side][n] != 0)
      mismatch($sformatf(
               "sector %0d side %0d: exchange counter %0d is off by %0d",
               s,
               side,
               n,
               int'(expected_counters[s][side][n])
               ));
  endfunction

  // OWNERSHIP
  // Position of a word among the data beats of a lane, which is its import index.
  function automatic int beat_number(tt_xchg_output out, int layer, int link, int index);
    int number = 0;
    foreach (out.lanes[layer][n]) begin
      if (out.lanes[layer][n].link < 0) continue;
      if (out.lanes[layer][n].link == link && out.lanes[layer][n].index == index) return number;
      number++;
    end
    return -1;
  endfunction

  function automatic void check_ownership();
    foreach (events[e]) begin
      ring_event item = events[e];
      string owners[int];
      for (int s = 0; s < Sectors; s++) begin
        ring_sector sector_item = item.sectors[s];
        tt_xchg_survivor_t survivors[$];
        int survivor_tid[$];
        bit kept[$];
        int ceded;
        if (!sector_item.processed) continue;
        foreach (item.tids[t]) begin
          tt_xchg_survivor_t survivor;
          survivor.mask = 0;
          foreach (survivor.source[i]) survivor.source[i] = 0;
          foreach (item.hits[h]) begin
            ring_hit_t hit = item.hits[h];
            int layer = hit.link / 2;
            int side;
            int number;
            bit seen = 0;
            if (hit.tid != item.tids[t]) continue;
            if (hit.sector == s) begin
              bit withheld = 0;
              for (int way = 0; way < SIDES; way++)
              foreach (sector_item.out[way].cut[n])
              if (sector_item.out[way].cut[n].link == hit.link &&
                  sector_item.out[way].cut[n].index == hit.index)
                withheld = 1;
              if (withheld) continue;
              survivor.mask |= 1 << layer;
              survivor.source[layer] = hit.link % 2;
              continue;
            end
            if (hit.sector == s - 1) side = SIDE_LOWER;
            else if (hit.sector == s + 1) side = SIDE_UPPER;
            else continue;
            number = beat_number(item.sectors[hit.sector].out[1-side], layer, hit.link, hit.index);
            if (number < 0) continue;
            foreach (sector_item.imports[n])
            if (sector_item.imports[n].side == side && sector_item.imports[n].layer == layer &&
                sector_item.imports[n].index == number)
              seen = 1;
            if (!seen) continue;
            survivor.mask |= 1 << layer;
            survivor.source[layer] = side == SIDE_LOWER ? SOURCE_LOWER : SOURCE_UPPER;
          end
          if (popcount(survivor.mask) < 4) continue;
          survivors.push_back(survivor);
          survivor_tid.push_back(item.tids[t]);
        end
        ceded = cede(survivors, kept);
        foreach (kept[n])
        if (kept[n])
          owners[survivor_tid[n]] = owners.exists(
              survivor_tid[n]
          ) ? $sformatf(
              "%s,%0d", owners[survivor_tid[n]], s
          ) : $sformatf(
              "%0d", s
          );
        if (ceded != sector_item.status[3])
          mismatch($sformatf(
                   "event %0d sector %0d cedes %0d truth tracks, the case has %0d",
                   item.evnum,
                   s,
                   ceded,
                   sector_item.status[3]
                   ));
      end
      foreach (item.tids[t]) begin
        string got = owners.exists(item.tids[t]) ? owners[item.tids[t]] : "-";
        compared_tracks++;
        if (got != item.owners[t])
          mismatch($sformatf(
                   "event %0d track %0d is kept by %s, the case has %s",
                   item.evnum,
                   item.tids[t],
                   got,
                   item.owners[t]
                   ));
      end
    end
  endfunction

  // RECEIVER LANE CASES
  function automatic void check_lanes();
    foreach (lanes[l]) begin
      lane_case item = lanes[l];
      tt_xchg_config lane_cfg = new(layers);
      tt_xchg_lane lane;
      int unsigned offset = ADDR_XFORM_OFS + 64 * item.side + 8 * item.layer;
      int unsigned multiply = ADDR_XFORM_MUL + 64 * item.side + 8 * item.layer;
      lane_cfg.write(ADDR_XCHG_ENABLE, 1 << item.side);
      lane_cfg.write(ADDR_XCHG_DEADLINE, item.deadline);
      lane_cfg.write(offset,
                     (item.coefficients[0] & 32'h3FFF) | (item.coefficients[3] & 32'hFF) << 16);
      lane_cfg.write(multiply, (item.coefficients[1] & 32'hFFFF) | item.coefficients[2] << 16);
      lane = new(lane_cfg, item.side, item.layer);
      foreach (item.await_evnum[n])
      lane.await_event(item.await_evnum[n], item.await_pretrigger[n], build_events);
      lane.run(item.beats, item.cycles);

      if (lane.closed.size() != item.closes.size())
        mismatch($sformatf(
                 "lane %s: %0d closes, the case has %0d",
                 item.name,
                 lane.closed.size(),
                 item.closes.size()
                 ));
      else
        foreach (lane.closed[n]) begin
          tt_xchg_closed_t one[$] = '{lane.closed[n]};
          tt_xchg_output none = new();
          logic [6:0] bits = side_status(lane_cfg, item.side, 1, one, none);
          compared_closes++;
          if (int'(bits) != item.close_bits[n])
            mismatch($sformatf(
                     "lane %s: event %0d gives the side status %02h, the case has %02h",
                     item.name,
                     lane.closed[n].evnum,
                     bits,
                     item.close_bits[n]
                     ));
          if (lane.closed[n] != item.closes[n])
            mismatch($sformatf(
                     "lane %s: event %0d closed in cycle %0d with %03h, the case has %0d %0d %03h",
                     item.name,
                     lane.closed[n].evnum,
                     lane.closed[n].cycle,
                     lane.closed[n].status,
                     item.closes[n].evnum,
                     item.closes[n].cycle,
                     item.closes[n].status
                     ));
        end
      if (lane.imports.size() != item.imports.size())
        mismatch($sformatf(
                 "lane %s: %0d imports, the case has %0d",
                 item.name,
                 lane.imports.size(),
                 item.imports.size()
                 ));
      else
        foreach (lane.imports[n]) begin
          compared_imports++;
          if (lane.imports[n] != item.imports[n])
            mismatch($sformatf(
                     "lane %s import %0d: %08h y %0d defl %0d, the case has %08h %0d %0d",
                     item.name,
                     n,
                     lane.imports[n].data,
                     lane.imports[n].y,
                     lane.imports[n].defl,
                     item.imports[n].data,
                     item.imports[n].y,
                     item.imports[n].defl
                     ));
        end
      // The case lists receive counters 0 to 10, then 14
      foreach (item.counters[n]) begin
        int index = n < XCNT_SENT ? n : XCNT_MISMATCH;
        if (lane.counters[index] != item.counters[n])
          mismatch($sformatf(
                   "lane %s: counter %0d is %0d, the case has %0d",
                   item.name,
                   index,
                   lane.counters[index],
                   item.counters[n]
                   ));
      end
    end
  endfunction

  initial begin
    string path;
    if (!$value$plusargs("case=%s", path)) path = "dv/tests/cases/exchange_ring.txt";
    if (!load(path)) $fatal(1, "case file %s not loaded", path);
    if (events.size() == 0 || lanes.size() == 0 || layers == 0)
      $fatal(1, "case file %s holds no events or no lane cases", path);

    check_sending();
    check_receiving();
    check_ownership();
    check_lanes();

    $display(
        "%0d events, %0d beats, %0d imports, %0d lane closes, %0d truth tracks, %0d lane cases",
        events.size(), compared_beats, compared_imports, compared_closes, compared_tracks,
        lanes.size());
    if (errors != 0) $fatal(1, "%0d mismatches between the model and the case", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
