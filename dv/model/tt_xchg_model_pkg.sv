package tt_xchg_model_pkg;
  import tt_model_pkg::*;

  localparam int SIDES = 2;
  localparam int SIDE_LOWER = 0;
  localparam int SIDE_UPPER = 1;
  localparam int SOURCE_LOWER = 2;
  localparam int SOURCE_UPPER = 3;
  localparam longint unsigned EVNUM_SPAN = 64'd1 << 24;

  // COLLECTOR POLICIES
  localparam int COLLECT_ARRIVAL = 0;  // first EDGE_SEGS words by arrival
  localparam int COLLECT_ALL = 1;  // every band word, no capacity
  localparam int COLLECT_NEAREST = 2;  // EDGE_SEGS words nearest the boundary
  localparam int COLLECT_CUT = 3;  // nearest words, the band cut behind them for the event
  localparam int UNBOUNDED_EDGE = 1000;
  localparam int CANDIDATE_LAYERS_MIN = 4;

  // EXCHANGE COUNTERS OF A SIDE
  localparam int XCNT_RECEIVED = 0;
  localparam int XCNT_PARITY = 1;
  localparam int XCNT_FRAMING = 2;
  localparam int XCNT_COUNT = 3;
  localparam int XCNT_CAPACITY = 4;
  localparam int XCNT_STALE = 5;
  localparam int XCNT_NEWER = 6;
  localparam int XCNT_UNAWAITED = 7;
  localparam int XCNT_MISSING = 8;
  localparam int XCNT_TIMEOUT = 9;
  localparam int XCNT_SATURATED = 10;
  localparam int XCNT_SENT = 11;
  localparam int XCNT_LEFT_TRUNCATED = 12;
  localparam int XCNT_LEFT_DEADLINE = 13;
  localparam int XCNT_MISMATCH = 14;

  // How a lane closed its awaited event
  typedef struct packed {
    bit mismatch;  // cfg_id of the marker differs from the event's CFG_ID
    bit deadline;
    bit truncated;
    bit disabled;
    bit not_processed;
    bit timeout;
    bit missing;
    bit capacity;
    bit count;
    bit framing;
    bit parity;
  } tt_xchg_close_t;

  // SIZES OF A BUILD
  // Doc/interface.rst, section "Edge capacity"
  function automatic int edge_segs(int layers);
    case (layers)
      1, 2, 3, 4: return 12;
      5: return 9;
      6: return 7;
      7: return 5;
      default: return 4;
    endcase
  endfunction

  function automatic int forward_bound(int layers);
    return 5 + edge_segs(layers);
  endfunction

  // D_MAX, with one earlier processed event whose data still waits on the lane
  function automatic int queue_bound(int layers, int events);
    return forward_bound(layers) + 2 * (2 * events) + edge_segs(layers);
  endfunction

  // Beats that the lane FIFO of a collector holds
  function automatic int lane_fifo_depth(int layers);
    return 2 * edge_segs(layers) + 2;
  endfunction

  // CONFIGURATION WITH THE EXCHANGE REGISTERS
  // The register map, with the exchange registers and their reset values, is in tt_config.
  class tt_xchg_config extends tt_config;
    int collector = COLLECT_ARRIVAL;
    int edge_limit;
    longint need_limit[MAX_LAYERS];  // |y| from which on the candidates need a band word
    bit count_seen = 0;  // ownership counts only the local hits that the neighbour sees

    function new(int layers);
      super.new(layers);
      edge_limit = edge_segs(layers);
      foreach (need_limit[i]) need_limit[i] = 0;
    endfunction

    function void set_collector(int policy);
      collector  = policy;
      edge_limit = policy == COLLECT_ALL ? UNBOUNDED_EDGE : edge_segs(layers);
    endfunction

    function bit input_enabled(int side);
      bit [31:0] enable = read(ADDR_XCHG_ENABLE);
      return enable[side];
    endfunction

    function bit output_enabled(int side);
      bit [31:0] enable = read(ADDR_XCHG_ENABLE);
      return enable[2+side];
    endfunction

    function longint deadline();
      return longint'(read(ADDR_XCHG_DEADLINE));
    endfunction

    function longint edge_lo(int layer);
      return sext(read(ADDR_EDGE + 4 * layer), 14);
    endfunction

    function longint edge_hi(int layer);
      return sext(read(ADDR_EDGE + 4 * layer) >> 16, 14);
    endfunction

    function longint xform_a(int side, int layer);
      return sext(read(ADDR_XFORM_OFS + 64 * side + 8 * layer), 14);
    endfunction

    function longint xform_c(int side, int layer);
      return sext(read(ADDR_XFORM_OFS + 64 * side + 8 * layer) >> 16, 8);
    endfunction

    function longint xform_b(int side, int layer);
      return sext(read(ADDR_XFORM_MUL + 64 * side + 8 * layer), 16);
    endfunction

    function int xform_k(int side, int layer);
      return int'((read(ADDR_XFORM_MUL + 64 * side + 8 * layer) >> 16) & 32'hF);
    endfunction
  endclass

  // EDGE MARKS
  // Bit 0 marks a lower-edge word and bit 1 an upper-edge word.
  function automatic logic [1:0] edge_marks(tt_xchg_config cfg, int layer, logic [31:0] data);
    longint y = sext(data[12:0], 13);
    logic [1:0] marks = '0;
    marks[0] = y < 0 && y <= cfg.edge_lo(layer);
    marks[1] = y >= 0 && y >= cfg.edge_hi(layer);
    return marks;
  endfunction

  // BEATS
  typedef struct {
    logic [31:0] data;
    logic half;
    logic parity;
    longint latest;  // last cycle the beat may leave in
    int link;  // source word of a data beat, -1 for a control beat
    int index;
  } tt_xchg_beat_t;

  function automatic logic [31:0] header_word(int unsigned evnum);
    logic [31:0] word = '0;
    word[24:13] = evnum[23:12];
    word[12] = 1'b1;
    word[11:0] = evnum[11:0];
    return word;
  endfunction

  function automatic logic [31:0] marker_word(int count, bit not_processed, bit disabled,
                                              bit truncated, bit deadline, int cfg_id = 0,
                                              int cut = 0);
    logic [31:0] word = '0;
    logic [9:0] place = 10'(cut);
    word[26:21] = place[9:4];
    word[11:8] = place[3:0];
    word[20:13] = 8'(cfg_id);
    word[31] = 1'b1;
    word[30] = not_processed;
    word[29] = disabled;
    word[28] = truncated;
    word[27] = deadline;
    word[12] = 1'b1;
    word[7:0] = 8'(count);
    return word;
  endfunction

  function automatic logic beat_parity(logic [31:0] data, logic half);
    return ~^{half, data};
  endfunction

  function automatic bit beat_good(logic [31:0] data, logic half, logic parity);
    return ^{parity, half, data};
  endfunction

  // SENDER
  // Words and markers of one event as they were at the link ports, each link in arrival order.
  typedef struct {
    int link;
    longint cycle;
    logic [31:0] data;
    logic parity;
  } tt_xchg_port_t;

  typedef struct {
    int link;
    int index;
    bit deadline;  // left out at or after the deadline, else past EDGE_SEGS
  } tt_xchg_cut_t;

  // Band word offered to the nearest-first collector, distance signed so that lower sorts nearer
  typedef struct {
    longint distance;
    int half;
    int arrival;
    tt_xchg_port_t word;
    int link;
    int index;
  } tt_xchg_nearest_t;

  class tt_xchg_output;
    tt_xchg_beat_t lanes[MAX_LAYERS][$];
    tt_xchg_cut_t cut[$];
    int sent;
    int left_truncated;
    int left_deadline;
    bit closed_at_deadline;

    // Cut-distance collector
    tt_xchg_cut_t behind[$];  // band words behind the cut, kept by the sender
    bit cut_made[MAX_LAYERS];
    longint cut_y[MAX_LAYERS];  // y of the nearest word behind the cut
    bit cut_needed[MAX_LAYERS];  // the cut lies where the candidates need band words
    int cuts_needed;

    function new();
      foreach (cut_made[i]) begin
        cut_made[i] = 0;
        cut_y[i] = 0;
        cut_needed[i] = 0;
      end
      cuts_needed = 0;
    endfunction
  endclass

  // Marker field of a cut, |y| of the nearest word behind it in units of 4 steps, 0 for none
  function automatic int cut_field(bit made, longint y);
    longint place = (y < 0 ? -y : y) >> 2;
    if (!made) return 0;
    return place > 1023 ? 1023 : place < 1 ? 1 : int'(place);
  endfunction

  // Cycle in which the last enabled link closed the event at its marker. A link that closes by
  // its timer counts as closed one cycle after the expiry, so callers pass expiry + 1 for it.
  function automatic longint last_close(tt_xchg_config cfg, tt_xchg_port_t port[$]);
    longint last = 0;
    foreach (port[n])
    if (is_marker(port[n].data) && cfg.link_enabled(port[n].link) && port[n].cycle > last)
      last = port[n].cycle;
    return last;
  endfunction

  function automatic tt_xchg_output send(tt_xchg_config cfg, int segs_per_link, int side,
                                         int unsigned evnum, bit processed, longint pretrigger,
                                         longint closed, tt_xchg_port_t port[$]);
    tt_xchg_output out = new();
    int limit = cfg.edge_limit;
    bit active = processed && cfg.output_enabled(side);
    longint deadline = pretrigger + cfg.deadline();
    longint marker_latest = (closed < deadline ? closed : deadline) + forward_bound(cfg.layers);
    bit open_at_deadline = active && closed > deadline;
    tt_xchg_port_t words[MAX_LINKS][$];  // by segment index, markers left out

    out.closed_at_deadline = open_at_deadline;
    foreach (port[n]) if (!is_marker(port[n].data)) words[port[n].link].push_back(port[n]);

    for (int layer = 0; layer < cfg.layers; layer++) begin
      int taken[2] = '{0, 0};
      int forwarded = 0;
      tt_xchg_beat_t beat;
      bit left_truncated = 0;
      tt_xchg_nearest_t offered[$];

      beat = '{header_word(evnum), 1'b0, 1'b0, pretrigger + 3, -1, -1};
      beat.parity = beat_parity(beat.data, beat.half);
      out.lanes[layer].push_back(beat);

      // Both links of the layer in port order, half-chamber 0 first within a cycle
      while (taken[0] < words[2*layer].size() || taken[1] < words[2*layer+1].size()) begin
        int half;
        int link;
        int index;
        tt_xchg_port_t word;
        logic [1:0] marks;
        if (taken[1] >= words[2*layer+1].size()) half = 0;
        else if (taken[0] >= words[2*layer].size()) half = 1;
        else half = words[2*layer][taken[0]].cycle <= words[2*layer+1][taken[1]].cycle ? 0 : 1;
        link  = 2 * layer + half;
        index = taken[half];
        word  = words[link][index];
        taken[half]++;

        marks = edge_marks(cfg, layer, word.data);
        if (!active || !marks[side]) continue;
        if (!cfg.link_enabled(link) || !odd_parity(word.data, word.parity)) continue;
        if (index >= segs_per_link) continue;

        if (word.cycle >= deadline) begin
          out.cut.push_back('{link, index, 1'b1});
          out.left_deadline++;
        end else if (cfg.collector == COLLECT_NEAREST || cfg.collector == COLLECT_CUT) begin
          longint y = sext(word.data[12:0], 13);
          offered.push_back('{side == SIDE_LOWER ? y : -y, half, offered.size(), word, link, index});
        end else if (forwarded >= limit) begin
          out.cut.push_back('{link, index, 1'b0});
          out.left_truncated++;
          left_truncated = 1;
        end else begin
          beat.data = word.data;
          beat.data[12] = 1'b0;
          beat.half = 1'(half);
          beat.parity = beat_parity(beat.data, beat.half);
          beat.latest = word.cycle + forward_bound(cfg.layers);
          beat.link = link;
          beat.index = index;
          out.lanes[layer].push_back(beat);
          forwarded++;
          out.sent++;
        end
      end

      // Nearest the boundary first, then half-chamber 0, then arrival
      offered.sort(item) with ({item.distance, 64'(item.half), 64'(item.arrival)});

      // A cut leaves every word at its distance or farther to the sender, ties included, so that
      // the band as cut is the same set of words in both sectors.
      if (cfg.collector == COLLECT_CUT && offered.size() > limit) begin
        longint y = sext(offered[limit].word.data[12:0], 13);
        longint reach = offered[limit].distance;
        out.cut_made[layer] = 1;
        out.cut_y[layer] = y;
        out.cut_needed[layer] = (y < 0 ? -y : y) >= cfg.need_limit[layer];
        if (out.cut_needed[layer]) out.cuts_needed++;
        while (offered.size() > 0 && offered[offered.size()-1].distance >= reach) begin
          tt_xchg_nearest_t item = offered.pop_back();
          out.behind.push_front('{item.link, item.index, 1'b0});
        end
      end

      foreach (offered[n]) begin
        if (forwarded >= limit) begin
          out.cut.push_back('{offered[n].link, offered[n].index, 1'b0});
          out.left_truncated++;
          left_truncated = 1;
          continue;
        end
        beat.data = offered[n].word.data;
        beat.data[12] = 1'b0;
        beat.half = 1'(offered[n].half);
        beat.parity = beat_parity(beat.data, beat.half);
        beat.latest = marker_latest;
        beat.link = offered[n].link;
        beat.index = offered[n].index;
        out.lanes[layer].push_back(beat);
        forwarded++;
        out.sent++;
      end

      if (active)
        beat = '{
            marker_word(forwarded, 0, 0, left_truncated | out.cut_needed[layer], open_at_deadline,
                        cfg.cfg_id(), cut_field(out.cut_made[layer], out.cut_y[layer])),
            1'b0,
            1'b0,
            marker_latest,
            -1,
            -1
        };
      else
        beat = '{
            marker_word(0, !processed, !cfg.output_enabled(side), 0, 0, cfg.cfg_id()),
            1'b0,
            1'b0,
            pretrigger + 4,
            -1,
            -1
        };
      beat.parity = beat_parity(beat.data, beat.half);
      out.lanes[layer].push_back(beat);
    end
    return out;
  endfunction

  // What the output of one side did with a local word used for tracking: its forwarding number,
  // -1 when the word was left out, which takes it out of tracking here, or -2 when the side did
  // neither (output disabled, event not processed or word outside the band).
  function automatic int local_fate(tt_xchg_output out, int link, int index);
    int number = 0;
    foreach (out.cut[n]) if (out.cut[n].link == link && out.cut[n].index == index) return -1;
    foreach (out.lanes[link/2][b]) begin
      if (out.lanes[link/2][b].link < 0) continue;
      if (out.lanes[link/2][b].link == link && out.lanes[link/2][b].index == index) return number;
      number++;
    end
    return -2;
  endfunction

  function automatic bit behind_cut(tt_xchg_output out, int link, int index);
    foreach (out.behind[n]) if (out.behind[n].link == link && out.behind[n].index == index) return 1;
    return 0;
  endfunction

  // TRANSFORM
  typedef struct {
    int unsigned evnum;
    int index;
    logic [31:0] data;  // with the sign of y restored from the side
    logic half;
    longint y;
    longint defl;
    bit saturated;
  } tt_xchg_import_t;

  function automatic void transform(tt_xchg_config cfg, int side, int layer, logic [31:0] data,
                                    output tt_xchg_import_t moved);
    longint y;
    longint defl;
    longint y_full;
    longint defl_full;
    moved.data = data;
    moved.data[12] = side == SIDE_UPPER;
    y = sext(moved.data[12:0], 13);
    defl = sext(data[19:13], 7);
    y_full = cfg.xform_a(side, layer) +
        ((cfg.xform_b(side, layer) * y) >>> cfg.xform_k(side, layer));
    defl_full = defl + cfg.xform_c(side, layer);
    moved.y = clamp(y_full, -8192, 8191);
    moved.defl = clamp(defl_full, -128, 127);
    moved.saturated = moved.y != y_full || moved.defl != defl_full;
  endfunction

  // PROJECTION
  // The shared projection with the wider inputs of an import
  function automatic void project(longint y, longint defl, longint yproj_c, longint alpha_c,
                                  output longint yproj, output longint alpha);
    yproj = clamp(y + ((yproj_c * defl + 32) >>> 6), -8192, 8191);
    alpha = sat12(defl + ((alpha_c * y + 2048) >>> 12));
  endfunction

  // RECEIVER LANE
  typedef struct {
    int unsigned evnum;
    int cfg_id;
    longint pretrigger;
    longint timeout;
  } tt_xchg_awaited_t;

  typedef struct {
    int unsigned evnum;
    longint cycle;
    tt_xchg_close_t status;
  } tt_xchg_closed_t;

  typedef enum int {
    XCHG_BETWEEN,
    XCHG_MATCHING,
    XCHG_DROPPED
  } tt_xchg_open_e;

  class tt_xchg_lane;
    int side;
    int layer;
    int limit;
    tt_xchg_config cfg;
    tt_xchg_awaited_t upcoming[$];
    tt_xchg_awaited_t awaited;
    bit awaiting;
    tt_xchg_open_e open;
    int numbered;
    tt_xchg_close_t errors;
    int unsigned counters[XCHG_SIDE_COUNTERS];
    tt_xchg_closed_t closed[$];
    tt_xchg_import_t imports[$];

    function new(tt_xchg_config cfg, int side, int layer);
      this.cfg = cfg;
      this.side = side;
      this.layer = layer;
      this.limit = cfg.edge_limit;
      awaiting = 0;
      open = XCHG_BETWEEN;
      numbered = 0;
      errors = '0;
      foreach (counters[n]) counters[n] = 0;
    endfunction

    // A processed event with this input enabled, awaited from its pretrigger.
    function void await_event(int unsigned evnum, longint pretrigger, int events, int cfg_id = -1);
      tt_xchg_awaited_t item;
      item.evnum = evnum;
      item.cfg_id = cfg_id < 0 ? cfg.cfg_id() : cfg_id;
      item.pretrigger = pretrigger;
      item.timeout = pretrigger + cfg.deadline() + queue_bound(cfg.layers, events);
      upcoming.push_back(item);
    endfunction

    function void close(longint cycle, tt_xchg_close_t status);
      closed.push_back('{awaited.evnum, cycle, status});
      awaiting = 0;
    endfunction

    // First parity error or stray beat outside a dropped exchange event
    function void close_on_error(longint cycle, bit parity, bit framing);
      tt_xchg_close_t status = open == XCHG_MATCHING ? errors : '0;
      if (!awaiting) return;
      status.parity  = status.parity | parity;
      status.framing = status.framing | framing;
      close(cycle, status);
    endfunction

    function void take_header(longint cycle, logic [31:0] data, bit good);
      longint unsigned number;
      longint unsigned distance;
      if (open != XCHG_BETWEEN) begin
        counters[XCNT_FRAMING]++;
        if (open == XCHG_MATCHING) close_on_error(cycle, 0, 1);
      end
      open = XCHG_DROPPED;
      if (!good) begin
        close_on_error(cycle, 1, 0);
        return;
      end
      if (!awaiting) begin
        counters[XCNT_UNAWAITED]++;
        return;
      end
      number   = {40'd0, data[24:13], data[11:0]};
      distance = (number + EVNUM_SPAN - longint'(awaited.evnum[23:0])) % EVNUM_SPAN;
      if (distance == 0) begin
        open = XCHG_MATCHING;
        numbered = 0;
        errors = '0;
      end else if (distance < EVNUM_SPAN / 2) begin
        tt_xchg_close_t status = '0;
        status.missing = 1;
        counters[XCNT_NEWER]++;
        counters[XCNT_MISSING]++;
        close(cycle, status);
      end else begin
        counters[XCNT_STALE]++;
      end
    endfunction

    function void take_marker(longint cycle, logic [31:0] data, bit good);
      tt_xchg_close_t status = errors;
      case (open)
        XCHG_BETWEEN: begin
          counters[XCNT_FRAMING]++;
          close_on_error(cycle, !good, 1);
        end
        XCHG_MATCHING: begin
          if (!good) status.parity = 1;
          else begin
            if (int'(data[7:0]) != numbered) begin
              status.count = 1;
              counters[XCNT_COUNT]++;
            end
            status.not_processed = data[30];
            status.disabled = data[29];
            status.truncated = data[28];
            status.deadline = data[27];
            if (int'(data[20:13]) != (awaited.cfg_id & 'hFF)) begin
              status.mismatch = 1;
              counters[XCNT_MISMATCH]++;
            end
          end
          close(cycle, status);
        end
        default: ;
      endcase
      open = XCHG_BETWEEN;
    endfunction

    function void take_data(longint cycle, logic [31:0] data, logic half, bit good);
      int number;
      tt_xchg_import_t item;
      if (open == XCHG_BETWEEN) begin
        counters[XCNT_FRAMING]++;
        close_on_error(cycle, !good, 1);
        return;
      end
      if (open == XCHG_DROPPED) return;
      number = numbered;
      numbered++;
      if (number >= limit) begin
        errors.capacity = 1;
        counters[XCNT_CAPACITY]++;
      end
      if (!good) begin
        close_on_error(cycle, 1, 0);
        open = XCHG_DROPPED;
        return;
      end
      if (number >= limit) return;
      transform(cfg, side, layer, data, item);
      item.evnum = awaited.evnum;
      item.index = number;
      item.half  = half;
      imports.push_back(item);
      if (item.saturated) counters[XCNT_SATURATED]++;
    endfunction

    function void time_out(longint cycle);
      tt_xchg_close_t status = open == XCHG_MATCHING ? errors : '0;
      status.timeout = 1;
      counters[XCNT_TIMEOUT]++;
      close(cycle, status);
      if (open == XCHG_MATCHING) open = XCHG_DROPPED;
    endfunction

    // One cycle of the lane: the pretrigger, then the beat at the port, then the timeout.
    function void step(longint cycle, bit valid, tt_xchg_beat_t beat);
      if (!awaiting && upcoming.size() > 0 && upcoming[0].pretrigger <= cycle) begin
        awaited  = upcoming.pop_front();
        awaiting = 1;
      end

      if (valid) begin
        bit good = beat_good(beat.data, beat.half, beat.parity);
        counters[XCNT_RECEIVED]++;
        if (!good) counters[XCNT_PARITY]++;
        if (!beat.data[12]) take_data(cycle, beat.data, beat.half, good);
        else if (!beat.data[31]) take_header(cycle, beat.data, good);
        else take_marker(cycle, beat.data, good);
      end

      if (awaiting && cycle == awaited.timeout) time_out(cycle);
    endfunction

    // Runs the lane over beats in cycle order, each with its port cycle, until every awaited
    // event has closed.
    function void run(const ref tt_xchg_beat_t beats[$], const ref longint cycles[$]);
      longint cycle = 0;
      longint last = 0;
      int next = 0;
      if (cycles.size() > 0) last = cycles[cycles.size()-1];
      foreach (upcoming[n]) if (upcoming[n].timeout > last) last = upcoming[n].timeout;
      if (upcoming.size() > 0) cycle = upcoming[0].pretrigger;
      if (cycles.size() > 0 && cycles[0] < cycle) cycle = cycles[0];
      for (; cycle <= last; cycle++) begin
        bit valid = next < beats.size() && cycles[next] == cycle;
        step(cycle, valid, valid ? beats[next] : beats[0]);
        if (valid) next++;
      end
    endfunction
  endclass

  // EVENT OUTPUTS
  // Status bits of one side for the DAQ trailer. The receive bits are zero when the input is
  // disabled and the left-out bits are zero when the output is disabled.
  function automatic logic [6:0] side_status(tt_xchg_config cfg, int side, bit processed,
                                             tt_xchg_closed_t closes[$], input tt_xchg_output out);
    logic [6:0] bits = '0;
    if (!processed) return bits;
    if (cfg.input_enabled(side))
      foreach (closes[n]) begin
        tt_xchg_close_t status = closes[n].status;
        bits[0] |= status.parity | status.framing | status.count | status.capacity;
        bits[1] |= status.missing;
        bits[2] |= status.timeout;
        bits[3] |= status.not_processed | status.disabled | status.mismatch;
        bits[4] |= status.truncated | status.deadline;
      end
    if (cfg.output_enabled(side)) begin
      bits[5] = out.left_truncated > 0 || out.cuts_needed > 0;
      bits[6] = out.closed_at_deadline;
    end
    return bits;
  endfunction

  function automatic bit xchg_error(bit processed, logic [6:0] lower, logic [6:0] upper,
                                    bit late_commit);
    return processed && (|lower || |upper || late_commit);
  endfunction

  function automatic logic [63:0] contrib_with_exchange(logic [63:0] contrib, bit error);
    contrib[54] = error;
    return contrib;
  endfunction

  function automatic logic [63:0] trailer_with_exchange(logic [63:0] trailer, logic [6:0] lower,
                                                        logic [6:0] upper);
    trailer[54:48] = lower;
    trailer[61:55] = upper;
    return trailer;
  endfunction

  // RANK POSITION
  // Position of a candidate's reference within its lane, in ring order. A local reference gives
  // its forwarding side (-1 when it was not forwarded) and number, or its arrival count among the
  // references that were not forwarded.
  function automatic int rank_position(int layers, int segs_per_link, int source, int forward_side,
                                       int number, int limit = 0);
    if (limit == 0) limit = edge_segs(layers);
    if (source == SOURCE_LOWER) return number;
    if (source == SOURCE_UPPER) return 3 * limit + 2 * segs_per_link + number;
    if (forward_side == SIDE_LOWER) return limit + number;
    if (forward_side == SIDE_UPPER) return 2 * limit + 2 * segs_per_link + number;
    return 2 * limit + number;
  endfunction

  // OWNERSHIP
  typedef struct {
    int mask;
    int source[MAX_LAYERS];  // 0 and 1 local half-chambers, 2 and 3 lower and upper imports
    int behind;  // local hit layers behind a cut toward the side of the imports
  } tt_xchg_survivor_t;

  function automatic bit keeps(tt_xchg_survivor_t survivor);
    int local_hits = 0;
    int seen = 0;
    int imported = 0;
    bit all_upper = 1;
    for (int i = 0; i < MAX_LAYERS; i++) begin
      if (!survivor.mask[i]) continue;
      if (survivor.source[i] < SOURCE_LOWER) begin
        local_hits++;
        if (!survivor.behind[i]) seen++;
      end else begin
        imported++;
        if (survivor.source[i] != SOURCE_UPPER) all_upper = 0;
      end
    end
    if (imported == 0) return 1;

    // The neighbour forms this candidate without the hits behind its cut and counts them as
    // neither side's, so both blocks compare the same two counts. Where it has too few hits left
    // to form it, the hits behind the cut count here and the track stays with this block.
    if (seen + imported >= CANDIDATE_LAYERS_MIN) local_hits = seen;
    return local_hits > imported || (local_hits == imported && all_upper);
  endfunction

  // Kept bit of every survivor, and the count of ceded tracks.
  function automatic int cede(tt_xchg_survivor_t survivors[$], output bit kept[$]);
    int ceded = 0;
    kept.delete();
    foreach (survivors[n]) begin
      kept.push_back(keeps(survivors[n]));
      if (!kept[n]) ceded++;
    end
    return ceded;
  endfunction

endpackage
