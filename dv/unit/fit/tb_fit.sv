// Testbench of the fit pipelines and their tables against an integer model of the fit.
module tb_fit;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned LINKS = tt_links(BUILD);
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned EDGE_SEGS = tt_edge_segs(BUILD);
  localparam int unsigned PIPES = MAX_CHANNELS;
  localparam int unsigned MASKS = 2 ** LAYERS;
  localparam int unsigned LATENCY = 19;  // the request register and 18 stages
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned SeedTables = 32'h7ab1_e5e5;
  localparam int unsigned SeedRandom = 32'h0f17_0001;
  localparam int unsigned SeedExtreme = 32'h0f17_e7e7;
  localparam int unsigned SeedImports = 32'h0f17_1a9e;

  // Reference layers of the lanes at six layers
  localparam int unsigned RefLayer[8] = '{2, 3, 1, 0, 0, 0, 0, 0};

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // DEVICES UNDER TEST
  tt_tbl_req_t tbl_req;
  tt_tbl_rsp_t tbl_rsp;
  logic active_bank;
  logic bank_copy;
  logic [PIPES-1:0] coef_rd_bank;
  logic [PIPES-1:0][MAX_LAYERS-1:0] coef_rd_mask;
  tt_coef_t [PIPES-1:0] coef;
  logic [PIPES-1:0] tilt_rd_bank;
  logic [PIPES-1:0][LAYERS-1:0][SOURCES-1:0] tilt_rd_source;
  logic [PIPES-1:0][LAYERS-1:0][SOURCES-1:0][PADROW_W-1:0] word_padrow;
  logic [PIPES-1:0][LAYERS-1:0][COEF_W-1:0] tilt;
  logic [PIPES-1:0] fit_valid;
  tt_fit_req_t [PIPES-1:0] fit_req;
  logic [1:0] be_cfg_bank;
  tt_store_rd_t [PIPES-1:0][LAYERS-1:0] seg_rd;
  tt_stored_seg_t [PIPES-1:0][LINKS-1:0] seg_rd_data;
  tt_import_rd_t [PIPES-1:0][1:0][LAYERS-1:0] imp_rd;
  tt_stored_import_t [PIPES-1:0][1:0][LAYERS-1:0] imp_rd_data;
  logic [PIPES-1:0] res_valid;
  tt_fit_res_t [PIPES-1:0] res;

  tt_fit_tables #(
      .BUILD    (BUILD),
      .tbl_req_t(tt_tbl_req_t),
      .tbl_rsp_t(tt_tbl_rsp_t)
  ) u_tables (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tbl_req_i       (tbl_req),
      .tbl_rsp_o       (tbl_rsp),
      .active_bank_i   (active_bank),
      .bank_copy_i     (bank_copy),
      .coef_rd_bank_i  (coef_rd_bank),
      .coef_rd_mask_i  (coef_rd_mask),
      .coef_o          (coef),
      .tilt_rd_bank_i  (tilt_rd_bank),
      .tilt_rd_source_i(tilt_rd_source),
      .word_padrow_i   (word_padrow),
      .tilt_o          (tilt)
  );

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_fit
    tt_fit #(
        .BUILD(BUILD)
    ) u_fit (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .fit_valid_i     (fit_valid[pipe]),
        .fit_req_i       (fit_req[pipe]),
        .be_cfg_bank_i   (be_cfg_bank),
        .seg_rd_o        (seg_rd[pipe]),
        .seg_rd_data_i   (seg_rd_data[pipe]),
        .imp_rd_o        (imp_rd[pipe]),
        .imp_rd_data_i   (imp_rd_data[pipe]),
        .coef_rd_bank_o  (coef_rd_bank[pipe]),
        .coef_rd_mask_o  (coef_rd_mask[pipe]),
        .coef_i          (coef[pipe]),
        .tilt_rd_bank_o  (tilt_rd_bank[pipe]),
        .tilt_rd_source_o(tilt_rd_source[pipe]),
        .tilt_i          (tilt[pipe]),
        .res_valid_o     (res_valid[pipe]),
        .res_o           (res[pipe])
    );

    for (genvar layer = 0; layer < LAYERS; layer++) begin : g_word_padrow
      assign word_padrow[pipe][layer][SOURCE_HALF0] = seg_rd_data[pipe][2*layer].padrow;
      assign word_padrow[pipe][layer][SOURCE_HALF1] = seg_rd_data[pipe][2*layer+1].padrow;
      assign word_padrow[pipe][layer][SOURCE_LOWER] = imp_rd_data[pipe][0][layer].padrow;
      assign word_padrow[pipe][layer][SOURCE_UPPER] = imp_rd_data[pipe][1][layer].padrow;
    end
  end

  // The reads of a request leave the fit in the cycle after the request.
  logic [PIPES-1:0] fit_valid_q;
  tt_fit_req_t [PIPES-1:0] fit_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_valid_q <= '0;
    end else begin
      fit_valid_q <= fit_valid;
    end
  end

  always @(posedge clk) fit_req_q <= fit_req;

  // SEGMENT STORE MODEL
  tt_stored_seg_t store[2][LINKS][SEGS];

  always @(posedge clk) begin
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      for (int link = 0; link < LINKS; link++) begin
        tt_store_rd_t address;
        address = seg_rd[pipe][link/2];
        seg_rd_data[pipe][link] <= int'(address.index) < SEGS ?
            store[address.be_bank][link][address.index[$clog2(
            SEGS
        )-1:0]] : tt_stored_seg_t'($urandom);
      end
    end
  end

  // IMPORT STORE MODEL
  // One store per side with both banks, entries of y', pad row and PID by import index. A read
  // marked valid must be exactly one of the request's imported hits on that side. Reads past the
  // store return a scrambled word without drawing from the random generator, so the requests of
  // the tests without imports stay as they were.
  tt_stored_import_t imports[2][2][LAYERS][EDGE_SEGS];  // [bank][side][layer][index]
  int unsigned import_reads;

  initial
    forever begin
      @(posedge clk);
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        for (int side = 0; side < 2; side++) begin
          for (int layer = 0; layer < int'(LAYERS); layer++) begin
            tt_import_rd_t address;
            bit expected;
            address = imp_rd[pipe][side][layer];
            imp_rd_data[pipe][side][layer] <= int'(address.index) < EDGE_SEGS ?
                imports[address.be_bank][side][layer][address.index[$clog2(EDGE_SEGS)-1:0]] :
                tt_stored_import_t'(cycle * 64'h9e37_79b9 + 64'(16 * pipe + 8 * side + layer));
            expected = rst_n && fit_valid_q[pipe] && fit_req_q[pipe].cand.mask[layer]
                && int'(fit_req_q[pipe].cand.segid[layer].source) == 2 + side;
            if (rst_n && address.valid !== expected) begin
              $error("pipe %0d side %0d layer %0d: import read valid %0b, expected %0b", pipe, side,
                     layer, address.valid, expected);
              errors++;
            end
            if (expected && (address.be_bank !== fit_req_q[pipe].cand.be_bank
                || 32'(address.index) != 32'(fit_req_q[pipe].cand.segid[layer].index))) begin
              $error("pipe %0d side %0d layer %0d: import read of bank %0d index %0d", pipe, side,
                     layer, address.be_bank, address.index);
              errors++;
            end
            if (expected) import_reads++;
          end
        end
      end
    end

  // The model loops run to these variables rather than to constants, which keeps the simulator
  // from unrolling them.
  int mask_count = MASKS;
  int padrow_count = NUM_PADROWS;
  int link_count = LINKS;
  int seg_count = SEGS;
  int max_layer_count = MAX_LAYERS;

  // TABLE MODEL
  // Entries by register address: TILT[bank][layer][padrow], FIT[bank][mask][j] with j as in the map.
  int tilt_m[2][MAX_LAYERS][NUM_PADROWS];
  int fit_m[2][MASKS][18];
  logic shadow;

  assign shadow = !active_bank;

  function automatic int signed_word(logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic bit fit_entry_in_build(int mask, int j);
    if (mask >= int'(MASKS)) return 0;
    if (j < 8) return j < int'(LAYERS);
    if (j < 16) return j - 8 < int'(LAYERS);
    return 1;
  endfunction

  // TABLE BUS
  task automatic bus_access(input bit write, input int addr, input int wdata, output int rdata,
                            output bit error);
    int wait_cycles;
    @(negedge clk);
    tbl_req.valid = 1'b1;
    tbl_req.write = write;
    tbl_req.addr  = 16'(addr);
    tbl_req.wdata = wdata;
    wait_cycles   = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!tbl_rsp.ready && wait_cycles < 20);
    if (!tbl_rsp.ready) begin
      $error("table bus: no response to 0x%04h", addr);
      errors++;
    end
    rdata = tbl_rsp.rdata;
    error = tbl_rsp.error;
    @(negedge clk);
    tbl_req = '0;
  endtask

  task automatic bus_write(input int addr, input int wdata);
    int rdata;
    bit error;
    bus_access(1'b1, addr, wdata, rdata, error);
    checks++;
    if (error) begin
      $error("table write to 0x%04h answered with an error (data 0x%08h)", addr, rdata);
      errors++;
    end
  endtask

  task automatic bus_expect(input int addr, input int expected, input bit expected_error);
    int rdata;
    bit error;
    bus_access(1'b0, addr, 0, rdata, error);
    checks++;
    if (error !== expected_error || (!expected_error && rdata !== expected)) begin
      $error("table read 0x%04h: got 0x%08h error %0d, expected 0x%08h error %0d", addr, rdata,
             error, expected, expected_error);
      errors++;
    end
  endtask

  function automatic int tilt_addr(int layer, int padrow);
    return 'h4000 + 64 * layer + 4 * padrow;
  endfunction

  function automatic int fit_addr(int mask, int j);
    return 'h8000 + 128 * mask + 4 * j;
  endfunction

  task automatic write_tilt(int layer, int padrow, int value);
    bus_write(tilt_addr(layer, padrow), value);
    if (layer < int'(LAYERS)) tilt_m[shadow][layer][padrow] = signed_word(16'(value));
  endtask

  task automatic write_fit(int mask, int j, int value);
    bus_write(fit_addr(mask, j), value);
    if (fit_entry_in_build(mask, j)) fit_m[shadow][mask][j] = signed_word(16'(value));
  endtask

  task automatic check_shadow();
    for (int layer = 0; layer < max_layer_count; layer++) begin
      for (int padrow = 0; padrow < padrow_count; padrow++) begin
        bus_expect(tilt_addr(layer, padrow), tilt_m[shadow][layer][padrow] & 'hffff, 1'b0);
      end
    end
    for (int mask = 0; mask < mask_count; mask++) begin
      for (int j = 0; j < 18; j++) begin
        bus_expect(fit_addr(mask, j), fit_m[shadow][mask][j] & 'hffff, 1'b0);
      end
    end
  endtask

  // Profiles: 0 moderate, 1 full range, 2 extremes only
  function automatic int draw_coef(int profile);
    case (profile)
      0: return int'($urandom_range(0, 2047)) - 1024;
      1: return int'($urandom_range(0, 65535)) - 32768;
      default: begin
        case ($urandom_range(
            0, 3
        ))
          0: return -32768;
          1: return 32767;
          2: return int'($urandom_range(0, 65535)) - 32768;
          default: return int'($urandom_range(0, 255)) - 128;
        endcase
      end
    endcase
  endfunction

  task automatic load_shadow(int profile);
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      for (int padrow = 0; padrow < padrow_count; padrow++) begin
        write_tilt(layer, padrow, profile == 0 ? int'($urandom_range(0, 511)) - 256 : draw_coef(
                   profile));
      end
    end
    for (int mask = 0; mask < mask_count; mask++) begin
      for (int j = 0; j < 18; j++) begin
        if (fit_entry_in_build(mask, j)) write_fit(mask, j, draw_coef(j >= 16 ? 1 : profile));
      end
    end
  endtask

  task automatic bank_swap_and_copy();
    @(negedge clk);
    active_bank = !active_bank;
    @(negedge clk);
    bank_copy = 1'b1;
    @(negedge clk);
    bank_copy = 1'b0;
    for (int layer = 0; layer < max_layer_count; layer++) begin
      for (int padrow = 0; padrow < padrow_count; padrow++) begin
        tilt_m[shadow][layer][padrow] = tilt_m[!shadow][layer][padrow];
      end
    end
    for (int mask = 0; mask < mask_count; mask++) begin
      for (int j = 0; j < 18; j++) fit_m[shadow][mask][j] = fit_m[!shadow][mask][j];
    end
  endtask

  // FIT MODEL
  // Steps that must saturate at both signs in the extreme run. The product terms ab and p cannot
  // leave 16 bits, and t1 saturates only for a = -32768 with b2 = 0, which a directed table covers.
  localparam string SaturatingSteps[5] = '{"a", "b", "t2", "s", "qpt"};
  localparam string ImportOutcomes[7] = '{
      "kept without imports",
      "kept with more local hits",
      "kept on a tie",
      "ceded on a tie",
      "ceded with more imported hits",
      "lower import reference",
      "upper import reference"
  };
  int sat_hi[string];
  int sat_lo[string];

  function automatic longint sat16(string name, longint value);
    if (value > 32767) begin
      sat_hi[name] = sat_hi.exists(name) ? sat_hi[name] + 1 : 1;
      return 32767;
    end
    if (value < -32768) begin
      sat_lo[name] = sat_lo.exists(name) ? sat_lo[name] + 1 : 1;
      return -32768;
    end
    return value;
  endfunction

  function automatic longint wrap14(longint value);
    longint low;
    low = value & 'h3fff;
    return low >= 'h2000 ? low - 'h4000 : low;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the record keeps only the low bits of the model values
  function automatic tt_fit_res_t model_fit(tt_fit_req_t req, logic cfg_bank);
    tt_fit_res_t result;
    longint sum_a, sum_b, a, b, b2, t1, aa, ab, t2, s, p, qpt, pid, yp;
    int mask, hits, local_hits, imported_hits;
    bit lower_import;
    tt_segid_t ref_seg;
    mask          = int'(req.cand.mask);
    sum_a         = 0;
    sum_b         = 0;
    pid           = 0;
    hits          = 0;
    local_hits    = 0;
    imported_hits = 0;
    lower_import  = 0;
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      if (req.cand.mask[layer]) begin
        longint y;
        int padrow;
        int source;
        source = int'(req.cand.segid[layer].source);
        if (source < 2) begin
          tt_stored_seg_t seg;
          seg = store[req.cand.be_bank][2*layer+source][req.cand.segid[layer].index[$clog2(
              SEGS)-1:0]];
          y = longint'($signed(seg.y));
          padrow = int'(seg.padrow);
          pid += longint'(seg.pid);
          local_hits++;
        end else begin
          tt_stored_import_t entry;
          entry = imports[req.cand.be_bank][source-2][layer][req.cand.segid[layer].index[$clog2(
              EDGE_SEGS)-1:0]];
          y = longint'($signed(entry.y));
          padrow = int'(entry.padrow);
          pid += longint'(entry.pid);
          imported_hits++;
          if (source == 2) lower_import = 1;
        end
        yp = wrap14(y + longint'(tilt_m[cfg_bank][layer][padrow]));
        sum_a += longint'(fit_m[cfg_bank][mask][layer]) * yp;
        sum_b += longint'(fit_m[cfg_bank][mask][8+layer]) * yp;
        hits++;
      end
    end
    a  = sat16("a", sum_a >>> 11);
    b  = sat16("b", sum_b >>> 10);
    b2 = (b * b) >>> 15;
    if (b2 > 32767) b2 = 32767;
    t1                      = sat16("t1", (a * (b2 - 32768)) >>> 15);
    aa                      = (a * a) >>> 16;
    ab                      = sat16("ab", (aa * b) >>> 15);
    t2                      = sat16("t2", (ab * longint'(fit_m[cfg_bank][mask][17])) >>> 12);
    s                       = sat16("s", t1 + t2);
    p                       = sat16("p", s - ((s * (b2 >>> 1)) >>> 15));
    qpt                     = sat16("qpt", (p * longint'(fit_m[cfg_bank][mask][16])) >>> 14);
    ref_seg                 = req.cand.segid[RefLayer[req.cand.lane]];
    result                  = '0;
    result.cslot            = req.cslot;
    result.gen              = req.gen;
    result.be_bank          = req.cand.be_bank;
    result.hits             = 4'(hits);
    result.ceded            = !(local_hits > imported_hits
                                || (local_hits == imported_hits && !lower_import));
    result.record.kind      = ref_seg.source[1] ? 2'b00 : 2'b01;
    result.record.qpt       = 16'(qpt);
    result.record.pid_sum   = 11'(pid);
    result.record.mask      = req.cand.mask;
    result.record.channel   = req.cand.channel;
    result.record.lane      = req.cand.lane;
    result.record.ref_half  = ref_seg.source[0];
    result.record.ref_index = ref_seg.index;
    result.record.ref_yproj = req.cand.ref_yproj;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // RESULT CHECK
  typedef struct {
    longint unsigned due;
    tt_fit_res_t expected;
  } pending_t;

  pending_t pending[PIPES][$];
  int unsigned results;

  // Ownership outcomes issued, by the cases of the rule
  int outcome[string];

  /* verilator lint_off UNUSEDSIGNAL */  // the tally needs only the sources of the request
  function automatic void tally_outcome(tt_fit_req_t req);
    int local_hits;
    int imported_hits;
    bit lower_import;
    string name;
    tt_segid_t ref_seg;
    local_hits = 0;
    imported_hits = 0;
    lower_import = 0;
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      if (req.cand.mask[layer]) begin
        if (req.cand.segid[layer].source[1]) imported_hits++;
        else local_hits++;
        if (req.cand.segid[layer].source == SOURCE_LOWER) lower_import = 1;
      end
    end
    if (imported_hits == 0) name = "kept without imports";
    else if (local_hits > imported_hits) name = "kept with more local hits";
    else if (local_hits == imported_hits && !lower_import) name = "kept on a tie";
    else if (local_hits == imported_hits) name = "ceded on a tie";
    else name = "ceded with more imported hits";
    outcome[name] = outcome.exists(name) ? outcome[name] + 1 : 1;
    ref_seg = req.cand.segid[RefLayer[req.cand.lane]];
    if (ref_seg.source[1]) begin
      name = ref_seg.source[0] ? "upper import reference" : "lower import reference";
      outcome[name] = outcome.exists(name) ? outcome[name] + 1 : 1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int pipe = 0; pipe < PIPES; pipe++) begin
          if (pending[pipe].size() != 0 && pending[pipe][0].due < cycle) begin
            $error("pipe %0d: result due in cycle %0d missing", pipe, pending[pipe][0].due);
            errors++;
            void'(pending[pipe].pop_front());
          end
          if (res_valid[pipe]) begin
            checks++;
            results++;
            if (pending[pipe].size() == 0) begin
              $error("pipe %0d: unexpected result", pipe);
              errors++;
            end else begin
              pending_t head;
              head = pending[pipe].pop_front();
              if (head.due != cycle || res[pipe] !== head.expected) begin
                $error("pipe %0d cycle %0d (due %0d): got %p expected %p", pipe, cycle, head.due,
                       res[pipe], head.expected);
                errors++;
              end
            end
          end
        end
      end
    end

  // STIMULUS
  int masks_list[$];
  int import_share = 0;  // percent of hits taken from the import stores

  function automatic tt_fit_req_t draw_request(int mask);
    tt_fit_req_t req;
    int lanes[$];
    req = '0;
    req.cslot = CSLOT_W'($urandom_range(0, tt_cand_slots(BUILD) - 1));
    req.gen = GEN_W'($urandom);
    req.cand.be_bank = 1'($urandom);
    req.cand.channel = CHANNEL_W'($urandom_range(0, 2));
    req.cand.mask = MAX_LAYERS'(mask);
    for (int lane = 0; lane < 3; lane++) begin
      if (mask[RefLayer[lane]]) lanes.push_back(lane);
    end
    req.cand.lane = LANE_W'(lanes[$urandom_range(0, lanes.size()-1)]);
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      if (mask[layer] && import_share != 0 && $urandom_range(0, 99) < import_share) begin
        req.cand.segid[layer].source = $urandom_range(0, 1) == 1 ? SOURCE_UPPER : SOURCE_LOWER;
        req.cand.segid[layer].index = INDEX_W'($urandom_range(0, EDGE_SEGS - 1));
      end else if (mask[layer]) begin
        req.cand.segid[layer].source = $urandom_range(0, 1) == 1 ? SOURCE_HALF1 : SOURCE_HALF0;
        req.cand.segid[layer].index = INDEX_W'($urandom_range(0, SEGS - 1));
      end
    end
    req.cand.ref_sub   = SUB_W'($urandom);
    req.cand.ref_yproj = YPROJ_W'($urandom);
    return req;
  endfunction

  task automatic fill_store(int profile);
    for (int bank = 0; bank < 2; bank++) begin
      for (int link = 0; link < link_count; link++) begin
        for (int index = 0; index < seg_count; index++) begin
          store[bank][link][index] = tt_stored_seg_t'($urandom);
          if (profile == 2 && $urandom_range(0, 1) == 1) begin
            store[bank][link][index].y = $urandom_range(0, 1) == 1 ? 13'h0fff : 13'h1000;
          end
        end
      end
    end
  endtask

  // Profile 2 puts y' at its limits and next to them
  task automatic fill_imports(int profile);
    for (int bank = 0; bank < 2; bank++) begin
      for (int side = 0; side < 2; side++) begin
        for (int layer = 0; layer < int'(LAYERS); layer++) begin
          for (int index = 0; index < int'(EDGE_SEGS); index++) begin
            imports[bank][side][layer][index] = tt_stored_import_t'($urandom);
            if (profile == 2 && $urandom_range(0, 1) == 1) begin
              case ($urandom_range(0, 3))
                0: imports[bank][side][layer][index].y = 14'sh1fff;
                1: imports[bank][side][layer][index].y = 14'sh2000;
                2: imports[bank][side][layer][index].y = 14'sh1ffe;
                default: imports[bank][side][layer][index].y = 14'sh2001;
              endcase
            end
          end
        end
      end
    end
  endtask

  task automatic run_fits(int count);
    int issued;
    issued = 0;
    while (issued < count) begin
      @(negedge clk);
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        fit_valid[pipe] = 1'b0;
        if (issued < count && $urandom_range(0, 3) != 0) begin
          pending_t item;
          int mask;
          if (masks_list.size() == 0) begin
            for (int m = 0; m < mask_count; m++) begin
              if ($countones(m) >= 4) masks_list.push_back(m);
            end
            masks_list.shuffle();
          end
          mask = masks_list.pop_front();
          fit_valid[pipe] = 1'b1;
          fit_req[pipe] = draw_request(mask);
          item.due = cycle + longint'(LATENCY);
          item.expected = model_fit(fit_req[pipe], be_cfg_bank[fit_req[pipe].cand.be_bank]);
          tally_outcome(fit_req[pipe]);
          pending[pipe].push_back(item);
          issued++;
        end else begin
          fit_req[pipe] = tt_fit_req_t'({$urandom, $urandom, $urandom, $urandom});
        end
      end
    end
    @(negedge clk);
    fit_valid = '0;
    repeat (LATENCY + 4) @(negedge clk);
  endtask

  // SEQUENCES
  task automatic test_tables();
    void'($urandom(SeedTables));
    // Unmapped addresses
    bus_expect('h0000, 0, 1'b1);
    bus_expect('h2000, 0, 1'b1);
    bus_expect('h4200, 0, 1'b1);
    bus_expect('h7ffc, 0, 1'b1);
    bus_expect(fit_addr(3, 18), 0, 1'b1);
    bus_expect(fit_addr(255, 31), 0, 1'b1);
    // Entries beyond the build read zero and take no writes
    write_tilt(7, 3, 'h1234);
    bus_expect(tilt_addr(7, 3), 0, 1'b0);
    write_fit(MASKS, 0, 'h1234);
    bus_expect(fit_addr(MASKS, 0), 0, 1'b0);
    write_fit(5, 7, 'h1234);
    bus_expect(fit_addr(5, 7), 0, 1'b0);
    write_fit(5, 15, 'h1234);
    bus_expect(fit_addr(5, 15), 0, 1'b0);
    // Upper data bits are dropped
    write_fit(9, 16, 'hdead_8001);
    bus_expect(fit_addr(9, 16), 'h8001, 1'b0);
    // Full shadow load, swap and copy
    load_shadow(1);
    check_shadow();
    bank_swap_and_copy();
    check_shadow();
    write_tilt(0, 0, 'h0777);
    write_fit(63, 17, 'h0555);
    check_shadow();
    bank_swap_and_copy();
    check_shadow();
  endtask

  task automatic test_fits(int seed, int profile, int count);
    void'($urandom(seed));
    fill_store(profile);
    load_shadow(profile);
    bank_swap_and_copy();
    load_shadow(profile == 0 ? 1 : profile);
    be_cfg_bank = 2'b10;
    run_fits(count);
    be_cfg_bank = 2'b01;
    run_fits(count);
    be_cfg_bank = {active_bank, active_bank};
    run_fits(count);
  endtask

  // Hits from both import stores beside local ones, so that every case of the ownership rule
  // and both import kinds of reference occur
  task automatic test_imports(int seed, int profile, int count);
    void'($urandom(seed));
    fill_store(profile);
    fill_imports(profile);
    load_shadow(profile);
    bank_swap_and_copy();
    load_shadow(profile == 0 ? 1 : profile);
    import_share = 45;
    be_cfg_bank = 2'b10;
    run_fits(count);
    import_share = 100;
    be_cfg_bank = 2'b01;
    run_fits(count / 4);
    import_share = 20;
    be_cfg_bank = {active_bank, active_bank};
    run_fits(count);
    import_share = 0;
  endtask

  // Every A at -32768 and every B at zero on hits at y = 4095 give a = -32768 and b2 = 0.
  task automatic test_t1_saturation();
    for (int layer = 0; layer < int'(LAYERS); layer++) begin
      for (int padrow = 0; padrow < padrow_count; padrow++) write_tilt(layer, padrow, 0);
    end
    for (int mask = 0; mask < mask_count; mask++) begin
      for (int j = 0; j < 18; j++) begin
        if (fit_entry_in_build(mask, j)) begin
          write_fit(mask, j, j < 8 ? -32768 : j < 16 ? 0 : draw_coef(1));
        end
      end
    end
    bank_swap_and_copy();
    for (int bank = 0; bank < 2; bank++) begin
      for (int link = 0; link < link_count; link++) begin
        for (int index = 0; index < seg_count; index++) store[bank][link][index].y = 13'h0fff;
      end
    end
    be_cfg_bank = {active_bank, active_bank};
    run_fits(200);
    checks++;
    if (!sat_hi.exists("t1")) begin
      $error("t1 never saturated");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!(test_name inside {"all", "tables", "random", "extreme", "imports"})) begin
      $fatal(1, "unknown test %s", test_name);
    end
    cycle        = 0;
    errors       = 0;
    import_reads = 0;
    checks       = 0;
    results      = 0;
    rst_n        = 1'b0;
    tbl_req      = '0;
    active_bank  = 1'b0;
    bank_copy    = 1'b0;
    fit_valid    = '0;
    fit_req      = '0;
    be_cfg_bank  = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < max_layer_count; layer++) begin
        for (int padrow = 0; padrow < padrow_count; padrow++) tilt_m[bank][layer][padrow] = 0;
      end
      for (int mask = 0; mask < mask_count; mask++) begin
        for (int j = 0; j < 18; j++) fit_m[bank][mask][j] = 0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_name inside {"all", "tables"}) test_tables();
    if (test_name inside {"all", "random"}) begin
      test_fits(SeedRandom, 0, 1500);
      test_fits(SeedRandom + 1, 1, 1500);
    end
    if (test_name inside {"all", "extreme"}) begin
      test_fits(SeedExtreme, 2, 2000);
      test_t1_saturation();
    end
    if (test_name inside {"all", "imports"}) begin
      test_imports(SeedImports, 0, 1500);
      test_imports(SeedImports + 1, 2, 1500);
      foreach (outcome[name]) $display("%s: %0d", name, outcome[name]);
      $display("%0d import store reads", import_reads);
      foreach (ImportOutcomes[index]) begin
        if (!outcome.exists(ImportOutcomes[index])) begin
          $error("no fit %s", ImportOutcomes[index]);
          errors++;
        end
      end
    end

    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (pending[pipe].size() != 0) begin
        $error("pipe %0d: %0d results missing", pipe, pending[pipe].size());
        errors++;
      end
    end
    if (test_name inside {"all", "extreme"}) begin
      foreach (sat_hi[name]) $display("saturated high %s: %0d", name, sat_hi[name]);
      foreach (sat_lo[name]) $display("saturated low %s: %0d", name, sat_lo[name]);
      foreach (SaturatingSteps[index]) begin
        string name;
        name = SaturatingSteps[index];
        if (!sat_hi.exists(name) || !sat_lo.exists(name)) begin
          $error("%s never saturated at both signs", name);
          errors++;
        end
      end
    end
    $display("%0d checks, %0d fit results, %0d errors", checks, results, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
