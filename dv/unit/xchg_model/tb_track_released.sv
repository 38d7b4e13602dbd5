// Check that tracking with imports ranks and reports as the released model when nothing is exchanged.
module tb_track_released;
  import tt_model_pkg::*;
  import tt_xchg_model_pkg::*;
  import tt_track_xchg_model_pkg::*;
  import tt_tb_pkg::*;

  localparam int ReportLimit = 20;

  int errors = 0;
  int compared_events = 0;
  int compared_records = 0;

  function automatic void mismatch(string what);
    errors++;
    if (errors <= ReportLimit) $display("MISMATCH: %s", what);
  endfunction

  function automatic void split_list(string text, output string items[$]);
    int start = 0;
    items.delete();
    for (int n = 0; n <= text.len(); n++)
    if (n == text.len() || text[n] == ",") begin
      if (n > start) items.push_back(text.substr(start, n - 1));
      start = n + 1;
    end
  endfunction

  // Ports of one event, one word per cycle on each link
  function automatic void port_words(tt_tb_case_event item, output tt_xchg_port_t port[$]);
    port.delete();
    for (int j = 0; j < MAX_LINKS; j++)
    foreach (item.words[j][k]) port.push_back('{j, longint'(k + 1), item.words[j][k], item.parity[j][k]});
  endfunction

  function automatic void compare(string where, tt_event_result want, tt_xchg_result got);
    if (got.contrib !== want.contrib)
      mismatch($sformatf("%s: contribution %016h, released %016h", where, got.contrib, want.contrib));
    if (got.merger_header !== want.merger_header || got.merger_summary !== want.merger_summary)
      mismatch($sformatf("%s: merger header or summary differs", where));
    if (got.daq_trailer !== want.daq_trailer)
      mismatch($sformatf("%s: trailer %016h, released %016h", where, got.daq_trailer, want.daq_trailer));
    if (got.daq_prefix.size() != want.daq_prefix.size())
      mismatch($sformatf("%s: %0d DAQ beats, released %0d", where, got.daq_prefix.size(),
                         want.daq_prefix.size()));
    else
      foreach (got.daq_prefix[n])
      if (got.daq_prefix[n] !== want.daq_prefix[n])
        mismatch($sformatf("%s: DAQ beat %0d differs", where, n));
    if (got.candidates != want.candidates)
      mismatch($sformatf("%s: %0d candidates, released %0d", where, got.candidates, want.candidates));
    if (got.ceded != 0) mismatch($sformatf("%s: %0d tracks ceded", where, got.ceded));
    if (got.records.size() != want.records.size()) begin
      mismatch($sformatf("%s: %0d records, released %0d", where, got.records.size(),
                         want.records.size()));
      return;
    end
    foreach (got.records[n]) begin
      compared_records++;
      if (got.records[n] !== want.records[n] || got.hits[n] != want.hits[n])
        mismatch($sformatf("%s record %0d: %016h%s, released %016h%s", where, n, got.records[n],
                           got.hits[n], want.records[n], want.hits[n]));
    end
  endfunction

  function automatic void run_case(string path);
    tt_tb_case file = new();
    tt_xchg_config quiet;
    tt_xchg_config open_sides;
    tt_model released;
    tt_track_xchg_model tracking[2];
    string variant[2] = '{"reset", "empty bands"};
    int first_record = compared_records;

    if (!file.load(path)) $fatal(1, "case file %s not loaded", path);
    quiet = new(file.layers);
    foreach (file.writes[n]) quiet.write(file.writes[n].addr, file.writes[n].data);
    open_sides = new(file.layers);
    open_sides.regs = quiet.regs;
    open_sides.write(ADDR_XCHG_ENABLE, 32'hF);
    released = new(file.layers, file.segs_per_link);
    foreach (tracking[v]) tracking[v] = new(file.layers, file.segs_per_link);

    foreach (file.items[e]) begin
      tt_event_input ev = new();
      tt_event_result want;
      tt_xchg_port_t port[$];
      ev.evnum = file.items[e].evnum;
      ev.processed = 1;
      ev.slotted = 1;
      ev.late_commit = 0;
      ev.cfg = quiet;
      for (int j = 0; j < MAX_LINKS; j++) begin
        ev.words[j] = file.items[e].words[j];
        ev.parity[j] = file.items[e].parity[j];
        ev.timer_close[j] = 0;
      end
      want = released.run(ev);
      port_words(file.items[e], port);

      // Exchange registers at reset, then every input and output enabled with empty bands
      for (int v = 0; v < 2; v++) begin
        tt_xchg_event xev = new();
        tt_xchg_result got;
        if (v == 1) begin
          ev.cfg = open_sides;
          for (int side = 0; side < SIDES; side++)
          xev.out[side] = send(open_sides, file.segs_per_link, side, ev.evnum, 1, 0,
                               last_close(open_sides, port), port);
        end
        got = tracking[v].run_exchange(ev, xev);
        compare($sformatf("%s event %0d %s", path, ev.evnum, variant[v]), want, got);
      end
      compared_events++;
    end
    $display("%s: %0d events, %0d records", path, file.items.size(),
             (compared_records - first_record) / 2);
  endfunction

  // RANK ORDER ACROSS A BOUNDARY
  // Reference R_X of sector 0 and R_Y of sector 1 on layer 2 tie in yproj in both frames, and both
  // complete the same four hits, two from each sector. The transforms are exact, so the stream key
  // puts the local reference first in each block and both would keep a track.
  function automatic void ring_pair(output tt_xchg_config cfg, output tt_xchg_port_t port[2][$]);
    int y_of[2][MAX_LAYERS] = '{'{4000, 4000, 4000, 0, 0, 0, 0, 0}, '{0, 0, -4000, -4000, -4000, 0, 0, 0}};
    bit hit_of[2][MAX_LAYERS] = '{'{1, 1, 1, 0, 0, 0, 0, 0}, '{0, 0, 1, 1, 1, 0, 0, 0}};
    cfg = new(6);
    cfg.write(ADDR_CFG_ID, 32'h21);
    cfg.write(ADDR_XCHG_ENABLE, 32'hF);
    for (int i = 0; i < 6; i++) begin
      cfg.write(ADDR_PROJ + 4 * i, 0);
      cfg.write(ADDR_WINDOW + 4 * i, {4'd0, 12'd2047, 4'd0, 12'd10});
      cfg.write(ADDR_ZSEL + 64 * i, 32'h8);
      cfg.write(ADDR_EDGE + 4 * i, {2'd0, 14'(3000), 2'd0, 14'(-3000)});
      cfg.write(ADDR_XFORM_OFS + 64 * SIDE_LOWER + 8 * i, 32'(14'(-8000)));
      cfg.write(ADDR_XFORM_OFS + 64 * SIDE_UPPER + 8 * i, 32'(14'(8000)));
      cfg.write(ADDR_XFORM_MUL + 64 * SIDE_LOWER + 8 * i, 32'd1);
      cfg.write(ADDR_XFORM_MUL + 64 * SIDE_UPPER + 8 * i, 32'd1);
    end
    for (int s = 0; s < 2; s++) begin
      int count[MAX_LINKS];
      port[s].delete();
      foreach (count[j]) count[j] = 0;
      for (int i = 0; i < 6; i++)
      if (hit_of[s][i]) begin
        logic [31:0] w = make_segment(40, 0, 0, y_of[s][i]);
        port[s].push_back('{2 * i, longint'(10 + i), w, ~^w});
        count[2*i]++;
      end
      for (int j = 0; j < 12; j++) begin
        logic [31:0] m = make_marker(count[j]);
        port[s].push_back('{j, 40, m, ~^m});
      end
    end
  endfunction

  function automatic void rank_order();
    tt_xchg_config cfg;
    tt_xchg_port_t port[2][$];
    tt_xchg_output out[2][SIDES];
    tt_xchg_result x[2];
    int kept_total = 0;
    ring_pair(cfg, port);

    for (int s = 0; s < 2; s++)
    for (int side = 0; side < SIDES; side++)
    out[s][side] = send(cfg, 64, side, 77, 1, 0, last_close(cfg, port[s]), port[s]);

    for (int s = 0; s < 2; s++) begin
      tt_event_input ev = new();
      tt_xchg_event xev = new();
      tt_track_xchg_model block = new(6, 64);
      int side = s == 0 ? SIDE_UPPER : SIDE_LOWER;
      int number = 0;
      ev.evnum = 77;
      ev.processed = 1;
      ev.slotted = 1;
      ev.late_commit = 0;
      ev.cfg = cfg;
      foreach (ev.timer_close[j]) ev.timer_close[j] = 0;
      foreach (port[s][n]) begin
        ev.words[port[s][n].link].push_back(port[s][n].data);
        ev.parity[port[s][n].link].push_back(port[s][n].parity);
      end
      xev.out = out[s];
      for (int layer = 0; layer < 6; layer++) begin
        number = 0;
        foreach (out[1-s][1-side].lanes[layer][b]) begin
          tt_xchg_beat_t beat = out[1-s][1-side].lanes[layer][b];
          tt_xchg_import_t moved;
          if (beat.link < 0) continue;
          transform(cfg, side, layer, beat.data, moved);
          moved.evnum = 77;
          moved.index = number;
          moved.half = beat.half;
          xev.imports[side][layer].push_back(moved);
          number++;
        end
      end
      x[s] = block.run_exchange(ev, xev);
      kept_total += x[s].records.size();
      $display("sector %0d: %0d candidates, %0d kept%s, %0d ceded", s, x[s].candidates,
               x[s].records.size(), x[s].records.size() > 0 ? x[s].hits[0] : "", x[s].ceded);
    end

    // Both blocks keep the candidate of R_X, which sector 0 owns with three local hits
    if (kept_total != 1 || x[0].records.size() != 1 || x[1].ceded != 1)
      mismatch($sformatf("the boundary track is kept %0d times, %0d by sector 0", kept_total,
                         x[0].records.size()));
    else if (x[0].hits[0] != " 0:0 2:0 4:0 up3:0 up4:0" || x[0].records[0][63:62] != 2'b01)
      mismatch($sformatf("sector 0 keeps%s with record %016h", x[0].hits[0], x[0].records[0]));
    compared_records += kept_total;
  endfunction

  initial begin
    string list;
    string paths[$];
    if ($test$plusargs("rank_order")) begin
      rank_order();
      if (errors != 0) $fatal(1, "%0d mismatches in the rank order across the boundary", errors);
      $display("TEST PASSED");
      $finish;
    end
    if (!$value$plusargs("cases=%s", list)) list = "dv/tests/cases/hand_small.txt";
    split_list(list, paths);
    foreach (paths[n]) run_case(paths[n]);
    $display("%0d cases, %0d events, %0d records compared", paths.size(), compared_events,
             compared_records);
    if (compared_records == 0) $fatal(1, "no record compared");
    if (errors != 0) $fatal(1, "%0d mismatches against the released model", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
