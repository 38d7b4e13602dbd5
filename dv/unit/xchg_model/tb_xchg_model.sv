// Check of the exchange functions of the reference model against the three-sector case.
module tb_xchg_model;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
  import tt_track_xchg_model_pkg::*;
  import tt_tb_pkg::tt_apb_write_t;

  localparam int Sectors = 3;
  localparam int ReportLimit = 20;
  localparam real EfficiencyPtMin = 3.0;
  localparam int EfficiencyLayersMin = 5;
  localparam int SharedMin = 4;
  localparam int ForeignMax = 1;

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
    tt_xchg_import_t received[SIDES][MAX_LAYERS][$];  // imports of the model's lanes
    tt_xchg_closed_t lane_closes[SIDES][$];
    tt_xchg_result tracked[2];  // exchange off, exchange on
    tt_xchg_config cfg;  // settings of the event, exchange on
    tt_xchg_config cfg_off;
  endclass

  class ring_event;
    int unsigned evnum;
    longint pretrigger;
    ring_sector sectors[$];
    ring_sector outer[2];  // neighbours below sector 0 and above the last sector, null without them
    int tids[$];
    string owners[$];
    real pts[$];
    int crossed[$];  // layers with a hit over the three sectors
    bit guaranteed[$];
    ring_hit_t hits[$];

    // Sectors -1 and Sectors are the outer neighbours
    function ring_sector sector(int number);
      if (number >= 0 && number < Sectors) return sectors[number];
      return outer[number < 0 ? 0 : 1];
    endfunction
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
  tt_xchg_config neighbour_cfg[2];
  tt_apb_write_t commit_writes[$];
  int commit_event = -1;  // event from which the scheduled commit of the case applies
  ring_event events[$];
  int unsigned expected_counters[Sectors][SIDES][XCHG_SIDE_COUNTERS];
  lane_case lanes[$];

  int collector = COLLECT_ARRIVAL;
  bit replay = 1;  // the collector of the case, so every output is compared with it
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
    int neighbour = -1;
    bit in_commit = 0;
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
          foreach (neighbour_cfg[n]) neighbour_cfg[n] = new(layers);
        end
        "config": begin
          void'($sscanf(line, "config %d", config_sector));
          neighbour = -1;
        end
        "neighbour": void'($sscanf(line, "neighbour %d", neighbour));
        "commit": begin
          void'($sscanf(line, "commit %d", commit_event));
          in_commit = 1;
        end
        "apb": begin
          void'($sscanf(line, "apb %h %h", a, b));
          if (in_commit) commit_writes.push_back('{a, b});
          else if (neighbour >= 0) neighbour_cfg[neighbour].write(a, b);
          else if (config_sector >= 0) cfg[config_sector].write(a, b);
          else begin
            foreach (cfg[s]) cfg[s].write(a, b);
            foreach (neighbour_cfg[n]) neighbour_cfg[n].write(a, b);
          end
        end
        "event": begin
          event_item = new();
          void'($sscanf(line, "event %d %d", event_item.evnum, event_item.pretrigger));
          events.push_back(event_item);
          in_commit = 0;
        end
        "outer": begin
          sector_item = new();
          void'($sscanf(line, "outer %d %d", a, b));
          sector_item.processed = b[0];
          event_item.outer[a] = sector_item;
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
          string charge;
          string phi;
          real pt;
          void'($sscanf(line, "truth %d %s %f %s %d %s %d", a, charge, pt, phi, b, text, c));
          event_item.tids.push_back(a);
          event_item.owners.push_back(text);
          event_item.pts.push_back(pt);
          event_item.crossed.push_back(b);
          event_item.guaranteed.push_back(c[0]);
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
  // An outer neighbour sends only on the side that faces the ring
  function automatic void check_neighbour(int e, int n);
    ring_sector item = events[e].outer[n];
    int facing = n == 0 ? SIDE_UPPER : SIDE_LOWER;
    bit cut[string];
    tt_xchg_output out = send(item.cfg, segs_per_link, facing, events[e].evnum, item.processed,
                              events[e].pretrigger, last_close(item.cfg, item.port), item.port);
    item.out[facing] = out;
    if (!replay) return;
    for (int layer = 0; layer < layers; layer++) begin
      string where = $sformatf("event %0d outer neighbour %0d layer %0d", events[e].evnum, n, layer);
      if (out.lanes[layer].size() != item.beats[facing][layer].size()) begin
        mismatch($sformatf("%s: %0d beats, the case has %0d", where, out.lanes[layer].size(),
                           item.beats[facing][layer].size()));
        continue;
      end
      foreach (out.lanes[layer][k]) begin
        tt_xchg_beat_t got = out.lanes[layer][k];
        ring_beat_t want = item.beats[facing][layer][k];
        compared_beats++;
        if (got.data !== want.data || got.half !== want.half || got.parity !== want.parity ||
            want.cycle > got.latest)
          mismatch($sformatf("%s beat %0d: %08h half %0d parity %0d bound %0d, the case has %08h %0d %0d in cycle %0d",
                             where, k, got.data, got.half, got.parity, got.latest, want.data, want.half,
                             want.parity, want.cycle));
      end
    end
    foreach (out.cut[k])
    cut[$sformatf("%0d %0d %0d %s", facing, out.cut[k].link, out.cut[k].index, out.cut[k].deadline ? "d" : "t")] = 1;
    if (cut != item.cut)
      mismatch($sformatf("event %0d outer neighbour %0d: %0d words left out, the case has %0d", events[e].evnum, n,
                         cut.size(), item.cut.size()));
  endfunction

  function automatic void check_sending();
    foreach (events[e]) begin
      foreach (events[e].outer[n])
      if (events[e].outer[n] != null) check_neighbour(e, n);
    end
    foreach (events[e])
    foreach (events[e].sectors[s]) begin
      ring_sector item = events[e].sectors[s];
      longint closed = last_close(item.cfg, item.port);
      bit cut[string];
      for (int side = 0; side < SIDES; side++) begin
        tt_xchg_output out = send(
            item.cfg,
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
        if (replay)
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
      if (replay && cut != item.cut)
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
      if (events[0].sector(neighbour) == null) continue;
      for (int layer = 0; layer < layers; layer++) begin
        tt_xchg_lane lane = new(cfg[s], side, layer);
        tt_xchg_beat_t beats[$];
        longint cycles[$];
        int taken[int unsigned];
        foreach (events[e]) begin
          tt_xchg_beat_t sent[$] = events[e].sector(neighbour).out[1-side].lanes[layer];
          ring_beat_t timed[$] = events[e].sector(neighbour).beats[1-side][layer];
          tt_xchg_config own = events[e].sectors[s].cfg;
          if (events[e].sectors[s].processed && own.input_enabled(side))
            lane.await_event(events[e].evnum, events[e].pretrigger, build_events, own.cfg_id());
          // Another collector sends its words after the deadline, well before the lane timeout
          foreach (sent[n]) begin
            beats.push_back(sent[n]);
            if (replay) cycles.push_back(n < timed.size() ? timed[n].cycle : cycles[cycles.size()-1] + 1);
            else if (n == 0) cycles.push_back(events[e].pretrigger + 3);
            else cycles.push_back(events[e].pretrigger + events[e].sector(neighbour).cfg.deadline() + n);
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
          item.received[side][layer] = got;
          foreach (lane.closed[n])
          if (lane.closed[n].evnum == events[e].evnum) closed.push_back(lane.closed[n]);
          foreach (closed[n]) item.lane_closes[side].push_back(closed[n]);
          if (!replay) continue;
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
    if (!replay) return;
    foreach (events[e])
    foreach (events[e].sectors[s]) begin
      ring_sector item = events[e].sectors[s];
      logic [6:0] bits[SIDES];
      bit error;
      for (int side = 0; side < SIDES; side++) begin
        tt_xchg_closed_t none[$];
        if (closes.exists(events[e].evnum))
          bits[side] = side_status(
              item.cfg, side, item.processed, closes[events[e].evnum][s][side], item.out[side]
          );
        else bits[side] = side_status(item.cfg, side, item.processed, none, item.out[side]);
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
    if (!replay) return;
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
          survivor.behind = 0;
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
            if (item.sector(hit.sector) == null) continue;
            number = beat_number(item.sector(hit.sector).out[1-side], layer, hit.link, hit.index);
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

  // TRACKING WITH IMPORTS
  localparam int ModeOff = 0;
  localparam int ModeOn = 1;

  tt_track_xchg_model block_models[2][Sectors];
  int compared_records = 0;

  function automatic int global_key(int sector, int link, int index);
    return (sector * MAX_LINKS + link) * 1024 + index;
  endfunction

  function automatic string key_name(int key);
    return $sformatf("%0d/%0d:%0d", key / (MAX_LINKS * 1024), (key / 1024) % MAX_LINKS, key % 1024);
  endfunction

  // Word that a stream segment of sector s stands for, -1 when no such word was sent
  function automatic int segment_origin(ring_event item, int s, int layer, int source, int index);
    int neighbour;
    int way;
    int number = 0;
    tt_xchg_output out;
    if (source < SOURCE_LOWER) return global_key(s, 2 * layer + source, index);
    neighbour = source == SOURCE_LOWER ? s - 1 : s + 1;
    way = source == SOURCE_LOWER ? SIDE_UPPER : SIDE_LOWER;
    if (item.sector(neighbour) == null) return -1;
    out = item.sector(neighbour).out[way];
    foreach (out.lanes[layer][b]) begin
      tt_xchg_beat_t beat = out.lanes[layer][b];
      if (beat.link < 0) continue;
      if (number == index) return global_key(neighbour, beat.link, beat.index);
      number++;
    end
    return -1;
  endfunction

  function automatic void track_keys(ring_event item, int s, tt_candidate_t c, output int keys[$]);
    keys.delete();
    for (int i = 0; i < layers; i++)
    if (c.mask[i]) keys.push_back(segment_origin(item, s, i, c.half[i], c.index[i]));
  endfunction

  function automatic void truth_keys(ring_event item, int tid, output int keys[$]);
    keys.delete();
    foreach (item.hits[h])
    if (item.hits[h].tid == tid)
      keys.push_back(global_key(item.hits[h].sector, item.hits[h].link, item.hits[h].index));
  endfunction

  function automatic bit holds(int keys[$], int key);
    foreach (keys[n]) if (keys[n] == key) return 1;
    return 0;
  endfunction

  // A track matches a truth track when it holds SharedMin of its segments and at most ForeignMax
  // others, as in the physics check of the top-level cases.
  function automatic bit same_track(int truth[$], int keys[$]);
    int shared = 0;
    foreach (keys[n]) if (holds(truth, keys[n])) shared++;
    return shared >= shared_min() && keys.size() - shared <= ForeignMax;
  endfunction

  // At four layers a track may cross every layer and still lose one hit, so it counts on all four
  // layers and is found with three of its hits, as in the ring test.
  function automatic int shared_min();
    return layers < EfficiencyLayersMin ? SharedMin - 1 : SharedMin;
  endfunction

  function automatic int efficiency_layers();
    return layers < EfficiencyLayersMin ? layers : EfficiencyLayersMin;
  endfunction

  // Whether sector s keeps a track of the truth track, or with kept_only clear, has a survivor
  function automatic bit reports(ring_event item, int mode, int s, int truth[$], bit kept_only);
    tt_xchg_result x = item.sectors[s].tracked[mode];
    foreach (x.found[n]) begin
      int keys[$];
      if (kept_only ? !x.kept[n] : !x.survives[n]) continue;
      track_keys(item, s, x.found[n], keys);
      if (same_track(truth, keys)) return 1;
    end
    return 0;
  endfunction

  // Candidate of sector s that holds most of the truth track's segments, with its fate
  function automatic string best_candidate(ring_event item, int mode, int s, int truth[$]);
    tt_xchg_result x = item.sectors[s].tracked[mode];
    int best = -1;
    int best_shared = 0;
    int best_foreign = 0;
    foreach (x.found[n]) begin
      int keys[$];
      int shared = 0;
      track_keys(item, s, x.found[n], keys);
      foreach (keys[k]) if (holds(truth, keys[k])) shared++;
      if (shared > best_shared || (shared == best_shared && shared > 0 &&
                                   keys.size() - shared < best_foreign)) begin
        best = n;
        best_shared = shared;
        best_foreign = keys.size() - shared;
      end
    end
    if (best < 0) return "";
    if (!x.survives[best])
      foreach (x.found[n])
      if (n != best &&
          tt_track_xchg_model::rank_before(x.found[n], x.positions[n], x.found[best],
                                           x.positions[best]) &&
          tt_model::shares(x.found[n], x.found[best], layers))
        return $sformatf(" sector %0d removed %0d+%0d by a %0d-layer candidate of lane %0d channel %0d that is %s",
                         s, best_shared, best_foreign, popcount(x.found[n].mask), x.found[n].lane,
                         x.found[n].channel, fate_name(x, n));
    return $sformatf(" sector %0d %s %0d+%0d", s, fate_name(x, best), best_shared, best_foreign);
  endfunction

  function automatic string fate_name(tt_xchg_result x, int n);
    string name = "removed";
    if (x.kept[n]) name = "kept";
    else if (x.survives[n]) name = "ceded";
    return name;
  endfunction

  function automatic void run_blocks();
    for (int s = 0; s < Sectors; s++)
      for (int mode = 0; mode < 2; mode++) block_models[mode][s] = new(layers, segs_per_link);

    foreach (events[e])
    foreach (events[e].sectors[s]) begin
      ring_sector item = events[e].sectors[s];
      tt_event_input ev = new();
      ev.evnum = events[e].evnum;
      ev.processed = item.processed;
      ev.slotted = 1;
      ev.late_commit = 0;
      for (int j = 0; j < MAX_LINKS; j++) ev.timer_close[j] = 0;
      foreach (item.port[n]) begin
        ev.words[item.port[n].link].push_back(item.port[n].data);
        ev.parity[item.port[n].link].push_back(item.port[n].parity);
      end
      for (int mode = 0; mode < 2; mode++) begin
        tt_xchg_event xev = new();
        ev.cfg = mode == ModeOn ? item.cfg : item.cfg_off;
        if (mode == ModeOn) begin
          xev.out = item.out;
          xev.imports = item.received;
          xev.closes = item.lane_closes;
        end
        item.tracked[mode] = block_models[mode][s].run_exchange(ev, xev);
      end

      // Flag and trailer status against the case, record kind and source against the reference
      if (replay && (int'(item.tracked[ModeOn].contrib[CONTRIB_XCHG_ERROR]) != item.status[2] ||
                     int'(item.tracked[ModeOn].daq_trailer[54:48]) != item.status[0] ||
                     int'(item.tracked[ModeOn].daq_trailer[61:55]) != item.status[1]))
        mismatch($sformatf(
                 "event %0d sector %0d: contribution %016h trailer %016h, the case has status %0d %0d %0d",
                 ev.evnum,
                 s,
                 item.tracked[ModeOn].contrib,
                 item.tracked[ModeOn].daq_trailer,
                 item.status[0],
                 item.status[1],
                 item.status[2]
                 ));
      for (int mode = 0; mode < 2; mode++) begin
        tt_xchg_result x = item.tracked[mode];
        int record = 0;
        foreach (x.found[n]) begin
          int source = x.found[n].reference.half;
          logic [63:0] rec;
          if (!x.kept[n]) continue;
          rec = x.records[record];
          record++;
          compared_records++;
          if (rec[63:62] != (source < SOURCE_LOWER ? 2'b01 : 2'b00) || rec[21] != source[0] ||
              int'(rec[20:14]) != x.found[n].reference.index)
            mismatch($sformatf("event %0d sector %0d: record %016h for a reference of source %0d",
                               ev.evnum, s, rec, source));
          if (mode == ModeOff && source >= SOURCE_LOWER)
            mismatch($sformatf("event %0d sector %0d: import reference with the exchange off",
                               ev.evnum, s));
        end
        if (record != x.records.size() || x.contrib[63:56] != 8'(record > 255 ? 255 : record))
          mismatch($sformatf("event %0d sector %0d: %0d records for %0d kept tracks", ev.evnum, s,
                             x.records.size(), record));
      end
    end
  endfunction

  // EFFICIENCY
  function automatic void efficiency(int mode);
    int eligible = 0;
    int found = 0;
    int ceded = 0;
    string name = mode == ModeOn ? "exchange on" : "exchange off";
    foreach (events[e]) begin
      foreach (events[e].sectors[s]) ceded += events[e].sectors[s].tracked[mode].ceded;
      foreach (events[e].tids[t]) begin
        int truth[$];
        bit seen = 0;
        string where = "";
        if (events[e].pts[t] < EfficiencyPtMin || events[e].crossed[t] < efficiency_layers())
          continue;
        eligible++;
        truth_keys(events[e], events[e].tids[t], truth);
        for (int s = 0; s < Sectors; s++) if (reports(events[e], mode, s, truth, 1)) seen = 1;
        if (seen) begin
          found++;
          continue;
        end
        foreach (truth[n]) where = {where, " ", key_name(truth[n])};
        where = {where, ", best"};
        for (int s = 0; s < Sectors; s++) where = {where, best_candidate(events[e], mode, s, truth)};
        $display("  MISS %s: event %0d track %0d pt %.3f layers %0d, hits%s", name, events[e].evnum,
                 events[e].tids[t], events[e].pts[t], events[e].crossed[t], where);
      end
    end
    $display("efficiency %s: %0d of %0d truth tracks with pt >= %.1f GeV/c on >= %0d layers = %.2f%%, %0d ceded tracks",
             name, found, eligible, EfficiencyPtMin, efficiency_layers(),
             eligible == 0 ? 0.0 : 100.0 * found / eligible, ceded);
  endfunction

  // EXACTLY ONCE
  // Words of the two bands at the boundary between sectors low and low + 1
  function automatic void band_keys(ring_event item, int low, output int keys[$]);
    keys.delete();
    for (int layer = 0; layer < layers; layer++) begin
      foreach (item.sectors[low].out[SIDE_UPPER].lanes[layer][b])
      if (item.sectors[low].out[SIDE_UPPER].lanes[layer][b].link >= 0)
        keys.push_back(global_key(low, item.sectors[low].out[SIDE_UPPER].lanes[layer][b].link,
                                  item.sectors[low].out[SIDE_UPPER].lanes[layer][b].index));
      foreach (item.sectors[low+1].out[SIDE_LOWER].lanes[layer][b])
      if (item.sectors[low+1].out[SIDE_LOWER].lanes[layer][b].link >= 0)
        keys.push_back(global_key(low + 1, item.sectors[low+1].out[SIDE_LOWER].lanes[layer][b].link,
                                  item.sectors[low+1].out[SIDE_LOWER].lanes[layer][b].index));
    end
  endfunction

  function automatic bit saturated_hit(ring_sector item, tt_candidate_t c);
    for (int i = 0; i < layers; i++) begin
      int side;
      if (!c.mask[i] || c.half[i] < SOURCE_LOWER) continue;
      side = c.half[i] == SOURCE_LOWER ? SIDE_LOWER : SIDE_UPPER;
      foreach (item.received[side][i][n])
      if (item.received[side][i][n].index == c.index[i] && item.received[side][i][n].saturated)
        return 1;
    end
    return 0;
  endfunction

  // Candidates of either block that share a segment with the truth track, and whether all of their
  // hits lie in the two bands with no saturated transform
  function automatic bit sharing_candidates(ring_event item, int low, int truth[$], int band[$],
                                            output int references[$]);
    bit in_bands = 1;
    references.delete();
    for (int s = low; s <= low + 1; s++) begin
      tt_xchg_result x = item.sectors[s].tracked[ModeOn];
      foreach (x.found[n]) begin
        int keys[$];
        int key;
        bit sharing = 0;
        track_keys(item, s, x.found[n], keys);
        foreach (keys[k]) if (holds(truth, keys[k])) sharing = 1;
        if (!sharing) continue;
        foreach (keys[k]) if (!holds(band, keys[k])) in_bands = 0;
        if (saturated_hit(item.sectors[s], x.found[n])) in_bands = 0;
        key = segment_origin(item, s, x.found[n].reference.layer, x.found[n].reference.half,
                             x.found[n].reference.index);
        if (!holds(references, key)) references.push_back(key);
      end
    end
    foreach (truth[n]) if (!holds(references, truth[n])) references.push_back(truth[n]);
    return in_bands;
  endfunction

  // Stream place of a word in one block, -1 when the block does not track it
  function automatic int stream_place(ring_event item, int s, int channel, int key);
    int layer = ((key / 1024) % MAX_LINKS) / 2;
    tt_xchg_result x = item.sectors[s].tracked[ModeOn];
    foreach (x.stream[channel][layer][m]) begin
      tt_entry_t e = x.stream[channel][layer][m].segment;
      if (segment_origin(item, s, layer, e.half, e.index) == key) return m;
    end
    return -1;
  endfunction

  // Hit that a reference selects on one layer in one block, with the first two window entries
  function automatic int window_hit(ring_event item, int s, int channel, int ref_layer, int place,
                                    int layer, output int entries[$]);
    tt_xchg_result x = item.sectors[s].tracked[ModeOn];
    tt_entry_t rf = x.stream[channel][ref_layer][place].segment;
    int members[$];
    bit alpha_ok[$];
    int hit = -1;
    entries.delete();
    block_models[ModeOn][s].window(item.sectors[s].cfg, x.stream[channel][layer], rf, layer, members, alpha_ok);
    for (int k = 0; k < members.size() && k < 2; k++) begin
      tt_entry_t e = x.stream[channel][layer][members[k]].segment;
      int key = segment_origin(item, s, layer, e.half, e.index);
      entries.push_back(key);
      if (alpha_ok[k] && hit < 0) hit = key;
    end
    return hit;
  endfunction

  typedef enum int {
    FRAMES_AGREE,
    FRAMES_DIFFER,
    FRAMES_DIFFER_ONE_SECTOR,  // only between segments of one sector
    FRAMES_OUTSIDE  // a window entry that one block does not track
  } frames_e;

  // Whether a reference of the truth track's candidates selects a different hit in the two frames
  function automatic frames_e compare_frames(ring_event item, int low, int references[$],
                                             int band[$], output string detail);
    frames_e verdict = FRAMES_AGREE;
    detail = "";
    foreach (references[r])
    for (int c = 0; c < CHANNELS; c++) begin
      int rf = references[r];
      int places[2];
      int ref_layer = ((rf / 1024) % MAX_LINKS) / 2;
      for (int b = 0; b < 2; b++) places[b] = stream_place(item, low + b, c, rf);
      if (places[0] < 0 && places[1] < 0) continue;
      if (places[0] < 0 || places[1] < 0) begin
        if (verdict == FRAMES_AGREE) verdict = FRAMES_OUTSIDE;
        continue;
      end
      foreach (block_models[ModeOn][low].lanes[l]) begin
        if (block_models[ModeOn][low].lanes[l] != ref_layer) continue;
        for (int i = 0; i < layers; i++) begin
          int entries[2][$];
          int hits[2];
          bit known = 1;
          bit crossing = 0;
          if (i == ref_layer) continue;
          for (int b = 0; b < 2; b++) hits[b] = window_hit(item, low + b, c, ref_layer, places[b], i, entries[b]);
          if (hits[0] == hits[1]) continue;
          for (int b = 0; b < 2; b++)
          foreach (entries[b][k]) begin
            if (!holds(band, entries[b][k])) known = 0;
            if (entries[b][k] / (MAX_LINKS * 1024) != rf / (MAX_LINKS * 1024)) crossing = 1;
          end
          if (!known) begin
            if (verdict == FRAMES_AGREE) verdict = FRAMES_OUTSIDE;
            continue;
          end
          if (crossing) verdict = FRAMES_DIFFER;
          else if (verdict != FRAMES_DIFFER) verdict = FRAMES_DIFFER_ONE_SECTOR;
          detail = $sformatf("%s reference %s channel %0d layer %0d: hit %s in sector %0d, %s in sector %0d;",
                             detail, key_name(rf), c, i, hits[0] < 0 ? "none" : key_name(hits[0]), low,
                             hits[1] < 0 ? "none" : key_name(hits[1]), low + 1);
        end
      end
    end
    return verdict;
  endfunction

  // Every hit of a boundary track in the band that faces the other sector, as the case marks it
  function automatic bit hits_in_bands(ring_event item, int tid, int low, bit as_cut = 1);
    foreach (item.hits[h]) begin
      int count = 0;
      bit in_band = 0;
      if (item.hits[h].tid != tid) continue;
      foreach (item.sectors[item.hits[h].sector].port[n]) begin
        tt_xchg_port_t word = item.sectors[item.hits[h].sector].port[n];
        logic [1:0] marks;
        if (word.link != item.hits[h].link || is_marker(word.data)) continue;
        if (count == item.hits[h].index) begin
          int side = item.hits[h].sector == low ? SIDE_UPPER : SIDE_LOWER;
          marks = edge_marks(item.sectors[item.hits[h].sector].cfg, word.link / 2, word.data);
          in_band = marks[side];
          // Behind a cut the word is no longer in the band of the event
          if (collector == COLLECT_CUT && as_cut && in_band)
            in_band = local_fate(item.sectors[item.hits[h].sector].out[side], word.link, count) >= 0;
        end
        count++;
      end
      if (!in_band) return 0;
    end
    return 1;
  endfunction

  function automatic void flagged_events();
    int processed = 0;
    int flagged = 0;
    int truncated = 0;
    foreach (events[e])
    foreach (events[e].sectors[s]) begin
      ring_sector item = events[e].sectors[s];
      if (!item.processed) continue;
      processed++;
      if (item.tracked[ModeOn].contrib[CONTRIB_XCHG_ERROR]) flagged++;
      if (item.out[SIDE_LOWER].left_truncated > 0 || item.out[SIDE_UPPER].left_truncated > 0)
        truncated++;
    end
    $display("flagged: %0d of %0d processed sector events carry xchg_error (%.1f%%), %0d left band words out",
             flagged, processed, processed == 0 ? 0.0 : 100.0 * flagged / processed, truncated);
    if (collector == COLLECT_CUT) cut_summary();
  endfunction

  // Cuts of every processed sector event, on the sides whose output is enabled
  function automatic void cut_summary();
    int events_cut = 0;
    int events_needed = 0;
    int cuts = 0;
    int needed = 0;
    int behind = 0;
    foreach (events[e])
    foreach (events[e].sectors[s]) begin
      ring_sector item = events[e].sectors[s];
      bit any_cut = 0;
      bit any_needed = 0;
      if (!item.processed) continue;
      for (int side = 0; side < SIDES; side++) begin
        behind += item.out[side].behind.size();
        for (int layer = 0; layer < layers; layer++) begin
          if (!item.out[side].cut_made[layer]) continue;
          cuts++;
          any_cut = 1;
          if (item.out[side].cut_needed[layer]) begin
            needed++;
            any_needed = 1;
            $display("  cut inside the needed width: event %0d sector %0d side %0d layer %0d at y %0d, need from |y| %0d",
                     events[e].evnum, s, side, layer, item.out[side].cut_y[layer], cfg[s].need_limit[layer]);
          end
        end
      end
      events_cut += any_cut;
      events_needed += any_needed;
    end
    $display("cuts: %0d sector events cut %0d bands, %0d of them inside the needed width (%0d cuts), %0d band words kept behind the cuts",
             events_cut, cuts, events_needed, needed, behind);
  endfunction

  function automatic void exactly_once();
    int counted = 0;
    int once = 0;
    int lost = 0;
    int doubled = 0;
    int unfound = 0;
    int flagged = 0;
    int off_band = 0;
    int explained = 0;
    int one_sector = 0;
    int outside = 0;
    int unexplained = 0;
    int spanning[4] = '{0, 0, 0, 0};  // once, lost, doubled, found by neither
    int outer = 0;
    foreach (events[e]) begin
      ring_event item = events[e];
      foreach (item.tids[t]) begin
        int truth[$];
        int band[$];
        int references[$];
        int low = Sectors;
        int high = -1;
        bit found;
        bit kept[2];
        bit in_bands;
        frames_e verdict;
        string detail;
        string what;
        foreach (item.hits[h])
        if (item.hits[h].tid == item.tids[t]) begin
          if (item.hits[h].sector < low) low = item.hits[h].sector;
          if (item.hits[h].sector > high) high = item.hits[h].sector;
        end
        if (high != low + 1) continue;
        if (low < 0 || high >= Sectors) begin
          outer++;
          continue;
        end
        if (!item.sectors[low].processed || !item.sectors[high].processed ||
            item.sectors[low].tracked[ModeOn].contrib[CONTRIB_XCHG_ERROR] ||
            item.sectors[high].tracked[ModeOn].contrib[CONTRIB_XCHG_ERROR]) begin
          flagged++;
          continue;
        end
        if (replay ? !item.guaranteed[t] : !hits_in_bands(item, item.tids[t], low)) begin
          off_band++;
          if (collector == COLLECT_CUT && hits_in_bands(item, item.tids[t], low, 0)) begin
            truth_keys(item, item.tids[t], truth);
            for (int b = 0; b < 2; b++) kept[b] = reports(item, ModeOn, low + b, truth, 1);
            found = reports(item, ModeOn, low, truth, 0) || reports(item, ModeOn, high, truth, 0);
            what = "";
            if (kept[0] != kept[1]) spanning[0]++;
            else if (kept[0]) what = "doubled";
            else if (found) what = "lost";
            else spanning[3]++;
            if (what == "doubled") spanning[2]++;
            if (what == "lost") spanning[1]++;
            if (what != "")
              $display("  %s across a cut: event %0d track %0d pt %.3f between sectors %0d and %0d",
                       what, item.evnum, item.tids[t], item.pts[t], low, high);
          end
          continue;
        end
        counted++;
        truth_keys(item, item.tids[t], truth);
        found = reports(item, ModeOn, low, truth, 0) || reports(item, ModeOn, high, truth, 0);
        for (int b = 0; b < 2; b++) kept[b] = reports(item, ModeOn, low + b, truth, 1);
        if (!found) begin
          unfound++;
          continue;
        end
        if (kept[0] != kept[1]) begin
          once++;
          continue;
        end
        if (kept[0]) doubled++;
        else lost++;
        what = kept[0] ? "doubled" : "lost";

        band_keys(item, low, band);
        in_bands = sharing_candidates(item, low, truth, band, references);
        verdict = compare_frames(item, low, references, band, detail);
        if (verdict == FRAMES_DIFFER || verdict == FRAMES_DIFFER_ONE_SECTOR) begin
          explained++;
          if (verdict == FRAMES_DIFFER_ONE_SECTOR) one_sector++;
          $display("  %s: event %0d track %0d pt %.3f between sectors %0d and %0d,%s", what,
                   item.evnum, item.tids[t], item.pts[t], low, high, detail);
        end else if (!in_bands || verdict == FRAMES_OUTSIDE) begin
          outside++;
          $display("  %s outside the conditions: event %0d track %0d pt %.3f between sectors %0d and %0d",
                   what, item.evnum, item.tids[t], item.pts[t], low, high);
        end else begin
          unexplained++;
          mismatch($sformatf(
                   "event %0d track %0d between sectors %0d and %0d is %s with the same windows in both frames",
                   item.evnum, item.tids[t], low, high, what));
        end
      end
    end
    $display("exactly once: %0d boundary tracks with every hit in the bands in events without xchg_error, %0d reported once, %0d lost, %0d doubled, %0d found by neither block",
             counted, once, lost, doubled, unfound);
    $display("  not counted: %0d boundary tracks in events with xchg_error or not processed, %0d with a hit outside the bands, %0d at the outer boundaries",
             flagged, off_band, outer);
    $display("  of the %0d lost and doubled, %0d have a window test or order that the frames decide differently (%0d only between segments of one sector), %0d are outside the conditions and %0d are unexplained",
             lost + doubled, explained, one_sector, outside, unexplained);
    $display("  lost and doubled boundary tracks: %.2f%% of %0d", counted == 0 ? 0.0 :
             100.0 * (lost + doubled) / counted, counted);
    if (collector == COLLECT_CUT)
      $display("  across a cut: %0d boundary tracks in the uncut bands with a hit behind a cut, %0d reported once, %0d lost, %0d doubled, %0d found by neither block",
               spanning.sum(), spanning[0], spanning[1], spanning[2], spanning[3]);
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

  // SETTINGS OF EACH EVENT
  function automatic tt_xchg_config with_writes(tt_xchg_config from, tt_apb_write_t writes[$],
                                               bit policy = 1);
    tt_xchg_config c = new(layers);
    c.regs = from.regs;
    if (policy) begin
      c.set_collector(from.collector);
      c.need_limit = from.need_limit;
      c.count_seen = from.count_seen;
    end
    foreach (writes[n]) c.write(writes[n].addr, writes[n].data);
    return c;
  endfunction

  // Every sector and neighbour takes the scheduled commit of the case at its event, and the
  // neighbours the collector of the ring
  function automatic void assign_configs();
    tt_apb_write_t none[$];
    tt_apb_write_t off[$] = '{'{ADDR_XCHG_ENABLE, 0}};
    tt_xchg_config settings[2][Sectors + 2];  // before and after the commit, neighbours last
    foreach (neighbour_cfg[n]) begin
      neighbour_cfg[n].set_collector(cfg[0].collector);
      neighbour_cfg[n].need_limit = cfg[0].need_limit;
      neighbour_cfg[n].count_seen = cfg[0].count_seen;
    end
    for (int s = 0; s < Sectors + 2; s++) begin
      settings[0][s] = s < Sectors ? cfg[s] : neighbour_cfg[s-Sectors];
      settings[1][s] = with_writes(settings[0][s], commit_writes);
    end
    foreach (events[e]) begin
      bit after = commit_event >= 0 && e >= commit_event;
      foreach (events[e].sectors[s]) begin
        events[e].sectors[s].cfg = settings[after][s];
        events[e].sectors[s].cfg_off = with_writes(settings[after][s], off, 0);
      end
      foreach (events[e].outer[n]) if (events[e].outer[n] != null) events[e].outer[n].cfg = settings[after][Sectors+n];
    end
    if (commit_event >= 0)
      $display("scheduled commit of %0d writes at event %0d", commit_writes.size(), events[commit_event].evnum);
  endfunction

  // Needed width of every layer as the |y| from which on a band word is needed, comma separated,
  // or none, where no cut flags the event
  function automatic void read_need(string text);
    int layer = 0;
    int start = 0;
    if (text == "none") begin
      foreach (cfg[s]) foreach (cfg[s].need_limit[i]) cfg[s].need_limit[i] = 64'd1 << 14;
      $display("no cut lies inside the needed width");
      return;
    end
    for (int n = 0; n <= text.len(); n++) begin
      if (n < text.len() && text[n] != ",") continue;
      if (layer >= layers || n == start) $fatal(1, "+need=%s does not give one value per layer", text);
      foreach (cfg[s]) cfg[s].need_limit[layer] = text.substr(start, n - 1).atoi();
      layer++;
      start = n + 1;
    end
    if (layer != layers) $fatal(1, "+need=%s gives %0d values for %0d layers", text, layer, layers);
    $write("needed band from |y|");
    for (int i = 0; i < layers; i++) $write(" %0d", cfg[0].need_limit[i]);
    $display("");
  endfunction

  initial begin
    string path;
    string policy;
    string limits;
    if (!$value$plusargs("case=%s", path)) path = "dv/tests/cases/exchange_ring.txt";
    if (!load(path)) $fatal(1, "case file %s not loaded", path);
    if (events.size() == 0 || lanes.size() == 0 || layers == 0)
      $fatal(1, "case file %s holds no events or no lane cases", path);
    if ($value$plusargs("collector=%s", policy)) begin
      case (policy)
        "arrival": collector = COLLECT_ARRIVAL;
        "all": collector = COLLECT_ALL;
        "nearest": collector = COLLECT_NEAREST;
        "cut": collector = COLLECT_CUT;
        default: $fatal(1, "unknown collector %s", policy);
      endcase
      replay = collector == COLLECT_ARRIVAL;
      foreach (cfg[s]) cfg[s].set_collector(collector);
      $display("collector %s, EDGE_SEGS %0d", policy, cfg[0].edge_limit);
    end
    if ($value$plusargs("need=%s", limits)) read_need(limits);
    else if (collector == COLLECT_CUT) $fatal(1, "the cut collector needs +need=<|y| per layer>");
    if ($test$plusargs("count_seen")) begin
      foreach (cfg[s]) cfg[s].count_seen = 1;
      $display("ownership counts only the local hits that the neighbour sees");
    end
    assign_configs();

    check_sending();
    check_receiving();
    check_ownership();
    check_lanes();
    if ($test$plusargs("tracking")) begin
      run_blocks();
      efficiency(ModeOff);
      efficiency(ModeOn);
      exactly_once();
      flagged_events();
      $display("%0d records of kept tracks checked", compared_records);
    end

    $display(
        "%0d events, %0d beats, %0d imports, %0d lane closes, %0d truth tracks, %0d lane cases",
        events.size(), compared_beats, compared_imports, compared_closes, compared_tracks,
        lanes.size());
    if (errors != 0) $fatal(1, "%0d mismatches between the model and the case", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
