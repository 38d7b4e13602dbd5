package tt_model_pkg;

  localparam int MAX_LAYERS = 8;
  localparam int MAX_LINKS = 16;
  localparam int CHANNELS = 3;
  localparam int CONDITIONS = 8;
  localparam int PADROWS = 16;

  // BANKED REGISTER ADDRESSES
  localparam int unsigned ADDR_CFG_ID = 32'h1000;
  localparam int unsigned ADDR_LINK_ENABLE = 32'h1004;
  localparam int unsigned ADDR_TIMEOUT = 32'h1008;
  localparam int unsigned ADDR_EVENT_LIMIT = 32'h100C;
  localparam int unsigned ADDR_BUDGET = 32'h1010;
  localparam int unsigned ADDR_PROJ = 32'h1040;
  localparam int unsigned ADDR_WINDOW = 32'h1080;
  localparam int unsigned ADDR_COND = 32'h1100;
  localparam int unsigned ADDR_ZSEL = 32'h1400;
  localparam int unsigned ADDR_XCHG_ENABLE = 32'h1014;
  localparam int unsigned ADDR_XCHG_DEADLINE = 32'h1018;
  localparam int unsigned ADDR_EDGE = 32'h1060;
  localparam int unsigned ADDR_XFORM_OFS = 32'h1200;
  localparam int unsigned ADDR_XFORM_MUL = 32'h1204;
  localparam int unsigned ADDR_TILT = 32'h4000;
  localparam int unsigned ADDR_FIT = 32'h8000;

  // DIRECT REGISTER ADDRESSES
  localparam int unsigned ADDR_ID = 32'h0000;
  localparam int unsigned ADDR_BUILD = 32'h0004;
  localparam int unsigned ADDR_STATUS = 32'h0008;
  localparam int unsigned ADDR_COMMIT = 32'h000C;
  localparam int unsigned ADDR_THRESH = 32'h0010;
  localparam int unsigned ADDR_FREE = 32'h0014;
  localparam int unsigned ADDR_CNT_CLEAR = 32'h0018;
  localparam int unsigned ADDR_VERSION = 32'h001C;
  localparam int unsigned ADDR_EVENT_COUNTERS = 32'h0040;
  localparam int unsigned ADDR_LINK_COUNTERS = 32'h0100;
  localparam int unsigned ADDR_COMMIT_AT = 32'h0020;
  localparam int unsigned ADDR_LAST_EVNUM = 32'h0024;
  localparam int unsigned ADDR_XCHG_COUNTERS = 32'h0300;

  // IDENTITY
  localparam logic [31:0] ID_VALUE = 32'h5454_5031;
  localparam logic [31:0] VERSION_VALUE = {8'd0, 8'd1, 8'd1, 8'd0};  // 1.1.0
  
  // STATUS BITS
  localparam int STATUS_SCHEDULED = 4;
  localparam int STATUS_LATE = 5;

  // CONTRIBUTION WORD
  localparam int CONTRIB_XCHG_ERROR = 54;

  localparam int FIT_K = 16;
  localparam int FIT_C2 = 17;

  // ARITHMETIC HELPERS
  function automatic longint sext(longint unsigned value, int width);
    longint unsigned m = (64'd1 << width) - 1;
    longint unsigned v = value & m;
    if (v[width-1]) return longint'(v | ~m);
    return longint'(v);
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint sat16(longint value);
    return clamp(value, -32768, 32767);
  endfunction

  function automatic longint sat12(longint value);
    return clamp(value, -2048, 2047);
  endfunction

  function automatic longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic bit odd_parity(logic [31:0] data, logic parity);
    return ^{parity, data};
  endfunction

  function automatic int popcount(int unsigned value);
    int n = 0;
    for (int i = 0; i < 32; i++) n += int'(value[i]);
    return n;
  endfunction

  function automatic bit is_marker(logic [31:0] data);
    return data[12:0] == 13'h1000;
  endfunction

  function automatic logic [31:0] make_marker(int unsigned count);
    return {count[15:0], 3'b000, 13'h1000};
  endfunction

  function automatic logic [31:0] make_segment(int pid, int padrow, int defl, int y);
    logic [31:0] w;
    w[31:24] = pid[7:0];
    w[23:20] = padrow[3:0];
    w[19:13] = defl[6:0];
    w[12:0]  = y[12:0];
    return w;
  endfunction

  // Reference layer of each lane: increasing distance from the middle layer, lower layer first.
  function automatic void reference_layers(int layers, ref int order[$]);
    int distance[MAX_LAYERS];
    order.delete();
    for (int i = 0; i < layers; i++)
    distance[i] = (2 * i > layers - 1) ? 2 * i - (layers - 1) : (layers - 1) - 2 * i;
    for (int d = 0; d < 2 * layers; d++)
    for (int i = 0; i < layers; i++)
    if (distance[i] == d && order.size() < layers - 3) order.push_back(i);
  endfunction

  // Forwarding capacity per layer and side, by layer count from four layers up
  function automatic int build_edge_segs(int layers);
    int table_segs[5] = '{12, 9, 7, 5, 4};
    if (layers < 4 || layers > 8) return 0;
    return table_segs[layers-4];
  endfunction

  function automatic logic [31:0] build_word(int layers, int segs_per_link, int events,
                                             bit exchange);
    logic [31:0] word = '0;
    word[3:0] = 4'(layers);
    word[15:8] = 8'(segs_per_link - 1);
    word[21:16] = 6'(events);
    if (exchange) word[27:24] = 4'(build_edge_segs(layers));
    return word;
  endfunction

  // Event numbers compare modulo 2^24, with half the span counting as later
  function automatic bit at_or_after(int unsigned number, int unsigned target);
    return ((number - target) & 32'hFF_FFFF) < 32'h80_0000;
  endfunction

  // CONFIGURATION IMAGE
  class tt_config;
    int layers;
    int links;
    bit [31:0] regs[int unsigned];

    function new(int layers);
      this.layers = layers;
      this.links  = 2 * layers;
      set_reset_values();
    endfunction

    function void set_reset_values();
      regs.delete();
      regs[ADDR_LINK_ENABLE] = (32'd1 << links) - 1;
      regs[ADDR_TIMEOUT] = 256;
      regs[ADDR_EVENT_LIMIT] = 4096;
      regs[ADDR_BUDGET] = 192;
      regs[ADDR_XCHG_DEADLINE] = 1024;
      for (int i = 0; i < layers; i++) regs[ADDR_EDGE+4*i] = 32'h1000_3000;
    endfunction

    function tt_config copy();
      tt_config c = new(layers);
      c.regs = regs;
      return c;
    endfunction

    // Returns the write mask of a banked address, zero when the address is outside the build.
    function bit [31:0] field_mask(int unsigned addr);
      int unsigned offset;
      if (addr == ADDR_CFG_ID) return 32'hFF;
      if (addr == ADDR_LINK_ENABLE) return (32'd1 << links) - 1;
      if (addr == ADDR_TIMEOUT || addr == ADDR_EVENT_LIMIT || addr == ADDR_BUDGET) return 32'hFFFF;
      if (addr >= ADDR_PROJ && addr < ADDR_PROJ + 4 * MAX_LAYERS)
        return ((addr - ADDR_PROJ) / 4 < layers) ? 32'h0FFF_0FFF : 0;
      if (addr >= ADDR_WINDOW && addr < ADDR_WINDOW + 4 * MAX_LAYERS)
        return ((addr - ADDR_WINDOW) / 4 < layers) ? 32'h0FFF_0FFF : 0;
      if (addr >= ADDR_COND && addr < ADDR_COND + 16 * CONDITIONS) begin
        offset = (addr - ADDR_COND) % 16;
        if (offset == 0) return 32'hF000_FFFF;
        if (offset == 4 || offset == 8) return 32'hFFFF;
        return 0;
      end
      if (addr >= ADDR_ZSEL && addr < ADDR_ZSEL + 64 * MAX_LAYERS)
        return ((addr - ADDR_ZSEL) / 64 < layers) ? 32'hFFF : 0;
      if (addr == ADDR_XCHG_ENABLE) return 32'hF;
      if (addr == ADDR_XCHG_DEADLINE) return 32'hFFFF;
      if (addr >= ADDR_EDGE && addr < ADDR_EDGE + 4 * MAX_LAYERS)
        return ((addr - ADDR_EDGE) / 4 < layers) ? 32'h3FFF_3FFF : 0;
      if (addr >= ADDR_XFORM_OFS && addr < ADDR_XFORM_OFS + 128) begin
        offset = (addr - ADDR_XFORM_OFS) % 64;
        if (offset / 8 >= layers) return 0;
        return offset % 8 == 0 ? 32'h00FF_3FFF : 32'h000F_FFFF;
      end
      if (addr >= ADDR_TILT && addr < ADDR_TILT + 64 * MAX_LAYERS)
        return ((addr - ADDR_TILT) / 64 < layers) ? 32'hFFFF : 0;
      if (addr >= ADDR_FIT) begin
        offset = (addr - ADDR_FIT) % 128;
        if (offset / 4 > FIT_C2) return 0;
        return ((addr - ADDR_FIT) / 128 < (1 << layers)) ? 32'hFFFF : 0;
      end
      return 0;
    endfunction

    function void write(int unsigned addr, bit [31:0] data);
      regs[addr] = data & field_mask(addr);
    endfunction

    function bit [31:0] read(int unsigned addr);
      return regs.exists(addr) ? regs[addr] : 32'd0;
    endfunction

    function int cfg_id();
      return int'(read(ADDR_CFG_ID));
    endfunction

    function bit link_enabled(int link);
      bit [31:0] enable = read(ADDR_LINK_ENABLE);
      return enable[link];
    endfunction

    function int unsigned timeout();
      return read(ADDR_TIMEOUT);
    endfunction

    function int unsigned event_limit();
      return read(ADDR_EVENT_LIMIT);
    endfunction

    function int unsigned budget();
      return read(ADDR_BUDGET);
    endfunction

    function longint yproj_c(int layer);
      return sext(read(ADDR_PROJ + 4 * layer), 12);
    endfunction

    function longint alpha_c(int layer);
      return sext(read(ADDR_PROJ + 4 * layer) >> 16, 12);
    endfunction

    function longint dy(int layer);
      return longint'(read(ADDR_WINDOW + 4 * layer) & 32'hFFF);
    endfunction

    function longint da(int layer);
      return longint'((read(ADDR_WINDOW + 4 * layer) >> 16) & 32'hFFF);
    endfunction

    function bit [31:0] cond(int k);
      return read(ADDR_COND + 16 * k);
    endfunction

    function longint qpt_limit(int k);
      return longint'(read(ADDR_COND + 16 * k + 4) & 32'hFFFF);
    endfunction

    function longint prescale(int k);
      return longint'(read(ADDR_COND + 16 * k + 8) & 32'hFFFF);
    endfunction

    function bit [3:0] zsel(int layer, int padrow, int channel);
      return 4'((read(ADDR_ZSEL + 64 * layer + 4 * padrow) >> (4 * channel)) & 32'hF);
    endfunction

    function longint tilt(int layer, int padrow);
      return sext(read(ADDR_TILT + 64 * layer + 4 * padrow), 16);
    endfunction

    function longint fit(int mask, int index);
      return sext(read(ADDR_FIT + 128 * mask + 4 * index), 16);
    endfunction
  endclass

  // APB ACCESS TIMING
  localparam int EVENT_COUNTERS = 12;
  localparam int EXCHANGE_EVENT_COUNTERS = 15;
  localparam int LINK_COUNTERS = 6;
  localparam int XCHG_SIDE_COUNTERS = 15;
  localparam int unsigned ADDR_TABLES = 32'h4000;
  localparam longint LOCK_NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  typedef enum int {
    ACCESS_DIRECT,  // RO, WO, RW and counters
    ACCESS_BANKED,
    ACCESS_TABLE,
    ACCESS_UNMAPPED
  } tt_access_e;

  // Kind of an address in the released register map, or with exchange set in the map that adds the
  // exchange registers. Entries beyond the build are mapped and read zero.
  function automatic tt_access_e access_kind(int unsigned addr, bit exchange = 0);
    int unsigned a = addr & 32'hFFFC;
    int counters = exchange ? EXCHANGE_EVENT_COUNTERS : EVENT_COUNTERS;
    if (a <= ADDR_VERSION) return ACCESS_DIRECT;
    if (exchange && (a == ADDR_COMMIT_AT || a == ADDR_LAST_EVNUM)) return ACCESS_DIRECT;
    if (a >= ADDR_EVENT_COUNTERS && a < ADDR_EVENT_COUNTERS + 4 * counters) return ACCESS_DIRECT;
    if (a >= ADDR_LINK_COUNTERS && a < ADDR_LINK_COUNTERS + 32 * MAX_LINKS && (a % 32) / 4 < LINK_COUNTERS)
      return ACCESS_DIRECT;
    if (exchange && a >= ADDR_XCHG_COUNTERS && a < ADDR_XCHG_COUNTERS + 128 &&
        (a % 64) / 4 < XCHG_SIDE_COUNTERS)
      return ACCESS_DIRECT;
    if (a >= ADDR_CFG_ID && a <= ADDR_BUDGET) return ACCESS_BANKED;
    if (exchange && (a == ADDR_XCHG_ENABLE || a == ADDR_XCHG_DEADLINE)) return ACCESS_BANKED;
    if (a >= ADDR_PROJ && a < ADDR_PROJ + 4 * MAX_LAYERS) return ACCESS_BANKED;
    if (exchange && a >= ADDR_EDGE && a < ADDR_EDGE + 4 * MAX_LAYERS) return ACCESS_BANKED;
    if (a >= ADDR_WINDOW && a < ADDR_WINDOW + 4 * MAX_LAYERS) return ACCESS_BANKED;
    if (a >= ADDR_COND && a < ADDR_COND + 16 * CONDITIONS && a % 16 != 12) return ACCESS_BANKED;
    if (exchange && a >= ADDR_XFORM_OFS && a < ADDR_XFORM_OFS + 128) return ACCESS_BANKED;
    if (a >= ADDR_ZSEL && a < ADDR_ZSEL + 64 * MAX_LAYERS) return ACCESS_BANKED;
    if (a >= ADDR_TILT && a < ADDR_TILT + 64 * MAX_LAYERS) return ACCESS_TABLE;
    if (a >= ADDR_FIT && (a % 128) / 4 <= FIT_C2) return ACCESS_TABLE;
    return ACCESS_UNMAPPED;
  endfunction

  function automatic string access_name(int unsigned addr, bit write, bit exchange = 0);
    string kind;
    case (access_kind(addr, exchange))
      ACCESS_DIRECT: kind = "direct register";
      ACCESS_BANKED: kind = "banked register";
      ACCESS_TABLE: kind = "table entry";
      default: kind = "unmapped address";
    endcase
    return $sformatf("%s of %s %04h", write ? "write" : "read", kind, addr);
  endfunction

  // Wait states of a transfer with the shadow free. The table addresses, mapped or not, are
  // answered over the table bus.
  function automatic int access_waits(int unsigned addr);
    return (addr & 32'hFFFF) >= ADDR_TABLES ? 3 : 1;
  endfunction

  // Writes that also wait while the shadow is locked or a commit or copy is pending
  function automatic bit access_held(int unsigned addr, bit write, bit exchange = 0);
    return write && (access_kind(addr, exchange) == ACCESS_BANKED || (addr & 32'hFFFF) >= ADDR_TABLES);
  endfunction

  // SHADOW LOCK
  // Swap and copy cycles of the commits, from the cycles in which events take the active bank and
  // release it. A commit requested in cycle d becomes ready in d + 1, a scheduled commit at its first
  // pretrigger after d at or after its number. It swaps in the first cycle s at or after that with
  // the shadow free, events that take the bank up to s hold the old one, and the copy follows in the
  // first cycle after both the swap and the last release. A write of either kind before the swap
  // cancels the request and takes its place. Two instances with different release offsets bound the
  // lock of the design from both sides.
  class tt_shadow_lock;
    int release_offset;
    int copy_delay;
    longint taken[$];  // cycle in which the event takes the active bank
    longint released[$];  // last cycle in which it holds its bank, LOCK_NEVER while unknown

    // requests, one entry per COMMIT or COMMIT_AT write
    longint requests[$];  // access cycle
    bit scheduled[$];
    int unsigned target[$];  // event number of a scheduled commit
    longint ready[$];
    bit late_write[$];  // the number had been sampled when it was written
    bit cancelled[$];
    longint swap_at[$];  // LOCK_NEVER while unknown or cancelled
    bit late_lock[$];  // the shadow was locked at the ready pretrigger

    // every sampled pretrigger, dropped ones included
    longint pre_cycles[$];
    int unsigned pre_numbers[$];

    // walk of the requests not yet settled
    longint swaps[$];
    longint copies[$];
    longint commits[$];  // last cycle before the swap counts as pending for a held write
    int first_request;
    int first_event;
    longint settled_swap;
    longint settled_copy;
    int swap_count;

    function new(int release_offset, int copy_delay);
      this.release_offset = release_offset;
      this.copy_delay = copy_delay;
      clear();
    endfunction

    function void clear();
      taken.delete();
      released.delete();
      requests.delete();
      scheduled.delete();
      target.delete();
      ready.delete();
      late_write.delete();
      cancelled.delete();
      swap_at.delete();
      late_lock.delete();
      pre_cycles.delete();
      pre_numbers.delete();
      first_request = 0;
      first_event = 0;
      settled_swap = -LOCK_NEVER;
      settled_copy = -LOCK_NEVER;
      swap_count = 0;
    endfunction

    function int add_event(longint cycle);
      taken.push_back(cycle);
      released.push_back(LOCK_NEVER);
      return taken.size() - 1;
    endfunction

    function void release_event(int index, longint cycle);
      released[index] = cycle;
    endfunction

    function void add_request(longint cycle, bit is_scheduled, int unsigned number);
      requests.push_back(cycle);
      scheduled.push_back(is_scheduled);
      target.push_back(number & 32'hFF_FFFF);
      ready.push_back(is_scheduled ? LOCK_NEVER : cycle + 1);
      late_write.push_back(is_scheduled && pre_cycles.size() > 0 &&
                           at_or_after(pre_numbers[pre_numbers.size()-1], number));
      cancelled.push_back(0);
      swap_at.push_back(LOCK_NEVER);
      late_lock.push_back(0);
    endfunction

    function void add_commit(longint cycle);
      add_request(cycle, 0, 0);
    endfunction

    // Called before the requests of the same cycle, as the pretrigger in the access cycle of a
    // COMMIT_AT write counts as sampled in or before it.
    function void add_scheduled(longint cycle, int unsigned number);
      add_request(cycle, 1, number);
    endfunction

    function void add_pretrigger(longint cycle, int unsigned number);
      int k = requests.size() - 1;
      pre_cycles.push_back(cycle);
      pre_numbers.push_back(number & 32'hFF_FFFF);
      if (k >= 0 && scheduled[k] && ready[k] >= LOCK_NEVER && cycle > requests[k] &&
          at_or_after(number, target[k]))
        ready[k] = cycle;
    endfunction

    // Commits whose copy ends before cycle limit - 2 no longer change and are dropped from the walk.
    function void schedule(longint limit);
      longint last_copy = settled_copy;
      int e = first_event;
      bit settling = 1;
      swaps.delete();
      copies.delete();
      commits.delete();
      for (int k = first_request; k < requests.size(); k++) begin
        longint swap;
        longint copy;
        longint drained = -LOCK_NEVER;
        if (ready[k] >= LOCK_NEVER || last_copy >= LOCK_NEVER) swap = LOCK_NEVER;
        else swap = ready[k] > last_copy + 1 ? ready[k] : last_copy + 1;

        // A cancelled request never becomes ready again, so it settles at once
        if (k + 1 < requests.size() && requests[k+1] < swap) begin
          cancelled[k] = 1;
          swap_at[k] = LOCK_NEVER;
          if (settling) first_request = k + 1;
          continue;
        end

        while (e < taken.size() && taken[e] <= swap) begin
          longint r = released[e] >= LOCK_NEVER ? LOCK_NEVER : released[e] + release_offset;
          if (r > drained) drained = r;
          e++;
        end
        if (swap >= LOCK_NEVER || drained >= LOCK_NEVER) copy = LOCK_NEVER;
        else copy = (swap > drained ? swap : drained) + 1 + copy_delay;
        cancelled[k] = 0;
        swap_at[k] = swap;
        late_lock[k] = scheduled[k] && swap < LOCK_NEVER && swap > ready[k];
        commits.push_back(scheduled[k] ? swap - 1 : requests[k]);
        swaps.push_back(swap);
        copies.push_back(copy);
        if (settling && copy < limit - 2) begin
          first_request = k + 1;
          first_event = e;
          settled_swap = swap;
          settled_copy = copy;
          swap_count++;
        end else settling = 0;
        last_copy = copy;
      end
    endfunction

    // Cycles from first on in which the shadow is locked or a commit or copy is pending. A commit
    // written while the previous copy is pending extends the lock.
    function longint held(longint first);
      longint last = first - 1;
      schedule(first);
      foreach (commits[k]) if (commits[k] + 1 <= last + 1 && copies[k] > last) last = copies[k];
      return last >= LOCK_NEVER ? LOCK_NEVER : last - first + 1;
    endfunction

    // The shadow holds the previous active bank between a swap and its copy
    function bit stale(longint cycle);
      schedule(cycle);
      foreach (commits[k]) if (cycle > swaps[k] && cycle <= copies[k]) return 1;
      return 0;
    endfunction

    // Active bank in a cycle, counting the swaps since reset. The walk lists the commits it settles.
    function int active_bank(longint cycle);
      int n = swap_count;
      schedule(cycle);
      foreach (commits[k]) if (swaps[k] < cycle) n++;
      return n % 2;
    endfunction

    // SCHEDULED COMMIT STATE
    // The next three return 2 where the cycle is on a boundary that the bounds leave open.
    function int last_request(longint cycle);
      for (int k = requests.size() - 1; k >= 0; k--) if (requests[k] < cycle) return k;
      return -1;
    endfunction

    // STATUS[2] with want_scheduled clear, STATUS[4] with it set
    function int pending(longint cycle, bit want_scheduled);
      int r;
      schedule(cycle);
      r = last_request(cycle);
      if (r < 0 || scheduled[r] != want_scheduled) return 0;
      // An unknown swap waits for a release that has not been seen yet, so it lies ahead.
      if (cancelled[r] || swap_at[r] >= LOCK_NEVER || cycle < swap_at[r]) return 1;
      return cycle > swap_at[r] ? 0 : 2;
    endfunction

    // STATUS[5], which the next write of COMMIT or COMMIT_AT clears
    function int status_late(longint cycle);
      int r;
      schedule(cycle);
      r = last_request(cycle);
      if (r < 0 || !scheduled[r]) return 0;
      if (late_write[r]) return 1;
      if (ready[r] >= LOCK_NEVER || cycle <= ready[r]) return 0;
      if (cancelled[r] || swap_at[r] >= LOCK_NEVER) return 2;
      if (swap_at[r] == ready[r]) return 0;
      return cycle > swap_at[r] ? 1 : 2;
    endfunction

    // Event counter 13. A late write counts even when a later write cancels it.
    function int late_commits(longint cycle);
      int n = 0;
      schedule(cycle);
      foreach (requests[k])
      if (requests[k] < cycle && scheduled[k] && (late_write[k] || (!cancelled[k] && late_lock[k]))) n++;
      return n;
    endfunction

    // A pretrigger from the ready one of a scheduled commit up to its swap takes the old bank.
    function bit late_window(longint cycle);
      schedule(cycle);
      foreach (requests[k])
      if (scheduled[k] && !cancelled[k] && ready[k] < LOCK_NEVER && cycle >= ready[k] && cycle < swap_at[k])
        return 1;
      return 0;
    endfunction

    // xchg_error from late COMMIT_AT writes on an event pretriggered in cycle pre_cycle, 2 where its
    // contribution word left in the access cycle or the two cycles after it
    function int write_flag(longint pre_cycle, int unsigned number, longint contrib_cycle);
      int result = 0;
      foreach (requests[k])
      if (scheduled[k] && late_write[k] && requests[k] >= pre_cycle && at_or_after(number, target[k])) begin
        if (contrib_cycle > requests[k] + 2) return 1;
        if (contrib_cycle >= requests[k]) result = 2;
      end
      return result;
    endfunction

    // LAST_EVNUM as it reads in a cycle, from the pretriggers sampled before it
    function logic [31:0] last_evnum(longint cycle);
      for (int n = pre_cycles.size() - 1; n >= 0; n--)
      if (pre_cycles[n] < cycle) return {1'b1, 7'd0, pre_numbers[n][23:0]};
      return '0;
    endfunction
  endclass

  // EVENT INPUT
  // Words are those the link attributed to the event, in arrival order, markers included.
  class tt_event_input;
    int unsigned evnum;
    logic [31:0] words[MAX_LINKS][$];
    logic parity[MAX_LINKS][$];
    bit timer_close[MAX_LINKS];
    bit processed;
    bit slotted;
    bit late_commit;  // took the old bank of a late scheduled commit, or a late write flagged it
    bit left_out[MAX_LINKS][int];  // edge words that an enabled output left out, by segment index
    bit [6:0] xchg_status[2];  // exchange status of the lower and upper side
    tt_config cfg;
  endclass

  typedef struct {
    int link;
    int layer;
    int half;
    int index;
    logic [31:0] data;
    longint y;
    longint defl;
    int padrow;
    int pid;
    longint yproj;
    longint alpha;
    int subchannel;
  } tt_entry_t;

  typedef struct {
    int channel;
    int lane;
    int mask;
    int half[MAX_LAYERS];
    int index[MAX_LAYERS];
    tt_entry_t reference;
  } tt_candidate_t;

  // EVENT RESULT
  class tt_event_result;
    int unsigned evnum;
    logic [63:0] contrib;  // late bit left at zero
    logic [63:0] records[$];
    string hits[$];  // per record, "<link>:<index> ..."
    longint qpt[$];
    int candidates;
    int survivors;
    logic [47:0] summary;  // enabled links only
    logic [3:0] link_errors[MAX_LINKS];  // timeout, framing, parity, capacity
    logic [31:0] stored[MAX_LINKS][$];
    bit usable[MAX_LINKS][$];
    int received[MAX_LINKS];
    int max_segments;
    tt_config cfg;
    logic [63:0] merger_header;  // dropped-packet field left at zero
    logic [63:0] merger_summary;
    logic [63:0] daq_prefix[$];  // header, link blocks, track block header
    logic [63:0] daq_trailer;
    logic [63:0] daq_overflow_header;  // packet of an event without a slot
  endclass

  // REFERENCE MODEL
  class tt_model;
    int layers;
    int links;
    int segs_per_link;
    longint prescale_counter[CONDITIONS];
    int lanes[$];

    function new(int layers, int segs_per_link);
      this.layers = layers;
      this.links = 2 * layers;
      this.segs_per_link = segs_per_link;
      reference_layers(layers, lanes);
      reset();
    endfunction

    function void reset();
      foreach (prescale_counter[k]) prescale_counter[k] = 0;
    endfunction

    static function bit key_less(input tt_entry_t a, input tt_entry_t b);
      if (a.subchannel != b.subchannel) return a.subchannel < b.subchannel;
      if (a.yproj != b.yproj) return a.yproj < b.yproj;
      if (a.half != b.half) return a.half < b.half;
      return a.index < b.index;
    endfunction

    static function bit rank_higher(input tt_candidate_t a, input tt_candidate_t b);
      int na = popcount(a.mask);
      int nb = popcount(b.mask);
      if (na != nb) return na > nb;
      if (a.channel != b.channel) return a.channel < b.channel;
      if (a.lane != b.lane) return a.lane < b.lane;
      return key_less(a.reference, b.reference);
    endfunction

    static function bit shares(input tt_candidate_t a, input tt_candidate_t b, input int layers);
      for (int i = 0; i < layers; i++)
      if (a.mask[i] && b.mask[i] && a.half[i] == b.half[i] && a.index[i] == b.index[i]) return 1;
      return 0;
    endfunction

    function void project(tt_config cfg, int link, int index, logic [31:0] data,
                          output tt_entry_t e);
      e.link = link;
      e.layer = link / 2;
      e.half = link % 2;
      e.index = index;
      e.data = data;
      e.y = sext(data[12:0], 13);
      e.defl = sext(data[19:13], 7);
      e.padrow = int'(data[23:20]);
      e.pid = int'(data[31:24]);
      e.yproj = e.y + ((cfg.yproj_c(e.layer) * e.defl + 32) >>> 6);
      e.alpha = sat12(e.defl + ((cfg.alpha_c(e.layer) * e.y + 2048) >>> 12));
      e.subchannel = 0;
    endfunction

    // Fit of one survivor, returns qpt and the PID sum.
    function void fit(tt_config cfg, input tt_candidate_t c,
                      const ref logic [31:0] seg[MAX_LINKS][$], output longint qpt,
                      output longint pid);
      longint yp[MAX_LAYERS];
      pid = 0;
      for (int i = 0; i < layers; i++) begin
        logic [31:0] w;
        yp[i] = 0;
        if (!c.mask[i]) continue;
        w = seg[2*i+c.half[i]][c.index[i]];
        yp[i] = sext(sext(w[12:0], 13) + cfg.tilt(i, int'(w[23:20])), 14);
        pid += longint'(w[31:24]);
      end
      fit_line(cfg, c.mask, yp, qpt);
    endfunction

    // Fit arithmetic from the tilt-corrected y of every hit layer of the mask
    function void fit_line(tt_config cfg, int mask, input longint yp[MAX_LAYERS],
                           output longint qpt);
      longint sum_a = 0;
      longint sum_b = 0;
      longint a, b, b2, t1, aa, ab, t2, s, p;
      for (int i = 0; i < layers; i++) begin
        if (!mask[i]) continue;
        sum_a += cfg.fit(mask, i) * yp[i];
        sum_b += cfg.fit(mask, 8 + i) * yp[i];
      end
      a  = sat16(sum_a >>> 11);
      b  = sat16(sum_b >>> 10);
      b2 = (b * b) >>> 15;
      if (b2 > 32767) b2 = 32767;
      t1  = sat16((a * (b2 - 32768)) >>> 15);
      aa  = (a * a) >>> 16;
      ab  = sat16((aa * b) >>> 15);
      t2  = sat16((ab * cfg.fit(mask, FIT_C2)) >>> 12);
      s   = sat16(t1 + t2);
      p   = sat16(s - ((s * (b2 >>> 1)) >>> 15));
      qpt = sat16((p * cfg.fit(mask, FIT_K)) >>> 14);
    endfunction

    // Summary field of one link, {timeout, framing or capacity, parity}
    static function logic [2:0] summary_bits(logic [3:0] errors);
      return {errors[3], errors[2] | errors[0], errors[1]};
    endfunction

    // A disabled link still closes the event, but none of its words is accepted, so it has no
    // capacity error and stores nothing.
    function void close_links(tt_event_input ev, tt_event_result r);
      for (int j = 0; j < links; j++) begin
        bit enabled = ev.cfg.link_enabled(j);
        int received = 0;
        bit framing = 0;
        bit parity = 0;
        bit capacity = 0;
        r.stored[j].delete();
        r.usable[j].delete();
        foreach (ev.words[j][n]) begin
          logic [31:0] w = ev.words[j][n];
          if (is_marker(w)) begin
            if (int'(w[31:16]) != received) framing = 1;
            continue;
          end
          if (!odd_parity(w, ev.parity[j][n])) parity = 1;
          if (enabled) begin
            if (received >= segs_per_link) capacity = 1;
            else begin
              r.stored[j].push_back(w);
              r.usable[j].push_back(odd_parity(w, ev.parity[j][n]));
            end
          end
          received++;
        end
        r.received[j] = received;
        r.link_errors[j] = {ev.timer_close[j], framing, parity, capacity};
      end
    endfunction

    // Close errors and DAQ packet. The testbench calls this again once the disabled links have
    // closed the event, as the link blocks and the trailer carry the close errors of every link.
    function void readout(tt_event_input ev, tt_event_result r);
      close_links(ev, r);
      daq_packet(ev, r);
    endfunction

    // DAQ packet from the close errors and stored words already in the result
    function void daq_packet(tt_event_input ev, tt_event_result r);
      tt_config cfg = ev.cfg;
      logic [47:0] closes = '0;
      logic [63:0] h = '0;
      r.daq_prefix.delete();
      h[63:62] = 2'b10;
      h[61] = !ev.slotted;
      h[60] = !ev.processed;
      h[59:50] = 10'(r.survivors);
      h[31:24] = 8'(cfg.cfg_id());
      h[23:0] = ev.evnum[23:0];
      r.daq_prefix.push_back(h);
      r.daq_overflow_header = h;
      r.daq_overflow_header[59:50] = '0;
      for (int j = 0; j < links; j++) begin
        logic [63:0] bh = '0;
        bh[61:58] = 4'(j);
        bh[57:54] = r.link_errors[j];
        bh[7:0]   = 8'(r.stored[j].size());
        r.daq_prefix.push_back(bh);
        for (int n = 0; n < r.stored[j].size(); n += 2)
        r.daq_prefix.push_back(
            {n + 1 < r.stored[j].size() ? r.stored[j][n+1] : 32'd0, r.stored[j][n]});
        closes[3*j+:3] = summary_bits(r.link_errors[j]);
      end
      h = '0;
      h[63:62] = 2'b01;
      h[9:0] = 10'(r.survivors);
      r.daq_prefix.push_back(h);
      r.daq_trailer = {2'b11, ev.xchg_status[1], ev.xchg_status[0], closes};
    endfunction

    function tt_event_result run(tt_event_input ev);
      tt_event_result r = new();
      tt_config cfg = ev.cfg;
      logic [31:0] seg[MAX_LINKS][$];  // accepted words within capacity, by index
      bit usable[MAX_LINKS][$];
      tt_entry_t stream[CHANNELS][MAX_LAYERS][$];
      tt_candidate_t cands[$];
      bit survive[$];
      logic [7:0] raw;
      logic [7:0] prescaled;
      bit link_error;
      bit timeout;

      r.evnum = ev.evnum;
      r.cfg = cfg;
      r.max_segments = 0;
      link_error = 0;
      timeout = 0;
      r.summary = '0;

      // Close errors and stored words
      close_links(ev, r);
      seg = r.stored;
      usable = r.usable;
      for (int j = 0; j < links; j++) begin
        if (!cfg.link_enabled(j)) continue;
        if (r.received[j] > r.max_segments) r.max_segments = r.received[j];
        r.summary[3*j+:3] = summary_bits(r.link_errors[j]);
        if (|r.link_errors[j][2:0]) link_error = 1;
        if (r.link_errors[j][3]) timeout = 1;
      end

      r.candidates = 0;
      r.survivors = 0;
      raw = '0;
      prescaled = '0;

      if (ev.processed) begin
        // Projection and z-channel streams
        for (int j = 0; j < links; j++)
        foreach (seg[j][n]) begin
          tt_entry_t e;
          if (!usable[j][n] || ev.left_out[j].exists(n)) continue;
          project(cfg, j, n, seg[j][n], e);
          for (int c = 0; c < CHANNELS; c++) begin
            bit [3:0] z = cfg.zsel(e.layer, e.padrow, c);
            int pos;
            if (!z[3]) continue;
            e.subchannel = int'(z[2:0]);
            pos = stream[c][e.layer].size();
            while (pos > 0 && key_less(e, stream[c][e.layer][pos-1])) pos--;
            stream[c][e.layer].insert(pos, e);
          end
        end

        // Track finding
        for (int c = 0; c < CHANNELS; c++)
        foreach (lanes[l]) begin
          int ref_layer = lanes[l];
          foreach (stream[c][ref_layer][n]) begin
            tt_candidate_t cand;
            tt_entry_t rf = stream[c][ref_layer][n];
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
              int seen = 0;
              if (i == ref_layer) continue;
              foreach (stream[c][i][m]) begin
                tt_entry_t e = stream[c][i][m];
                if (e.subchannel < rf.subchannel) continue;
                if (e.subchannel > rf.subchannel) break;
                if (e.yproj > rf.yproj + cfg.dy(i)) break;
                if (e.yproj < rf.yproj - cfg.dy(i)) continue;
                seen++;
                if (abs64(e.alpha - rf.alpha) <= cfg.da(i)) begin
                  cand.mask |= 1 << i;
                  cand.half[i]  = e.half;
                  cand.index[i] = e.index;
                  break;
                end
                if (seen == 2) break;
              end
            end
            if (popcount(cand.mask) >= 4) cands.push_back(cand);
          end
        end
        r.candidates = cands.size();

        // Duplicate removal
        foreach (cands[a]) begin
          bit keep = 1;
          foreach (cands[b])
          if (b != a && rank_higher(cands[b], cands[a]) && shares(cands[a], cands[b], layers)) begin
            keep = 0;
            break;
          end
          survive.push_back(keep);
        end

        // Fit, records and conditions
        begin
          int n_pass[CONDITIONS];
          int n_pos [CONDITIONS];
          int n_neg [CONDITIONS];
          foreach (n_pass[k]) begin
            n_pass[k] = 0;
            n_pos[k]  = 0;
            n_neg[k]  = 0;
          end
          foreach (cands[n]) begin
            longint qpt, pid;
            logic [63:0] rec;
            string hit_list;
            if (!survive[n]) continue;
            fit(cfg, cands[n], seg, qpt, pid);
            rec = '0;
            rec[63:62] = 2'b01;
            rec[61:46] = 16'(qpt);
            rec[45:35] = 11'(pid);
            rec[34:27] = 8'(cands[n].mask);
            rec[26:25] = 2'(cands[n].channel);
            rec[24:22] = 3'(cands[n].lane);
            rec[21] = 1'(cands[n].reference.half);
            rec[20:14] = 7'(cands[n].reference.index);
            rec[13:0] = 14'(cands[n].reference.yproj);
            r.records.push_back(rec);
            r.qpt.push_back(qpt);
            hit_list = "";
            for (int i = 0; i < layers; i++)
            if (cands[n].mask[i])
              hit_list = {
                hit_list, $sformatf(" %0d:%0d", 2 * i + cands[n].half[i], cands[n].index[i])
              };
            r.hits.push_back(hit_list);
            for (int k = 0; k < CONDITIONS; k++) begin
              bit [31:0] cw = cfg.cond(k);
              int hits = popcount(cands[n].mask);
              bit charge_ok;
              if (abs64(qpt) > cfg.qpt_limit(k)) continue;
              if (pid < longint'(cw[15:8]) * hits) continue;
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
          r.survivors = r.records.size();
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
        end
      end

      // Contribution word
      r.contrib = '0;
      r.contrib[23:0] = ev.evnum[23:0];
      r.contrib[31:24] = 8'(cfg.cfg_id());
      r.contrib[39:32] = raw;
      r.contrib[47:40] = prescaled;
      r.contrib[48] = |prescaled;
      r.contrib[50] = link_error;
      r.contrib[51] = timeout;
      r.contrib[52] = !ev.slotted;
      r.contrib[53] = !ev.processed;
      r.contrib[CONTRIB_XCHG_ERROR] = ev.processed && (ev.late_commit || |ev.xchg_status[0] ||
                                                       |ev.xchg_status[1]);
      r.contrib[63:56] = r.survivors > 255 ? 8'd255 : 8'(r.survivors);

      // Merger header
      r.merger_header = '0;
      r.merger_header[63:62] = 2'b10;
      r.merger_header[53:44] = 10'(r.survivors);
      r.merger_header[31:24] = 8'(cfg.cfg_id());
      r.merger_header[23:0] = ev.evnum[23:0];

      r.merger_summary = {2'b11, 14'd0, r.summary};

      daq_packet(ev, r);
      return r;
    endfunction
  endclass

endpackage
