package tt_tb_ring_pkg;

  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
  import tt_track_xchg_model_pkg::*;
  import tt_tb_pkg::*;

  localparam int RING_SECTORS = 3;
  localparam int MODE_OFF = 0;
  localparam int MODE_ON = 1;
  localparam real EFFICIENCY_PT_MIN = 3.0;
  localparam int EFFICIENCY_LAYERS_MIN = 5;
  localparam real EFFICIENCY_TARGET = 95.0;
  localparam int SHARED_MIN = 4;
  localparam int FOREIGN_MAX = 1;

  // CASE CONTENTS
  typedef struct {
    int side;
    int layer;
    int index;
    logic [31:0] data;
    logic half;
    longint y;
    longint defl;
    bit saturated;
  } tt_ring_import_t;

  typedef struct {
    int tid;
    int sector;
    int link;
    int index;
  } tt_ring_hit_t;

  typedef struct {
    int eligible;
    int found;
    int ceded;
  } tt_ring_efficiency_t;

  typedef struct {
    int counted;
    int once;
    int lost;
    int doubled;
    int unfound;
    int flagged;
    int off_band;
    int explained;
    int one_sector;
    int outside;
    int unexplained;
  } tt_ring_once_t;

  typedef enum int {
    FRAMES_AGREE,
    FRAMES_DIFFER,
    FRAMES_DIFFER_ONE_SECTOR,  // only between segments of one sector
    FRAMES_OUTSIDE  // a window entry that one block does not track
  } tt_ring_frames_e;

  // One sector of one event. The replay fields hold what the block sent and what the model of
  // tracking with imports expected, for each mode of the exchange.
  class tt_ring_sector;
    bit processed;
    tt_xchg_port_t port[$];  // cycles of the ring, markers included
    tt_lane_beat_t beats[SIDES][MAX_LAYERS][$];  // expected output lanes
    tt_ring_import_t imports[$];
    int status[4];  // lower, upper, xchg_error, ceded truth tracks
    tt_xchg_output out[SIDES];  // the sending model on the case's words

    bit replayed[2];
    logic [63:0] contrib[2];
    logic [63:0] records[2][$];
    tt_xchg_result tracked[2];
    int reported[2][$];  // model candidates that the block's records match
  endclass

  class tt_ring_event;
    int unsigned evnum;
    longint pretrigger;
    tt_ring_sector sectors[$];
    int tids[$];
    real pts[$];
    int crossed[$];  // layers with a hit over the three sectors
    bit guaranteed[$];
    tt_ring_hit_t hits[$];
  endclass

  class tt_ring_case;
    string name;
    int layers;
    int segs_per_link;
    int events;
    tt_apb_write_t common[$];
    tt_apb_write_t own[RING_SECTORS][$];
    tt_xchg_config cfg[2][RING_SECTORS];
    tt_ring_event items[$];
    tt_track_xchg_model finder;
    int unmatched[2];  // block records that match no record of the model
    int ceded_read[2][RING_SECTORS];  // event counter 12 of each replay
    string notes[$];  // exactly-once results that fail the test

    // READER
    // Lane cases and the counters of the whole ring are left out, the replay checks neither.
    function bit load(string path);
      int fd = $fopen(path, "r");
      string line;
      int config_sector = -1;
      bit in_lane = 0;
      tt_ring_event item;
      tt_ring_sector sector;
      if (fd == 0) begin
        $display("ERROR: cannot open case file %s", path);
        return 0;
      end
      name = path;
      for (int n = path.len() - 1; n >= 0; n--)
        if (path[n] == "/") begin
          name = path.substr(n + 1, path.len() - 1);
          break;
        end
      if (name.len() > 4 && name.substr(name.len() - 4, name.len() - 1) == ".txt")
        name = name.substr(0, name.len() - 5);

      while ($fgets(line, fd) > 0) begin
        string key;
        int a, b, c, d;
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "%s", key) != 1) continue;
        if (in_lane) begin
          if (key == "endlane") in_lane = 0;
          continue;
        end
        case (key)
          "build": void'($sscanf(line, "build %d %d %d", layers, segs_per_link, events));
          "sectors": begin
            void'($sscanf(line, "sectors %d", a));
            if (a != RING_SECTORS) begin
              $display("ERROR: %s has %0d sectors", path, a);
              return 0;
            end
          end
          "config": void'($sscanf(line, "config %d", config_sector));
          "apb": begin
            tt_apb_write_t w;
            void'($sscanf(line, "apb %h %h", w.addr, w.data));
            if (config_sector < 0) common.push_back(w);
            else own[config_sector].push_back(w);
          end
          "event": begin
            item = new();
            void'($sscanf(line, "event %d %d", item.evnum, item.pretrigger));
            items.push_back(item);
          end
          "sector": begin
            sector = new();
            void'($sscanf(line, "sector %d %d", a, b));
            sector.processed = b[0];
            item.sectors.push_back(sector);
          end
          "w": begin
            tt_xchg_port_t word;
            void'($sscanf(line, "w %d %h %d %d", word.link, word.data, a, word.cycle));
            word.parity = a[0];
            sector.port.push_back(word);
          end
          "x": begin
            tt_lane_beat_t beat;
            string kind;
            void'($sscanf(line, "x %d %d %s %h %d %d %d", a, b, kind, beat.data, c, d, beat.cycle));
            beat.half = c[0];
            beat.parity = d[0];
            sector.beats[a][b].push_back(beat);
          end
          "import": begin
            tt_ring_import_t entry;
            void'($sscanf(line, "import %d %d %d %h %d %d %d %d", entry.side, entry.layer,
                          entry.index, entry.data, a, entry.y, entry.defl, b));
            entry.half = a[0];
            entry.saturated = b[0];
            sector.imports.push_back(entry);
          end
          "status":
          void'($sscanf(line, "status %d %d %d %d", sector.status[0], sector.status[1],
                        sector.status[2], sector.status[3]));
          "truth": begin
            string charge, phi, owners;
            real pt;
            void'($sscanf(line, "truth %d %s %f %s %d %s %d", a, charge, pt, phi, b, owners, c));
            item.tids.push_back(a);
            item.pts.push_back(pt);
            item.crossed.push_back(b);
            item.guaranteed.push_back(c[0]);
          end
          "hit": begin
            tt_ring_hit_t hit;
            void'($sscanf(line, "hit %d %d %d %d", hit.tid, hit.sector, hit.link, hit.index));
            item.hits.push_back(hit);
          end
          "cut", "close", "counters": ;
          "end": sector = null;
          "lane": in_lane = 1;
          default: begin
            $display("ERROR: unknown line in %s: %s", path, line);
            return 0;
          end
        endcase
      end
      $fclose(fd);
      prepare();
      return 1;
    endfunction

    // Settings of both modes, and the words each sector forwards by the sending rule
    function void prepare();
      finder = new(layers, segs_per_link);
      unmatched = '{0, 0};
      foreach (ceded_read[mode, s]) ceded_read[mode][s] = 0;
      for (int s = 0; s < RING_SECTORS; s++)
        for (int mode = 0; mode < 2; mode++) begin
          tt_apb_write_t list[$];
          cfg[mode][s] = new(layers);
          writes(s, mode, list);
          foreach (list[n]) cfg[mode][s].write(list[n].addr, list[n].data);
        end
      foreach (items[e])
        foreach (items[e].sectors[s]) begin
          tt_ring_sector sector = items[e].sectors[s];
          longint closed = last_close(cfg[MODE_ON][s], sector.port);
          for (int side = 0; side < SIDES; side++)
            sector.out[side] = send(cfg[MODE_ON][s], segs_per_link, side, items[e].evnum,
                                    sector.processed, items[e].pretrigger, closed, sector.port);
        end
    endfunction

    // Writes of one sector, with every exchange input and output disabled in MODE_OFF
    function void writes(int sector, int mode, ref tt_apb_write_t list[$]);
      list = common;
      foreach (own[sector][n]) begin
        tt_apb_write_t w = own[sector][n];
        if (mode == MODE_OFF && w.addr == ADDR_XCHG_ENABLE) w.data = 0;
        list.push_back(w);
      end
    endfunction

    // Last cycle of a sector's port words, for the ring latency
    function longint last_word(int e, int s);
      longint last = items[e].pretrigger;
      foreach (items[e].sectors[s].port[n])
        if (items[e].sectors[s].port[n].cycle > last) last = items[e].sectors[s].port[n].cycle;
      return last;
    endfunction

    // Model candidates that the block's records stand for. A record equal to a record of the model
    // is taken as its candidate, and each record of the model is taken once.
    function void attribute(int e, int s, int mode);
      tt_ring_sector sector = items[e].sectors[s];
      tt_xchg_result x = sector.tracked[mode];
      int kept[$];
      bit used[$];
      sector.reported[mode].delete();
      if (x == null) begin
        unmatched[mode] += sector.records[mode].size();
        return;
      end
      foreach (x.found[n]) if (x.kept[n]) kept.push_back(n);
      foreach (kept[k]) used.push_back(0);
      foreach (sector.records[mode][r]) begin
        int match = -1;
        foreach (kept[k])
          if (!used[k] && k < x.records.size() && x.records[k] === sector.records[mode][r]) begin
            match = k;
            break;
          end
        if (match < 0) unmatched[mode]++;
        else begin
          used[match] = 1;
          sector.reported[mode].push_back(kept[match]);
        end
      end
    endfunction

    // SEGMENT ORIGINS
    function int global_key(int sector, int link, int index);
      return (sector * MAX_LINKS + link) * 1024 + index;
    endfunction

    function string key_name(int key);
      return $sformatf("%0d/%0d:%0d", key / (MAX_LINKS * 1024), (key / 1024) % MAX_LINKS, key % 1024);
    endfunction

    // Word that a stream segment of sector s stands for, -1 when no such word was sent. An import
    // index is the forwarding number of the word in the neighbour's lane.
    function int segment_origin(tt_ring_event item, int s, int layer, int source, int index);
      int neighbour;
      int way;
      int number = 0;
      if (source < SOURCE_LOWER) return global_key(s, 2 * layer + source, index);
      neighbour = source == SOURCE_LOWER ? s - 1 : s + 1;
      way = source == SOURCE_LOWER ? SIDE_UPPER : SIDE_LOWER;
      if (neighbour < 0 || neighbour >= RING_SECTORS) return -1;
      foreach (item.sectors[neighbour].out[way].lanes[layer][b]) begin
        tt_xchg_beat_t beat = item.sectors[neighbour].out[way].lanes[layer][b];
        if (beat.link < 0) continue;
        if (number == index) return global_key(neighbour, beat.link, beat.index);
        number++;
      end
      return -1;
    endfunction

    function void track_keys(tt_ring_event item, int s, tt_candidate_t c, output int keys[$]);
      keys.delete();
      for (int i = 0; i < layers; i++)
        if (c.mask[i]) keys.push_back(segment_origin(item, s, i, c.half[i], c.index[i]));
    endfunction

    function void truth_keys(tt_ring_event item, int tid, output int keys[$]);
      keys.delete();
      foreach (item.hits[h])
        if (item.hits[h].tid == tid)
          keys.push_back(global_key(item.hits[h].sector, item.hits[h].link, item.hits[h].index));
    endfunction

    static function bit holds(int keys[$], int key);
      foreach (keys[n]) if (keys[n] == key) return 1;
      return 0;
    endfunction

    // A track holds a truth track with SHARED_MIN of its segments and at most FOREIGN_MAX others,
    // the rule of the top-level physics check
    static function bit same_track(int truth[$], int keys[$]);
      int shared = 0;
      foreach (keys[n]) if (holds(truth, keys[n])) shared++;
      return shared >= SHARED_MIN && keys.size() - shared <= FOREIGN_MAX;
    endfunction

    // Whether the block of sector s reported the truth track, or with kept_only clear, whether the
    // model has a survivor that holds it
    function bit reports(tt_ring_event item, int mode, int s, int truth[$], bit kept_only);
      tt_ring_sector sector = item.sectors[s];
      tt_xchg_result x = sector.tracked[mode];
      if (!sector.replayed[mode] || x == null) return 0;
      if (kept_only) begin
        foreach (sector.reported[mode][r]) begin
          int keys[$];
          track_keys(item, s, x.found[sector.reported[mode][r]], keys);
          if (same_track(truth, keys)) return 1;
        end
        return 0;
      end
      foreach (x.found[n]) begin
        int keys[$];
        if (!x.survives[n]) continue;
        track_keys(item, s, x.found[n], keys);
        if (same_track(truth, keys)) return 1;
      end
      return 0;
    endfunction

    function string fate_name(tt_xchg_result x, int n);
      if (x.kept[n]) return "kept";
      if (x.survives[n]) return "ceded";
      return "removed";
    endfunction

    // Candidate of sector s that holds most of the truth track's segments, with its fate
    function string best_candidate(tt_ring_event item, int mode, int s, int truth[$]);
      tt_xchg_result x = item.sectors[s].tracked[mode];
      int best = -1;
      int best_shared = 0;
      int best_foreign = 0;
      if (x == null) return "";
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
          if (n != best && tt_track_xchg_model::rank_before(x.found[n], x.positions[n], x.found[best],
                                                            x.positions[best]) &&
              tt_model::shares(x.found[n], x.found[best], layers))
            return $sformatf(" sector %0d removed %0d+%0d by a %0d-layer candidate of lane %0d channel %0d that is %s",
                             s, best_shared, best_foreign, popcount(x.found[n].mask), x.found[n].lane,
                             x.found[n].channel, fate_name(x, n));
      return $sformatf(" sector %0d %s %0d+%0d", s, fate_name(x, best), best_shared, best_foreign);
    endfunction

    // EFFICIENCY
    function tt_ring_efficiency_t efficiency(int mode);
      tt_ring_efficiency_t figure = '{0, 0, 0};
      string label = "exchange off";
      if (mode == MODE_ON) label = "exchange on";
      for (int s = 0; s < RING_SECTORS; s++) figure.ceded += ceded_read[mode][s];
      foreach (items[e])
        foreach (items[e].tids[t]) begin
          int truth[$];
          bit seen = 0;
          string where = "";
          if (items[e].pts[t] < EFFICIENCY_PT_MIN || items[e].crossed[t] < EFFICIENCY_LAYERS_MIN)
            continue;
          figure.eligible++;
          truth_keys(items[e], items[e].tids[t], truth);
          for (int s = 0; s < RING_SECTORS; s++) if (reports(items[e], mode, s, truth, 1)) seen = 1;
          if (seen) begin
            figure.found++;
            continue;
          end
          foreach (truth[n]) where = {where, " ", key_name(truth[n])};
          where = {where, ", best"};
          for (int s = 0; s < RING_SECTORS; s++) where = {where, best_candidate(items[e], mode, s, truth)};
          $display("  MISS %s: event %0d track %0d pt %.3f layers %0d, hits%s", label, items[e].evnum,
                   items[e].tids[t], items[e].pts[t], items[e].crossed[t], where);
        end
      $display("efficiency %s: %0d of %0d truth tracks with pt >= %.1f GeV/c on >= %0d layers = %.2f%%, %0d ceded tracks",
               label, figure.found, figure.eligible, EFFICIENCY_PT_MIN, EFFICIENCY_LAYERS_MIN,
               percent(figure.found, figure.eligible), figure.ceded);
      return figure;
    endfunction

    static function real percent(int part, int whole);
      return whole == 0 ? 0.0 : 100.0 * part / whole;
    endfunction

    // EXACTLY ONCE
    // Words of the two bands at the boundary between sectors low and low + 1
    function void band_keys(tt_ring_event item, int low, output int keys[$]);
      keys.delete();
      for (int layer = 0; layer < layers; layer++) begin
        foreach (item.sectors[low].out[SIDE_UPPER].lanes[layer][b]) begin
          tt_xchg_beat_t beat = item.sectors[low].out[SIDE_UPPER].lanes[layer][b];
          if (beat.link >= 0) keys.push_back(global_key(low, beat.link, beat.index));
        end
        foreach (item.sectors[low+1].out[SIDE_LOWER].lanes[layer][b]) begin
          tt_xchg_beat_t beat = item.sectors[low+1].out[SIDE_LOWER].lanes[layer][b];
          if (beat.link >= 0) keys.push_back(global_key(low + 1, beat.link, beat.index));
        end
      end
    endfunction

    function bit saturated_hit(tt_ring_sector sector, tt_candidate_t c);
      for (int i = 0; i < layers; i++) begin
        int side;
        if (!c.mask[i] || c.half[i] < SOURCE_LOWER) continue;
        side = c.half[i] == SOURCE_LOWER ? SIDE_LOWER : SIDE_UPPER;
        foreach (sector.imports[n])
          if (sector.imports[n].side == side && sector.imports[n].layer == i &&
              sector.imports[n].index == c.index[i] && sector.imports[n].saturated)
            return 1;
      end
      return 0;
    endfunction

    // Candidates of either block that share a segment with the truth track, and whether all of
    // their hits lie in the two bands with no saturated transform
    function bit sharing_candidates(tt_ring_event item, int low, int truth[$], int band[$],
                                    output int references[$]);
      bit in_bands = 1;
      references.delete();
      for (int s = low; s <= low + 1; s++) begin
        tt_xchg_result x = item.sectors[s].tracked[MODE_ON];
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
    function int stream_place(tt_ring_event item, int s, int channel, int key);
      int layer = ((key / 1024) % MAX_LINKS) / 2;
      tt_xchg_result x = item.sectors[s].tracked[MODE_ON];
      foreach (x.stream[channel][layer][m]) begin
        tt_entry_t e = x.stream[channel][layer][m].segment;
        if (segment_origin(item, s, layer, e.half, e.index) == key) return m;
      end
      return -1;
    endfunction

    // Hit that a reference selects on one layer in one block, with the first two window entries
    function int window_hit(tt_ring_event item, int s, int channel, int ref_layer, int place,
                            int layer, output int entries[$]);
      tt_xchg_result x = item.sectors[s].tracked[MODE_ON];
      tt_entry_t rf = x.stream[channel][ref_layer][place].segment;
      int members[$];
      bit alpha_ok[$];
      int hit = -1;
      entries.delete();
      finder.window(cfg[MODE_ON][s], x.stream[channel][layer], rf, layer, members, alpha_ok);
      for (int k = 0; k < members.size() && k < 2; k++) begin
        tt_entry_t e = x.stream[channel][layer][members[k]].segment;
        int key = segment_origin(item, s, layer, e.half, e.index);
        entries.push_back(key);
        if (alpha_ok[k] && hit < 0) hit = key;
      end
      return hit;
    endfunction

    // Whether a reference of the truth track's candidates selects a different hit in the two frames
    function tt_ring_frames_e compare_frames(tt_ring_event item, int low, int references[$],
                                             int band[$], output string detail);
      tt_ring_frames_e verdict = FRAMES_AGREE;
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
          foreach (finder.lanes[l]) begin
            if (finder.lanes[l] != ref_layer) continue;
            for (int i = 0; i < layers; i++) begin
              int entries[2][$];
              int hits[2];
              bit known = 1;
              bit crossing = 0;
              if (i == ref_layer) continue;
              for (int b = 0; b < 2; b++)
                hits[b] = window_hit(item, low + b, c, ref_layer, places[b], i, entries[b]);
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

    // Boundary tracks of events that both blocks processed without xchg_error, as the blocks'
    // contribution words give them. A lost or doubled track with the same windows in both frames
    // is a note, which fails the test.
    function tt_ring_once_t exactly_once();
      tt_ring_once_t figure = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      notes.delete();
      foreach (items[e]) begin
        tt_ring_event item = items[e];
        foreach (item.tids[t]) begin
          int truth[$];
          int band[$];
          int references[$];
          int low = RING_SECTORS;
          int high = -1;
          bit found;
          bit kept[2];
          bit in_bands;
          tt_ring_frames_e verdict;
          string detail;
          string what;
          foreach (item.hits[h])
            if (item.hits[h].tid == item.tids[t]) begin
              if (item.hits[h].sector < low) low = item.hits[h].sector;
              if (item.hits[h].sector > high) high = item.hits[h].sector;
            end
          if (high != low + 1) continue;
          if (!item.sectors[low].replayed[MODE_ON] || !item.sectors[high].replayed[MODE_ON]) continue;
          if (item.sectors[low].contrib[MODE_ON][53] || item.sectors[high].contrib[MODE_ON][53] ||
              item.sectors[low].contrib[MODE_ON][CONTRIB_XCHG_ERROR] ||
              item.sectors[high].contrib[MODE_ON][CONTRIB_XCHG_ERROR]) begin
            figure.flagged++;
            continue;
          end
          if (!item.guaranteed[t]) begin
            figure.off_band++;
            continue;
          end
          figure.counted++;
          truth_keys(item, item.tids[t], truth);
          found = reports(item, MODE_ON, low, truth, 0) || reports(item, MODE_ON, high, truth, 0);
          for (int b = 0; b < 2; b++) kept[b] = reports(item, MODE_ON, low + b, truth, 1);
          if (!found) begin
            figure.unfound++;
            continue;
          end
          if (kept[0] != kept[1]) begin
            figure.once++;
            continue;
          end
          if (kept[0]) figure.doubled++;
          else figure.lost++;
          what = kept[0] ? "doubled" : "lost";

          band_keys(item, low, band);
          in_bands = sharing_candidates(item, low, truth, band, references);
          verdict = compare_frames(item, low, references, band, detail);
          if (verdict == FRAMES_DIFFER || verdict == FRAMES_DIFFER_ONE_SECTOR) begin
            figure.explained++;
            if (verdict == FRAMES_DIFFER_ONE_SECTOR) figure.one_sector++;
            $display("  %s: event %0d track %0d pt %.3f between sectors %0d and %0d,%s", what,
                     item.evnum, item.tids[t], item.pts[t], low, high, detail);
          end else if (!in_bands || verdict == FRAMES_OUTSIDE) begin
            figure.outside++;
            $display("  %s outside the conditions: event %0d track %0d pt %.3f between sectors %0d and %0d",
                     what, item.evnum, item.tids[t], item.pts[t], low, high);
          end else begin
            figure.unexplained++;
            notes.push_back($sformatf(
                "event %0d track %0d between sectors %0d and %0d is %s with the same windows in both frames",
                item.evnum, item.tids[t], low, high, what));
          end
        end
      end
      $display("exactly once: %0d boundary tracks with every hit in the bands in events without xchg_error, %0d reported once, %0d lost, %0d doubled, %0d found by neither block",
               figure.counted, figure.once, figure.lost, figure.doubled, figure.unfound);
      $display("  not counted: %0d boundary tracks in events with xchg_error or not processed, %0d with a hit outside the bands",
               figure.flagged, figure.off_band);
      $display("  of the %0d lost and doubled, %0d have a window test or order that the frames decide differently (%0d only between segments of one sector), %0d are outside the conditions and %0d are unexplained",
               figure.lost + figure.doubled, figure.explained, figure.one_sector, figure.outside,
               figure.unexplained);
      $display("  lost and doubled boundary tracks: %.2f%% of %0d",
               percent(figure.lost + figure.doubled, figure.counted), figure.counted);
      return figure;
    endfunction
  endclass

endpackage
