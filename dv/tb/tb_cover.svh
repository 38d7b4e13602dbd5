// COVER POINTS
localparam int STROBE_MATCHED = 0;
localparam int STROBE_LOST = 1;
localparam int STROBE_STRAY = 2;
localparam int NO_PRETRIGGER = -1;

// Corner cases of a processed event, taken from its stimulus and the model's result
covergroup corner_cg with function sample (bit overlap, bit equal_yproj, bit boundary);
  option.per_instance = 1;
  zchannel_overlap: coverpoint overlap {bins seen = {1};}
  equal_yproj_layers: coverpoint equal_yproj {bins seen = {1};}
  half_chamber_boundary: coverpoint boundary {bins seen = {1};}
endgroup

covergroup saturation_cg with function sample (logic [15:0] qpt);
  option.per_instance = 1;
  qpt_saturated: coverpoint qpt {
    bins positive = {16'h7FFF};
    bins negative = {16'h8000};
  }
endgroup

covergroup contrib_cg with function sample (logic [63:0] word);
  option.per_instance = 1;
  trigger: coverpoint word[48] {bins set = {1};}
  late: coverpoint word[49] {bins set = {1};}
  link_error: coverpoint word[50] {bins set = {1};}
  timeout: coverpoint word[51] {bins set = {1};}
  overflow: coverpoint word[52] {bins set = {1};}
  not_processed: coverpoint word[53] {bins set = {1};}
  buffer_overflow: coverpoint word[53:52] {
    bins processed = {2'b01};
    bins not_processed = {2'b11};
  }
endgroup

// Header beat of a DAQ packet, {overflow, not processed, TLAST}
covergroup daq_cg with function sample (logic [2:0] form);
  option.per_instance = 1;
  packet_form: coverpoint form {
    bins full = {3'b000};
    bins overflow_header = {3'b101, 3'b111};
    bins not_processed = {3'b010};
  }
endgroup

covergroup merger_cg with function sample (logic [7:0] dropped);
  option.per_instance = 1;
  merger_drop: coverpoint dropped {bins reported = {[1 : 255]};}
endgroup

covergroup strobe_cg with function sample (int level, int fate);
  option.per_instance = 1;
  strobe_level: coverpoint level {
    bins l1 = {1};
    bins l2 = {2};
  }
  strobe_fate: coverpoint fate {
    bins matched = {STROBE_MATCHED};
    bins lost = {STROBE_LOST};
    bins stray = {STROBE_STRAY};
  }
  level_fate: cross strobe_level, strobe_fate;
endgroup

// Pretrigger offset is counted from the access cycle of the commit write
covergroup commit_cg with function sample (bit marker, int pretrigger_offset);
  option.per_instance = 1;
  commit_on_marker: coverpoint marker {bins same_cycle = {1};}
  commit_meets_pretrigger: coverpoint pretrigger_offset {
    bins access_cycle = {0};
    bins cycle_after = {1};
  }
endgroup

// Close of an awaited event on one receiver lane, as the exchange model gives it
covergroup xchg_close_cg with function sample (tt_xchg_close_t status);
  option.per_instance = 1;
  clean: coverpoint status == '0 {bins seen = {1};}
  parity: coverpoint status.parity {bins seen = {1};}
  framing: coverpoint status.framing {bins seen = {1};}
  count: coverpoint status.count {bins seen = {1};}
  capacity: coverpoint status.capacity {bins seen = {1};}
  missing: coverpoint status.missing {bins seen = {1};}
  timeout: coverpoint status.timeout {bins seen = {1};}
  not_processed: coverpoint status.not_processed {bins seen = {1};}
  disabled: coverpoint status.disabled {bins seen = {1};}
  truncated: coverpoint status.truncated {bins seen = {1};}
  deadline: coverpoint status.deadline {bins seen = {1};}
  mismatch: coverpoint status.mismatch {bins seen = {1};}
endgroup

// Output of one side for an event, from the exchange model
covergroup xchg_send_cg with function sample (bit truncated, bit deadline);
  option.per_instance = 1;
  truncation: coverpoint truncated {bins seen = {1};}
  deadline_close: coverpoint deadline {bins seen = {1};}
endgroup

// Ownership of a survivor of the model with imported hits. A tie has as many local as imported
// hits.
covergroup ownership_cg with function sample (bit tie, bit ceded);
  option.per_instance = 1;
  ceded_track: coverpoint ceded {bins seen = {1};}
  tie: coverpoint {tie, ceded} {
    bins kept = {2'b10};
    bins ceded = {2'b11};
  }
endgroup

// Landing of a scheduled commit that was not cancelled, from the lock model
covergroup schedule_cg with function sample (bit late);
  option.per_instance = 1;
  landing: coverpoint late {
    bins on_time = {0};
    bins late = {1};
  }
endgroup

corner_cg corner_cover = new();
xchg_close_cg xchg_close_cover = new();
xchg_send_cg xchg_send_cover = new();
schedule_cg schedule_cover = new();
ownership_cg ownership_cover = new();
int ownership_seen[3];  // ceded, tie kept, tie ceded
saturation_cg saturation_cover = new();
contrib_cg contrib_cover = new();
daq_cg daq_cover = new();
merger_cg merger_cover = new();
strobe_cg strobe_cover = new();
commit_cg commit_cover = new();
longint last_commit_access;

// Link bits of the half-chambers a track's hits lie on, from the model's "<link>:<index>" list
function automatic int hit_halves(string hits);
  int halves = 0;
  int link = -1;
  for (int n = 0; n < hits.len(); n++) begin
    byte c = hits[n];
    if (c == " ") link = 0;
    else if (c == ":") begin
      if (link >= 0) halves |= 1 << (link % 2);
      link = -1;
    end else if (link >= 0 && c >= "0" && c <= "9") link = 10 * link + int'(c - "0");
    else link = -1;  // an imported hit, named lo or up
  end
  return halves;
endfunction

// Segments the finder can use, as the specification counts them, projected and sorted into
// the z-channels of the event's configuration
function automatic void sample_corners(tt_tb_event ev, tt_config cfg);
  int unsigned layer_masks[longint];
  bit overlap = 0;
  bit equal_yproj = 0;
  bit boundary = 0;
  for (int j = 0; j < LINKS; j++) begin
    if (!cfg.link_enabled(j)) continue;
    foreach (ev.words[j][n]) begin
      tt_entry_t e;
      int members = 0;
      if (is_marker(ev.words[j][n]) || n >= SEGS_PER_LINK) break;
      if (!odd_parity(ev.words[j][n], ev.parity[j][n])) continue;
      model.project(cfg, j, n, ev.words[j][n], e);
      for (int c = 0; c < CHANNELS; c++) begin
        bit [3:0] z = cfg.zsel(e.layer, e.padrow, c);
        longint key;
        if (!z[3]) continue;
        members++;
        key = (longint'(c) << 40) | (longint'(z[2:0]) << 32) | longint'(e.yproj & 32'hFFFF_FFFF);
        if (layer_masks.exists(key) && (layer_masks[key] & ~(32'd1 << e.layer)) != 0)
          equal_yproj = 1;
        if (layer_masks.exists(key)) layer_masks[key] |= 32'd1 << e.layer;
        else layer_masks[key] = 32'd1 << e.layer;
      end
      if (members > 1) overlap = 1;
    end
  end
  foreach (ev.result.hits[n]) if (hit_halves(ev.result.hits[n]) == 3) boundary = 1;
  corner_cover.sample(overlap, equal_yproj, boundary);
endfunction

// Commit write at the ports, with a marker or pretrigger in its access cycle or a pretrigger after it
function automatic void sample_commit();
  bit access = psel && penable && pready && pwrite && paddr == 16'(ADDR_COMMIT) && pwdata[0];
  bit marker = 0;
  for (int j = 0; j < LINKS; j++) if (link_valid[j] && is_marker(link_data[j])) marker = 1;
  if (access) begin
    commit_cover.sample(marker, pretrigger ? 0 : NO_PRETRIGGER);
    last_commit_access = cycle;
  end else if (pretrigger && cycle == last_commit_access + 1) commit_cover.sample(0, 1);
endfunction

// Every scheduled commit that swapped, once at the end of the run
function automatic void sample_schedules();
  lock_late.schedule(cycle);
  foreach (lock_late.requests[k])
    if (lock_late.scheduled[k] && !lock_late.cancelled[k] && lock_late.swap_at[k] < LOCK_NEVER)
      schedule_cover.sample(lock_late.late_write[k] || lock_late.late_lock[k]);
endfunction

function automatic void sample_ownership(tt_xchg_result x);
  foreach (x.found[n]) begin
    int local_hits = 0;
    int imported = 0;
    if (!x.survives[n]) continue;
    for (int i = 0; i < LAYERS; i++)
      if (x.found[n].mask[i]) begin
        if (x.found[n].half[i] < SOURCE_LOWER) local_hits++;
        else imported++;
      end
    if (imported == 0) continue;
    ownership_cover.sample(local_hits == imported, !x.kept[n]);
    if (!x.kept[n]) ownership_seen[0]++;
    if (local_hits == imported) ownership_seen[x.kept[n] ? 1 : 2]++;
  end
endfunction
