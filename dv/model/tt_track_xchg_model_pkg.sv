package tt_track_xchg_model_pkg;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;

  localparam int SOURCES = 4;
  localparam int NOT_FORWARDED = -1;

  // STREAM ENTRY
  // The half field of the segment holds its source (0 to 3), so the key and sharing rules of the
  // released model apply unchanged. Link is -1 for an import.
  typedef struct {
    tt_entry_t segment;
    int forward_side;  // NOT_FORWARDED, always for an import
    int number;  // forwarding number, import index, or place in key order when not forwarded
    int position;  // rank position within its lane
  } tt_xchg_entry_t;

  // EXCHANGE SIDE OF ONE EVENT
  // Outputs are null for a block model that sends nothing.
  class tt_xchg_event;
    tt_xchg_output out[SIDES];
    tt_xchg_import_t imports[SIDES][MAX_LAYERS][$];
    tt_xchg_closed_t closes[SIDES][$];
  endclass

  class tt_xchg_result extends tt_event_result;
    int ceded;
    logic [6:0] status[SIDES];
    tt_candidate_t found[$];  // every candidate, half holds the source of each hit
    int positions[$];
    bit survives[$];
    bit kept[$];
    tt_xchg_entry_t stream[CHANNELS][MAX_LAYERS][$];
  endclass

  function automatic int source_of_side(int side);
    return side == SIDE_LOWER ? SOURCE_LOWER : SOURCE_UPPER;
  endfunction

  function automatic string hit_name(int layer, int source, int index);
    if (source == SOURCE_LOWER) return $sformatf("lo%0d:%0d", layer, index);
    if (source == SOURCE_UPPER) return $sformatf("up%0d:%0d", layer, index);
    return $sformatf("%0d:%0d", 2 * layer + source, index);
  endfunction

  // BLOCK MODEL WITH IMPORTS
  class tt_track_xchg_model extends tt_model;
    int edge_limit;
    int stream_limit;
    tt_entry_t segments[int];  // every tracked segment of the event, by segment_key
    int behind[int];  // sides whose cut a local segment lies behind, by segment_key
    bit count_seen;

    function new(int layers, int segs_per_link);
      super.new(layers, segs_per_link);
      edge_limit   = edge_segs(layers);
      stream_limit = 2 * segs_per_link + 2 * edge_limit;
    endfunction

    static function int segment_key(int layer, int source, int index);
      return (layer * SOURCES + source) * 4096 + index;
    endfunction

    // Rank of section "Tracking with imports", with the position in place of the reference key
    static function bit rank_before(input tt_candidate_t a, input int position_a,
                                    input tt_candidate_t b, input int position_b);
      int na = popcount(a.mask);
      int nb = popcount(b.mask);
      if (na != nb) return na > nb;
      if (a.channel != b.channel) return a.channel < b.channel;
      if (a.lane != b.lane) return a.lane < b.lane;
      return position_a < position_b;
    endfunction

    // Window of a reference on one layer: the stream positions of its entries in stream order, with
    // the alpha test of each.
    function void window(tt_config cfg, const ref tt_xchg_entry_t entries[$],
                         input tt_entry_t rf, input int layer, output int members[$],
                         output bit alpha_ok[$]);
      members.delete();
      alpha_ok.delete();
      foreach (entries[m]) begin
        tt_entry_t e = entries[m].segment;
        if (e.subchannel < rf.subchannel) continue;
        if (e.subchannel > rf.subchannel) break;
        if (e.yproj > rf.yproj + cfg.dy(layer)) break;
        if (e.yproj < rf.yproj - cfg.dy(layer)) continue;
        members.push_back(m);
        alpha_ok.push_back(abs64(e.alpha - rf.alpha) <= cfg.da(layer));
      end
    endfunction

    function void insert(tt_config cfg, tt_xchg_result x, tt_xchg_entry_t item);
      tt_entry_t e = item.segment;
      segments[segment_key(e.layer, e.half, e.index)] = e;
      for (int c = 0; c < CHANNELS; c++) begin
        bit [3:0] z = cfg.zsel(e.layer, e.padrow, c);
        int pos;
        if (!z[3]) continue;
        item.segment.subchannel = int'(z[2:0]);
        pos = x.stream[c][e.layer].size();
        while (pos > 0 && key_less(item.segment, x.stream[c][e.layer][pos-1].segment)) pos--;
        x.stream[c][e.layer].insert(pos, item);
        if (x.stream[c][e.layer].size() > stream_limit)
          $error("channel %0d layer %0d holds %0d entries, above %0d", c, e.layer,
                 x.stream[c][e.layer].size(), stream_limit);
      end
    endfunction

    // STREAMS
    function void fill_streams(tt_xchg_config cfg, tt_xchg_event xev, tt_xchg_result x);
      segments.delete();
      behind.delete();
      count_seen   = cfg.count_seen;
      edge_limit   = cfg.edge_limit;
      stream_limit = 2 * segs_per_link + 2 * edge_limit;

      // Local words used for tracking, less the edge words that an output left out
      for (int j = 0; j < links; j++)
      foreach (x.stored[j][n]) begin
        tt_xchg_entry_t item;
        bit withheld = 0;
        if (!x.usable[j][n]) continue;
        item.forward_side = NOT_FORWARDED;
        item.number = 0;
        for (int side = 0; side < SIDES; side++) begin
          int fate;
          if (xev.out[side] == null) continue;
          fate = local_fate(xev.out[side], j, n);
          if (fate == -2 && behind_cut(xev.out[side], j, n)) begin
            int key = segment_key(j / 2, j % 2, n);
            behind[key] = (behind.exists(key) ? behind[key] : 0) | 1 << side;
          end
          if (fate == -1) withheld = 1;
          if (fate >= 0) begin
            item.forward_side = side;
            item.number = fate;
          end
        end
        if (withheld) continue;
        project(cfg, j, n, x.stored[j][n], item.segment);
        insert(cfg, x, item);
      end

      // Imports in this sector's frame, through the shared projection
      for (int side = 0; side < SIDES; side++)
      for (int layer = 0; layer < layers; layer++)
      foreach (xev.imports[side][layer][n]) begin
        tt_xchg_import_t moved = xev.imports[side][layer][n];
        tt_xchg_entry_t item;
        item.segment.link = -1;
        item.segment.layer = layer;
        item.segment.half = source_of_side(side);
        item.segment.index = moved.index;
        item.segment.data = moved.data;
        item.segment.y = moved.y;
        item.segment.defl = moved.defl;
        item.segment.padrow = int'(moved.data[23:20]);
        item.segment.pid = int'(moved.data[31:24]);
        item.segment.subchannel = 0;
        tt_xchg_model_pkg::project(moved.y, moved.defl, cfg.yproj_c(layer), cfg.alpha_c(layer),
                                   item.segment.yproj, item.segment.alpha);
        item.forward_side = NOT_FORWARDED;
        item.number = moved.index;
        insert(cfg, x, item);
      end

      // Rank positions, the words that were not forwarded numbered in stream key order
      for (int c = 0; c < CHANNELS; c++)
      for (int layer = 0; layer < layers; layer++) begin
        int seq = 0;
        foreach (x.stream[c][layer][m]) begin
          int source = x.stream[c][layer][m].segment.half;
          if (source < SOURCE_LOWER && x.stream[c][layer][m].forward_side == NOT_FORWARDED) begin
            x.stream[c][layer][m].number = seq;
            seq++;
          end
          x.stream[c][layer][m].position = rank_position(
              layers, segs_per_link, source, x.stream[c][layer][m].forward_side,
              x.stream[c][layer][m].number, edge_limit);
        end
      end
    endfunction

    // TRACK FINDING
    function void find(tt_config cfg, tt_xchg_result x);
      x.found.delete();
      x.positions.delete();
      for (int c = 0; c < CHANNELS; c++)
      foreach (lanes[l]) begin
        int ref_layer = lanes[l];
        foreach (x.stream[c][ref_layer][n]) begin
          tt_candidate_t cand;
          tt_entry_t rf = x.stream[c][ref_layer][n].segment;
          cand.channel = c;
          cand.lane = l;
          cand.reference = rf;
          cand.mask = 1 << ref_layer;
          foreach (cand.half[i]) begin
            cand.half[i]  = 0;
            cand.index[i] = 0;
          end
          cand.half[ref_layer]  = rf.half;
          cand.index[ref_layer] = rf.index;
          for (int i = 0; i < layers; i++) begin
            int members[$];
            bit alpha_ok[$];
            if (i == ref_layer) continue;
            window(cfg, x.stream[c][i], rf, i, members, alpha_ok);
            for (int k = 0; k < members.size() && k < 2; k++)
            if (alpha_ok[k]) begin
              cand.mask |= 1 << i;
              cand.half[i]  = x.stream[c][i][members[k]].segment.half;
              cand.index[i] = x.stream[c][i][members[k]].segment.index;
              break;
            end
          end
          if (popcount(cand.mask) >= 4) begin
            x.found.push_back(cand);
            x.positions.push_back(x.stream[c][ref_layer][n].position);
          end
        end
      end
    endfunction

    // Local hit layers of a candidate that lie behind a cut toward the side of its imports
    function int behind_hits(tt_candidate_t c);
      int toward = 0;
      int hits = 0;
      for (int i = 0; i < layers; i++) begin
        if (!c.mask[i]) continue;
        if (c.half[i] == SOURCE_LOWER) toward |= 1 << SIDE_LOWER;
        if (c.half[i] == SOURCE_UPPER) toward |= 1 << SIDE_UPPER;
      end
      for (int i = 0; i < layers; i++) begin
        int key = segment_key(i, c.half[i], c.index[i]);
        if (c.mask[i] && c.half[i] < SOURCE_LOWER && behind.exists(key) && (behind[key] & toward) != 0)
          hits |= 1 << i;
      end
      return hits;
    endfunction

    // Duplicate removal, then the ownership rule over the survivors
    function void remove_and_cede(tt_xchg_result x);
      x.survives.delete();
      x.kept.delete();
      x.ceded = 0;
      foreach (x.found[a]) begin
        bit keep = 1;
        tt_xchg_survivor_t survivor;
        foreach (x.found[b])
        if (b != a && rank_before(x.found[b], x.positions[b], x.found[a], x.positions[a]) &&
            shares(x.found[a], x.found[b], layers)) begin
          keep = 0;
          break;
        end
        x.survives.push_back(keep);
        survivor.mask = x.found[a].mask;
        survivor.behind = 0;
        foreach (survivor.source[i]) survivor.source[i] = x.found[a].half[i];
        if (count_seen) survivor.behind = behind_hits(x.found[a]);
        x.kept.push_back(keep && keeps(survivor));
        if (keep && !x.kept[a]) x.ceded++;
      end
    endfunction

    // Fit with imported hits, y' in place of y
    function void fit_hits(tt_config cfg, input tt_candidate_t c, output longint qpt,
                           output longint pid);
      longint yp[MAX_LAYERS];
      pid = 0;
      for (int i = 0; i < layers; i++) begin
        tt_entry_t e;
        yp[i] = 0;
        if (!c.mask[i]) continue;
        e = segments[segment_key(i, c.half[i], c.index[i])];
        yp[i] = sext(e.y + cfg.tilt(i, e.padrow), 14);
        pid += longint'(e.pid);
      end
      fit_line(cfg, c.mask, yp, qpt);
    endfunction

    // EVENT
    function tt_xchg_result run_exchange(tt_event_input ev, tt_xchg_event xev);
      tt_xchg_result x = new();
      tt_xchg_config cfg;
      logic [7:0] raw = '0;
      logic [7:0] prescaled = '0;
      bit link_error = 0;
      bit timeout = 0;
      int n_pass[CONDITIONS];
      int n_pos[CONDITIONS];
      int n_neg[CONDITIONS];

      if (!$cast(cfg, ev.cfg)) $fatal(1, "event %0d has no exchange configuration", ev.evnum);
      x.evnum = ev.evnum;
      x.cfg = cfg;
      x.max_segments = 0;
      x.summary = '0;
      x.candidates = 0;
      x.ceded = 0;
      foreach (n_pass[k]) begin
        n_pass[k] = 0;
        n_pos[k]  = 0;
        n_neg[k]  = 0;
      end

      // Close errors and stored words
      close_links(ev, x);
      for (int j = 0; j < links; j++) begin
        if (!cfg.link_enabled(j)) continue;
        if (x.received[j] > x.max_segments) x.max_segments = x.received[j];
        x.summary[3*j+:3] = summary_bits(x.link_errors[j]);
        if (|x.link_errors[j][2:0]) link_error = 1;
        if (x.link_errors[j][3]) timeout = 1;
      end

      // Side status
      for (int side = 0; side < SIDES; side++) begin
        tt_xchg_output none = new();
        x.status[side] = side_status(cfg, side, ev.processed, xev.closes[side],
                                     xev.out[side] == null ? none : xev.out[side]);
      end

      if (ev.processed) begin
        fill_streams(cfg, xev, x);
        find(cfg, x);
        remove_and_cede(x);
        x.candidates = x.found.size();

        // Fit, records and conditions of the kept tracks
        foreach (x.found[n]) begin
          tt_candidate_t c = x.found[n];
          longint qpt, pid;
          logic [63:0] rec = '0;
          string hit_list = "";
          if (!x.kept[n]) continue;
          fit_hits(cfg, c, qpt, pid);
          rec[63:62] = c.reference.half < SOURCE_LOWER ? 2'b01 : 2'b00;
          rec[61:46] = 16'(qpt);
          rec[45:35] = 11'(pid);
          rec[34:27] = 8'(c.mask);
          rec[26:25] = 2'(c.channel);
          rec[24:22] = 3'(c.lane);
          rec[21] = 1'(c.reference.half);
          rec[20:14] = 7'(c.reference.index);
          rec[13:0] = 14'(c.reference.yproj);
          x.records.push_back(rec);
          x.qpt.push_back(qpt);
          for (int i = 0; i < layers; i++)
          if (c.mask[i]) hit_list = {hit_list, " ", hit_name(i, c.half[i], c.index[i])};
          x.hits.push_back(hit_list);
          for (int k = 0; k < CONDITIONS; k++) begin
            bit [31:0] cw = cfg.cond(k);
            bit charge_ok;
            if (abs64(qpt) > cfg.qpt_limit(k)) continue;
            if (pid < longint'(cw[15:8]) * popcount(c.mask)) continue;
            if (qpt > 0) n_pos[k]++;
            if (qpt < 0) n_neg[k]++;
            case (cw[29:28])
              2'd1: charge_ok = qpt > 0;
              2'd2: charge_ok = qpt < 0;
              default: charge_ok = 1;
            endcase
            if (charge_ok) n_pass[k]++;
          end
        end
        x.survivors = x.records.size();

        for (int k = 0; k < CONDITIONS; k++) begin
          bit [31:0] cw = cfg.cond(k);
          int count = cw[30] ? (n_pos[k] < n_neg[k] ? n_pos[k] : n_neg[k]) : n_pass[k];
          raw[k] = cw[31] && count >= int'(cw[7:0]);
          if (raw[k]) begin
            prescaled[k] = prescale_counter[k] == 0;
            prescale_counter[k]++;
            if (prescale_counter[k] >= cfg.prescale(k)) prescale_counter[k] = 0;
          end
        end
      end else x.survivors = 0;

      // Contribution word, merger and DAQ
      x.contrib = '0;
      x.contrib[23:0] = ev.evnum[23:0];
      x.contrib[31:24] = 8'(cfg.cfg_id());
      x.contrib[39:32] = raw;
      x.contrib[47:40] = prescaled;
      x.contrib[48] = |prescaled;
      x.contrib[50] = link_error;
      x.contrib[51] = timeout;
      x.contrib[52] = !ev.slotted;
      x.contrib[53] = !ev.processed;
      x.contrib[CONTRIB_XCHG_ERROR] = xchg_error(ev.processed, x.status[SIDE_LOWER],
                                                 x.status[SIDE_UPPER], ev.late_commit);
      x.contrib[63:56] = x.survivors > 255 ? 8'd255 : 8'(x.survivors);

      x.merger_header = '0;
      x.merger_header[63:62] = 2'b10;
      x.merger_header[53:44] = 10'(x.survivors);
      x.merger_header[31:24] = 8'(cfg.cfg_id());
      x.merger_header[23:0] = ev.evnum[23:0];
      x.merger_summary = {2'b11, 14'd0, x.summary};

      daq_packet(ev, x);
      x.daq_trailer = trailer_with_exchange(x.daq_trailer, x.status[SIDE_LOWER],
                                            x.status[SIDE_UPPER]);
      return x;
    endfunction
  endclass

endpackage
