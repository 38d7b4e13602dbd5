// Unit testbench of the register file, the configuration banks and the table bus.
module tb_cfg;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned LINKS = tt_links(BUILD);
  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned EVENT_COUNTERS = 15;
  localparam int unsigned LINK_COUNTERS = 6;
  localparam int unsigned XCHG_COUNTERS = 15;
  localparam int unsigned XOUT_INC_W = $clog2(LINKS + 1);
  localparam int unsigned EDGE_SEGS = tt_xchg_model_pkg::edge_segs(LAYERS);
  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 4'(EDGE_SEGS), 2'd0, 6'(BUILD.events), 8'(BUILD.segs_per_link - 1), 4'd0, 4'(LAYERS)
  };
  localparam logic [31:0] VERSION = {8'd0, 8'd1, 8'd1, 8'd0};  // 1.1.0

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  string test_name;
  string seed_name;

  // DUT PORTS
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  tt_evcfg_t [1:0] evcfg;
  logic active_bank;
  logic bank_copy;
  logic bank_acquire;
  logic bank_release;
  logic bank_release_bank;
  tt_ctrl_t ctrl;
  tt_tbl_req_t tbl_req;
  tt_tbl_rsp_t tbl_rsp;
  logic busy;
  logic [SLOT_W:0] slots_free;
  logic [QIDX_W:0] queue_free;
  tt_event_count_t event_count;
  tt_link_count_t [MAX_LINKS-1:0] link_count;
  tt_xchg_cfg_t [1:0] xcfg;
  tt_commit_at_t commit_at;
  tt_evnum_valid_t commit_late;
  tt_xin_count_t [1:0] xin_count;
  logic [1:0][XOUT_INC_W-1:0] xout_sent;
  logic [1:0][XOUT_INC_W-1:0] xout_truncated;
  logic [1:0][XOUT_INC_W-1:0] xout_late;

  tt_cfg #(
      .BUILD    (BUILD),
      .tbl_req_t(tt_tbl_req_t),
      .tbl_rsp_t(tt_tbl_rsp_t)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (4'hF),
      .pprot_i            (3'd0),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .evcfg_o            (evcfg),
      .active_bank_o      (active_bank),
      .bank_copy_o        (bank_copy),
      .bank_acquire_i     (bank_acquire),
      .bank_release_i     (bank_release),
      .bank_release_bank_i(bank_release_bank),
      .ctrl_o             (ctrl),
      .xcfg_o             (xcfg),
      .commit_at_o        (commit_at),
      .pretrigger_i       (port_pretrigger),
      .pretrigger_evnum_i (port_evnum),
      .commit_late_o      (commit_late),
      .tbl_req_o          (tbl_req),
      .tbl_rsp_i          (tbl_rsp),
      .busy_i             (busy),
      .slots_free_i       (slots_free),
      .queue_free_i       (queue_free),
      .event_count_i      (event_count),
      .link_count_i       (link_count),
      .xin_count_i        (xin_count),
      .xout_sent_i        (xout_sent),
      .xout_truncated_i   (xout_truncated),
      .xout_late_i        (xout_late)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check(bit condition, string message);
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  // REGISTER MAP MODEL
  typedef enum {
    KIND_NONE,
    KIND_RO,
    KIND_WO,
    KIND_RW,
    KIND_BANKED,
    KIND_TABLE
  } kind_e;

  // Kind, reset value and writable bits of an address, written from the register map
  logic [31:0] reset_value;
  logic [31:0] mask;

  function automatic kind_e map_kind(logic [15:0] addr);
    int unsigned offset;
    reset_value = '0;
    mask = '0;
    addr[1:0] = 2'b00;
    if (addr == 16'h0000) begin
      reset_value = 32'h5454_5031;
      return KIND_RO;
    end
    if (addr == 16'h0004) begin
      reset_value = BUILD_VALUE;
      return KIND_RO;
    end
    if (addr == 16'h001C) begin
      reset_value = VERSION;
      return KIND_RO;
    end
    if (addr == 16'h0008 || addr == 16'h0014 || addr == 16'h0024) return KIND_RO;
    if (addr == 16'h0020) begin
      mask = 32'h00FF_FFFF;
      return KIND_RW;
    end
    if (addr == 16'h000C || addr == 16'h0018) return KIND_WO;
    if (addr == 16'h0010) begin
      reset_value = 32'h0000_0101;
      mask = 32'h0000_7F3F;
      return KIND_RW;
    end
    if (int'(addr) >= 'h40 && int'(addr) < 'h40 + 4 * EVENT_COUNTERS) return KIND_RO;
    if (addr >= 16'h0100 && addr < 16'h0300 && int'(addr[4:2]) < LINK_COUNTERS) return KIND_RO;
    if (addr >= 16'h0300 && addr < 16'h0380 && int'(addr[5:2]) < XCHG_COUNTERS) return KIND_RO;
    case (addr)
      16'h1000: mask = 32'h0000_00FF;
      16'h1004: begin
        mask = 32'((1 << LINKS) - 1);
        reset_value = mask;
      end
      16'h1008: begin
        mask = 32'h0000_FFFF;
        reset_value = 256;
      end
      16'h100C: begin
        mask = 32'h0000_FFFF;
        reset_value = 4096;
      end
      16'h1010: begin
        mask = 32'h0000_FFFF;
        reset_value = 192;
      end
      16'h1014: mask = 32'h0000_000F;
      16'h1018: begin
        mask = 32'h0000_FFFF;
        reset_value = 1024;
      end
      default:  ;
    endcase
    if (addr inside {16'h1000, 16'h1004, 16'h1008, 16'h100C, 16'h1010, 16'h1014, 16'h1018}) begin
      return KIND_BANKED;
    end
    if (addr >= 16'h1060 && addr < 16'h1080) begin
      offset = 32'(addr[4:2]);
      mask = offset < LAYERS ? 32'h3FFF_3FFF : '0;
      reset_value = offset < LAYERS ? 32'h1000_3000 : '0;
      return KIND_BANKED;
    end
    if (addr >= 16'h1200 && addr < 16'h1280) begin
      offset = 32'(addr[5:3]);
      mask = offset >= LAYERS ? '0 : addr[2] ? 32'h000F_FFFF : 32'h00FF_3FFF;
      return KIND_BANKED;
    end
    if (addr >= 16'h1040 && addr < 16'h1060 || addr >= 16'h1080 && addr < 16'h10A0) begin
      offset = 32'(addr[4:2]);
      mask   = offset < LAYERS ? 32'h0FFF_0FFF : '0;
      return KIND_BANKED;
    end
    if (addr >= 16'h1100 && addr < 16'h1180 && addr[3:2] != 2'd3) begin
      mask = addr[3:2] == 2'd0 ? 32'hF000_FFFF : 32'h0000_FFFF;
      return KIND_BANKED;
    end
    if (addr >= 16'h1400 && addr < 16'h1600) begin
      offset = 32'(addr[8:6]);
      mask   = offset < LAYERS ? 32'h0000_0FFF : '0;
      return KIND_BANKED;
    end
    if (addr >= 16'h4000) return KIND_TABLE;
    return KIND_NONE;
  endfunction

  // TABLE OWNER MODEL
  // Tilt entries for the build's layers and fit entries for every mask, random latency
  logic [15:0] table_model[logic [15:0]];
  int unsigned table_requests;
  int unsigned table_delay;  // cycles the owner added to the last answer
  bit shadow_locked_model;

  function automatic bit table_mapped(logic [15:0] addr);
    if (int'(addr) >= 'h4000 && int'(addr) < 'h4000 + 64 * LAYERS) return 1'b1;
    if (addr >= 16'h8000 && addr < 16'h8000 + 128 * (1 << LAYERS) && addr[6:2] < 18) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    tbl_rsp = '0;
    forever begin
      @(posedge clk);
      tbl_rsp <= '0;
      if (rst_n && tbl_req.valid && !tbl_rsp.ready) begin
        tt_tbl_req_t request;
        int unsigned delay;
        request = tbl_req;
        table_requests++;
        if (request.write) check(!shadow_locked_model, "table write while the shadow is locked");
        delay = $urandom_range(3);
        repeat (delay) begin
          @(posedge clk);
          check(tbl_req == request, "table request changed while waiting");
        end
        table_delay = delay;
        tbl_rsp.ready <= 1'b1;
        tbl_rsp.error <= !table_mapped(request.addr);
        tbl_rsp.rdata <= '0;
        if (table_mapped(request.addr)) begin
          if (request.write) table_model[request.addr] = request.wdata[15:0];
          else if (table_model.exists(request.addr))
            tbl_rsp.rdata <= {16'd0, table_model[request.addr]};
        end
      end
    end
  end

  // APB MASTER
  int unsigned last_wait;
  logic [31:0] last_rdata;
  logic last_error;

  task automatic apb_access(bit write, logic [15:0] addr, logic [31:0] wdata);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    last_wait = 0;
    @(posedge clk);
    while (!pready) begin
      last_wait++;
      @(posedge clk);
    end
    last_rdata = prdata;
    last_error = pslverr;
    if (write && addr == 16'h000C && wdata[0]) begin
      commit_pending_model = 1'b1;
    end
    if (write && addr == 16'h0020) begin
      commit_pending_model = 1'b0;
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    apb_access(1'b1, addr, data);
    check(last_error == expect_error, $sformatf("write %h: PSLVERR %b", addr, last_error));
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    apb_access(1'b0, addr, '0);
    data = last_rdata;
    check(last_error == expect_error, $sformatf("read %h: PSLVERR %b", addr, last_error));
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    check(data == expected, $sformatf("read %h: %h, expected %h", addr, data, expected));
  endtask

  // APB WAIT STATES
  // The owner above answers one cycle after a request when it adds no delay, as the table owner of
  // the block does, so every cycle it adds is one more wait state. The lock follows the sequencer
  // side below: an event is pretriggered in the cycle before its acquire and holds its bank up to
  // the cycle of its release.
  tt_model_pkg::tt_shadow_lock lock_early;
  tt_model_pkg::tt_shadow_lock lock_late;
  int lock_users[2][$];  // lock model indices of the open events per bank
  longint monitor_cycle;
  bit apb_open;
  bit apb_across_reset;
  longint apb_setup;
  int unsigned apb_waits;
  bit apb_write_seen;
  logic [15:0] apb_addr_seen;
  int unsigned apb_table_requests;
  int unsigned apb_checked;
  bit apb_scheduled_seen;  // STATUS[4] in the first cycle of the access phase
  bit scheduled_monitor;
  bit scheduled_last;
  longint scheduled_written;
  logic active_monitor;


  // A COMMIT write in the landing cycle was entered one iteration before its landing is seen
  function automatic void add_landing(tt_model_pkg::tt_shadow_lock lock, longint landing);
    if (lock.requests.size() != 0 && lock.requests[$] > landing) begin
      lock.requests.insert(lock.requests.size() - 1, landing);
    end else begin
      lock.add_commit(landing);
    end
  endfunction

  task automatic apb_complete();
    longint first = apb_setup + 1;
    int unsigned addr = 32'(apb_addr_seen);
    longint least = longint'(tt_model_pkg::access_waits(addr));
    longint most;
    string what = $sformatf("%s with setup in cycle %0d", tt_model_pkg::access_name(addr, apb_write_seen),
                            apb_setup);
    if (addr >= tt_model_pkg::ADDR_TABLES) begin
      check(table_requests == apb_table_requests + 1, $sformatf(
            "%s: %0d table requests", what, table_requests - apb_table_requests));
      least += longint'(table_delay);
    end
    most = least;
    if (tt_model_pkg::access_held(addr, apb_write_seen) && !apb_scheduled_seen) begin
      least += lock_early.held(first);
      most += lock_late.held(first);
    end
    if (least == most)
      check(longint'(apb_waits) == least, $sformatf("%s: %0d wait states, expected %0d", what,
            apb_waits, least));
    else
      check(longint'(apb_waits) >= least && longint'(apb_waits) <= most, $sformatf(
            "%s: %0d wait states, expected %0d to %0d", what, apb_waits, least, most));
    if (psel && pwrite && paddr == 16'h000C && pwdata[0]) begin
      lock_early.add_commit(monitor_cycle);
      lock_late.add_commit(monitor_cycle);
    end
    apb_checked++;
    apb_open = 1'b0;
  endtask

  initial begin
    lock_early = new(-1, 0);
    lock_late = new(1, 1);
    monitor_cycle = 0;
    apb_open = 1'b0;
    apb_across_reset = 1'b0;
    apb_checked = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        check(!pready, "PREADY high during reset");
        lock_early.clear();
        lock_late.clear();
        lock_users[0].delete();
        lock_users[1].delete();
        scheduled_monitor = 1'b0;
        scheduled_last = 1'b0;
        scheduled_written = -1;
        active_monitor = 1'b0;
        apb_open = 1'b0;
        apb_across_reset = psel;
      end else begin
        // A swap while a scheduled commit was pending is its landing. The lock model takes the
        // swap cycle from the block, and the scheduled-commit tests check that cycle.
        if (active_bank != active_monitor && scheduled_last) begin
          add_landing(lock_early, monitor_cycle - 2);
          add_landing(lock_late, monitor_cycle - 2);
          if (scheduled_written != monitor_cycle - 1) scheduled_monitor = 1'b0;
        end
        active_monitor = active_bank;
        scheduled_last = scheduled_monitor;
        if (bank_acquire) begin
          int index;
          index = lock_early.add_event(monitor_cycle - 1);
          void'(lock_late.add_event(monitor_cycle - 1));
          lock_users[bank_acquire_bank].push_back(index);
        end
        if (bank_release && lock_users[bank_release_bank].size() != 0) begin
          int index;
          index = lock_users[bank_release_bank].pop_front();
          lock_early.release_event(index, monitor_cycle);
          lock_late.release_event(index, monitor_cycle);
        end
        if (!psel) begin
          apb_open = 1'b0;
          apb_across_reset = 1'b0;
        end else if (!apb_open) begin
          // A transfer under way in reset counts the first cycle after reset as its setup phase
          if (!penable || apb_across_reset) begin
            apb_open = 1'b1;
            apb_setup = monitor_cycle;
            apb_waits = 0;
            apb_write_seen = pwrite;
            apb_addr_seen = paddr;
            apb_table_requests = table_requests;
            check(!(penable && pready), "transfer completed in the first cycle after reset");
          end
          apb_across_reset = 1'b0;
        end else if (pready) apb_complete();
        else begin
          if (apb_waits == 0) apb_scheduled_seen = scheduled_monitor;
          apb_waits++;
        end
        // STATUS[4] from the access cycles of COMMIT and COMMIT_AT writes
        if (psel && penable && pready && pwrite && paddr == 16'h0020) begin
          scheduled_monitor = 1'b1;
          scheduled_written = monitor_cycle;
        end
        if (psel && penable && pready && pwrite && paddr == 16'h000C && pwdata[0]) begin
          scheduled_monitor = 1'b0;
        end
      end
      monitor_cycle++;
    end
  end

  // BANK USERS
  // The sequencer's side: a pretrigger opens its event in the next cycle, which acquires the bank
  // active in that cycle
  int unsigned users[2];
  int unsigned copies;
  int unsigned swaps;
  bit copy_pending_model;
  bit commit_pending_model;
  logic pretrigger;
  logic active_previous;
  logic acquire_model;

  initial begin
    forever begin
      @(posedge clk);
      acquire_model <= pretrigger;
      if (!rst_n) begin
        users = '{0, 0};
        copies = 0;
        swaps = 0;
        copy_pending_model = 1'b0;
        commit_pending_model = 1'b0;
      end else begin
        if (active_bank != active_previous) begin
          check(users[active_previous?0 : 1] == 0 && !copy_pending_model,
                "swap into a locked shadow");
          swaps++;
          copy_pending_model   = 1'b1;
          commit_pending_model = 1'b0;
        end
        if (bank_copy) begin
          check(users[!active_bank] == 0 && copy_pending_model,
                "copy into a shadow that has users");
          copies++;
          copy_pending_model = 1'b0;
        end
        if (bank_acquire) users[bank_acquire_bank]++;
        if (bank_release) begin
          check(users[bank_release_bank] != 0, "release without a user in the model");
          users[bank_release_bank]--;
        end
      end
      active_previous = active_bank;
    end
  end

  always_comb begin
    shadow_locked_model = users[!active_bank] != 0 || copy_pending_model || commit_pending_model;
  end

  // PRETRIGGER PORT
  // A pretrigger at the port is compared with the scheduled number in its own cycle, and opens its
  // event in the next cycle on the bank active there. The compare and the last number with the
  // pretrigger of the cycle are internal, so they are checked against this model in every cycle.
  logic port_pretrigger;
  logic [EVNUM_W-1:0] port_evnum;
  logic port_dropped;
  logic port_open;
  logic port_due;
  tt_evnum_valid_t last_model;
  logic bank_acquire_bank;  // the register file counts an acquire on its active bank
  bit last_valid_port;
  logic [EVNUM_W-1:0] last_evnum_port;

  function automatic bit at_or_after(logic [EVNUM_W-1:0] number, logic [EVNUM_W-1:0] reference);
    return ((longint'(number) - longint'(reference) + 64'd16777216) % 64'd16777216) < 64'd8388608;
  endfunction

  always_comb begin
    port_due = port_pretrigger && commit_at.pending
        && (commit_at.any || at_or_after(port_evnum, commit_at.evnum));
    last_model.valid = port_pretrigger || last_valid_port;
    last_model.evnum = port_pretrigger ? port_evnum : last_evnum_port;
    bank_acquire = acquire_model || port_open;
    bank_acquire_bank = active_bank;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      check(u_dut.commit_due === port_due, $sformatf(
            "commit due %b for pretrigger %b number %h against %p", u_dut.commit_due,
            port_pretrigger, port_evnum, commit_at));
      check(u_dut.last_evnum === last_model, $sformatf(
            "last number %p, expected %p", u_dut.last_evnum, last_model));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open <= 1'b0;
      last_valid_port <= 1'b0;
      last_evnum_port <= '0;
    end else begin
      port_open <= port_pretrigger && !port_dropped;
      if (port_pretrigger) begin
        last_valid_port <= 1'b1;
        last_evnum_port <= port_evnum;
      end
    end
  end

  // One pretrigger at the port. Returns whether it was due and the bank its event took.
  task automatic port_event(logic [EVNUM_W-1:0] evnum, output logic bank, output bit due,
                            input bit dropped = 1'b0);
    port_pretrigger <= 1'b1;
    port_evnum <= evnum;
    port_dropped <= dropped;
    @(posedge clk);
    due = port_due;
    port_pretrigger <= 1'b0;
    port_dropped <= 1'b0;
    @(posedge clk);
    bank = active_bank;
    if (!dropped) check(port_open, "port pretrigger opened no event");
  endtask

  // A pretrigger that the register file does not see, returning the bank of its acquire
  task automatic open_event(output logic bank);
    @(posedge clk);
    pretrigger <= 1'b1;
    @(posedge clk);
    pretrigger <= 1'b0;
    @(posedge clk);
    bank = active_bank;
  endtask

  task automatic close_event(logic bank);
    @(posedge clk);
    bank_release <= 1'b1;
    bank_release_bank <= bank;
    @(posedge clk);
    bank_release <= 1'b0;
  endtask

  function automatic logic [31:0] status_expected(logic pending, logic scheduled = 1'b0,
                                                  logic late = 1'b0);
    logic [31:0] value;
    value = '0;
    value[0] = active_bank;
    value[1] = users[!active_bank] != 0 || copy_pending_model;
    value[2] = pending;
    value[3] = busy;
    value[4] = scheduled;
    value[5] = late;
    value[15:8] = evcfg[active_bank].cfg_id;
    return value;
  endfunction

  // SCENARIOS
  logic [15:0] all_addresses[$];

  function automatic void build_address_list();
    for (int addr = 0; addr < 16'h2000; addr += 4) all_addresses.push_back(16'(addr));
  endfunction

  task automatic run_reset_values();
    foreach (all_addresses[i]) begin
      logic [31:0] data;
      kind_e kind;
      kind = map_kind(all_addresses[i]);
      check((reset_value & ~mask) == '0 || kind inside {KIND_RO, KIND_WO}, $sformatf(
            "reset value of %h outside its fields", all_addresses[i]));
      if (kind == KIND_NONE) begin
        apb_read(all_addresses[i], data, 1'b1);
      end else if (all_addresses[i] == 16'h0008) begin
        // The expected value takes the active bank from the port, so bank 0 is checked apart
        apb_read(all_addresses[i], data);
        check(data == status_expected(1'b0), $sformatf("STATUS %h", data));
        check(data[0] == 1'b0, "STATUS[0]: bank 1 active after reset without a commit");
      end else if (all_addresses[i] == 16'h0014) begin
        apb_read(all_addresses[i], data);
        check(data == {17'd0, 7'(queue_free), 2'd0, 6'(slots_free)}, $sformatf("FREE %h", data));
      end else begin
        apb_read(all_addresses[i], data);
        check(data == reset_value, $sformatf(
              "reset %h: %h, expected %h", all_addresses[i], data, reset_value));
      end
    end
  endtask

  // Every register written with random data and read back through its mask
  task automatic run_access();
    logic [31:0] written[logic [15:0]];
    foreach (all_addresses[i]) begin
      logic [31:0] data;
      kind_e kind;
      kind = map_kind(all_addresses[i]);
      if (all_addresses[i] == 16'h0020) continue;
      if (kind inside {KIND_RW, KIND_BANKED}) begin
        data = $urandom;
        apb_write(all_addresses[i], data);
        written[all_addresses[i]] = data & mask;
      end else if (kind == KIND_RO) begin
        apb_write(all_addresses[i], $urandom);
      end else if (kind == KIND_NONE) begin
        apb_write(all_addresses[i], $urandom, 1'b1);
      end
    end
    foreach (written[addr]) expect_read(addr, written[addr]);
    expect_read(16'h0000, 32'h5454_5031);
    expect_read(16'h001C, VERSION);
    expect_read(16'h000C, 32'd0);
    expect_read(16'h0018, 32'd0);
    check(
        ctrl.slot_thresh == written[16'h0010][5:0] && ctrl.queue_thresh == written[16'h0010][14:8],
        "THRESH not on ctrl_o");
    check(evcfg[!active_bank].cfg_id == written[16'h1000][7:0], "CFG_ID not in the shadow bank");
    check(evcfg[active_bank].cfg_id == 8'd0, "active bank changed without a commit");
    check(xcfg[!active_bank].enable == written[16'h1014][3:0]
            && xcfg[!active_bank].deadline == written[16'h1018][15:0]
            && xcfg[!active_bank].edge_lo[1] == written[16'h1064][13:0]
            && xcfg[!active_bank].edge_hi[1] == written[16'h1064][29:16]
            && xcfg[!active_bank].xform_a[1][2] == written[16'h1250][13:0]
            && xcfg[!active_bank].xform_c[1][2] == written[16'h1250][23:16]
            && xcfg[!active_bank].xform_b[0][5] == written[16'h122C][15:0]
            && xcfg[!active_bank].xform_k[0][5] == written[16'h122C][19:16],
          "exchange settings not in the shadow bank");
    check(xcfg[active_bank].deadline == 16'd1024 && xcfg[active_bank].enable == '0,
          "exchange settings of the active bank changed without a commit");
    // Unaligned addresses select their word
    expect_read(16'h0013, written[16'h0010]);

    // COMMIT_AT keeps its 24 bits, and a COMMIT cancels the scheduled commit it requests
    apb_write(16'h0020, 32'hA5C3_1234);
    expect_read(16'h0020, 32'h00C3_1234);
    apb_write(16'h0020, 32'h0000_0042);
    expect_read(16'h0020, 32'h0000_0042);
    apb_write(16'h1018, 32'h0000_0001, 1'b1);
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    expect_read(16'h1018, written[16'h1018]);
  endtask

  task automatic run_commit();
    logic [31:0] data;
    logic bank;
    logic old_active;
    logic [15:0] active_budget;
    int unsigned copies_before;

    // Commit with an unlocked shadow: swap, then copy in the next cycle
    old_active = active_bank;
    copies_before = copies;
    apb_write(16'h1000, 32'h0000_00A5);
    apb_write(16'h1008, 32'h0000_1234);
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    check(active_bank == !old_active, "no swap after commit with an unlocked shadow");
    check(copies == copies_before + 1, "no copy after the swap");
    check(evcfg[0] == evcfg[1], "shadow differs from the active bank after the copy");
    check(evcfg[active_bank].cfg_id == 8'hA5 && evcfg[active_bank].timeout == 16'h1234,
          "committed values not active");
    apb_read(16'h0008, data);
    check(data == status_expected(1'b0), $sformatf("STATUS after commit %h", data));

    // Users on the active bank do not block a commit, but the copy waits for them to drain
    open_event(bank);
    wait_cycles(2);
    old_active = active_bank;
    copies_before = copies;
    apb_write(16'h1000, 32'h0000_005A);
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    check(active_bank == !old_active, "commit blocked by users of the active bank");
    check(copies == copies_before, "copy while the old bank has users");
    apb_read(16'h0008, data);
    check(data[1] && !data[2], $sformatf("STATUS with a locked shadow %h", data));

    // A write to the locked shadow waits until the copy
    active_budget = evcfg[active_bank].budget;
    fork
      begin
        wait_cycles(20);
        close_event(bank);
      end
    join_none
    apb_write(16'h1010, 32'h0000_0077);
    check(last_wait >= 15, $sformatf("banked write waited %0d cycles on a locked shadow", last_wait
          ));
    check(copies == copies_before + 1, "write completed before the copy");
    expect_read(16'h1010, 32'h0000_0077);
    expect_read(16'h1000, 32'h0000_005A);
    check(evcfg[active_bank].budget == active_budget, "write landed in the active bank");

    // Commit while the shadow is locked: pending until the drain, then copy, then swap
    open_event(bank);
    apb_write(16'h000C, 32'h1);
    wait_cycles(2);
    old_active = active_bank;
    copies_before = copies;
    apb_write(16'h000C, 32'h1);
    apb_read(16'h0008, data);
    check(data[1] && data[2], $sformatf("STATUS with a pending commit %h", data));
    wait_cycles(10);
    check(active_bank == old_active, "swap into a locked shadow");
    close_event(bank);
    wait_cycles(4);
    check(copies == copies_before + 2, "copy and second copy missing after the drain");
    check(active_bank == !old_active, "pending commit not taken after the drain");
    check(evcfg[0] == evcfg[1], "banks differ after the drain");
  endtask

  // A pretrigger next to the swap cycle keeps its bank, and the copy waits for that event
  task automatic run_commit_acquire();
    for (int delay = 0; delay <= 5; delay++) begin
      logic bank;
      logic old_active;
      int unsigned copies_before;
      int unsigned access;
      old_active = active_bank;
      copies_before = copies;
      apb_write(16'h1000, 32'(delay + 16));
      fork
        apb_access(1'b1, 16'h000C, 32'h1);
        begin
          wait_cycles(delay);
          open_event(bank);
        end
      join
      wait_cycles(3);
      check(active_bank == !old_active, "no swap");

      // Counted from the setup phase in cycle 0. Only a pretrigger after the access cycle takes the
      // new bank.
      access = last_wait + 1;
      check(bank == (delay <= access ? old_active : !old_active), $sformatf(
            "pretrigger in cycle %0d, access in %0d: event took bank %0d", delay, access, bank));
      if (bank == old_active) begin
        check(copies == copies_before, $sformatf("cycle %0d: copy over a bank in use", delay));
      end
      close_event(bank);
      wait_cycles(3);
      check(copies == copies_before + 1, $sformatf("cycle %0d: copy missing", delay));
      check(evcfg[0] == evcfg[1], "banks differ after the drain");
    end
  endtask

  task automatic run_tables();
    logic [31:0] data;
    logic bank;
    logic [15:0] addresses[$];
    for (int n = 0; n < 40; n++) begin
      logic [15:0] addr;
      addr = $urandom_range(1) != 0 ? 16'h4000 + 16'($urandom_range(64 * 8 - 1)) * 4 :
          16'h8000 + 16'($urandom_range(16'h1FFF)) * 4;
      addresses.push_back(addr);
      apb_write(addr, $urandom, !table_mapped(addr));
    end
    foreach (addresses[i]) begin
      apb_read(addresses[i], data, !table_mapped(addresses[i]));
      if (table_mapped(addresses[i])) begin
        check(data == {16'd0, table_model[addresses[i]]}, $sformatf(
              "table %h: %h", addresses[i], data));
      end
    end
    // A table write waits for a locked shadow, a table read does not
    open_event(bank);
    apb_write(16'h000C, 32'h1);
    wait_cycles(2);
    apb_read(16'h4000, data);
    check(last_wait < 8, "table read waited on a locked shadow");
    fork
      begin
        wait_cycles(30);
        close_event(bank);
      end
    join_none
    apb_write(16'h4004, 32'h0000_BEEF);
    check(last_wait >= 25, $sformatf("table write waited %0d cycles on a locked shadow", last_wait
          ));
    expect_read(16'h4004, 32'h0000_BEEF);
  endtask

  task automatic run_counters();
    longint unsigned event_model[EVENT_COUNTERS];
    longint unsigned link_model[LINKS][LINK_COUNTERS];
    longint unsigned xchg_model[2][XCHG_COUNTERS];
    apb_write(16'h0018, 32'h1);
    foreach (event_model[n]) event_model[n] = 0;
    foreach (link_model[j, n]) link_model[j][n] = 0;
    foreach (xchg_model[side, n]) xchg_model[side][n] = 0;
    repeat (2000) begin
      tt_event_count_t pulses;
      tt_link_count_t [MAX_LINKS-1:0] link_pulses;
      @(posedge clk);
      pulses = tt_event_count_t'($bits(tt_event_count_t)'({$urandom, $urandom}));
      link_pulses = '0;
      for (int j = 0; j < LINKS; j++) link_pulses[j] = tt_link_count_t'(6'($urandom));
      event_count <= pulses;
      link_count  <= link_pulses;
      event_model[0] += 64'(pulses.pretrigger);
      event_model[1] += 64'(pulses.not_processed);
      event_model[2] += 64'(pulses.overflow);
      event_model[3] += 64'(pulses.lost_l1);
      event_model[4] += 64'(pulses.lost_l2);
      event_model[5] += 64'(pulses.stray_l1);
      event_model[6] += 64'(pulses.stray_l2);
      event_model[7] += 64'(pulses.late);
      event_model[8] += 64'(pulses.trigger);
      event_model[9] += 64'(pulses.merger_drop);
      event_model[10] += 64'(pulses.readout);
      event_model[11] += 64'(pulses.queue_full);
      event_model[12] += 64'(pulses.ceded);
      event_model[14] += 64'(pulses.xchg_error);
      for (int side = 0; side < 2; side++) begin
        tt_xin_count_t received;
        logic [2:0][XOUT_INC_W-1:0] sent;
        received = tt_xin_count_t'({$urandom, $urandom});
        sent = 3 * XOUT_INC_W'({$urandom, $urandom});
        xin_count[side] <= received;
        xout_sent[side] <= sent[0];
        xout_truncated[side] <= sent[1];
        xout_late[side] <= sent[2];
        xchg_model[side][0] += 64'(received.received);
        xchg_model[side][1] += 64'(received.parity);
        xchg_model[side][2] += 64'(received.framing);
        xchg_model[side][3] += 64'(received.count);
        xchg_model[side][4] += 64'(received.capacity);
        xchg_model[side][5] += 64'(received.stale);
        xchg_model[side][6] += 64'(received.newer);
        xchg_model[side][7] += 64'(received.unawaited);
        xchg_model[side][8] += 64'(received.missing);
        xchg_model[side][9] += 64'(received.timeout);
        xchg_model[side][10] += 64'(received.saturated);
        xchg_model[side][11] += 64'(sent[0]);
        xchg_model[side][12] += 64'(sent[1]);
        xchg_model[side][13] += 64'(sent[2]);
        xchg_model[side][14] += 64'(received.mismatch);
      end
      for (int j = 0; j < LINKS; j++) begin
        link_model[j][0] += 64'(link_pulses[j].words);
        link_model[j][1] += 64'(link_pulses[j].parity);
        link_model[j][2] += 64'(link_pulses[j].framing);
        link_model[j][3] += 64'(link_pulses[j].stray);
        link_model[j][4] += 64'(link_pulses[j].capacity);
        link_model[j][5] += 64'(link_pulses[j].timeout);
      end
    end
    @(posedge clk);
    event_count <= '0;
    link_count  <= '0;
    xin_count <= '0;
    xout_sent <= '0;
    xout_truncated <= '0;
    xout_late <= '0;
    for (int n = 0; n < EVENT_COUNTERS; n++)
      expect_read(16'(16'h0040 + 4 * n), 32'(event_model[n]));
    for (int side = 0; side < 2; side++) begin
      for (int n = 0; n < XCHG_COUNTERS; n++) begin
        expect_read(16'('h300 + 64 * side + 4 * n), 32'(xchg_model[side][n]));
      end
    end
    for (int j = 0; j < LINKS; j++) begin
      for (int n = 0; n < LINK_COUNTERS; n++) begin
        expect_read(16'('h100 + 32 * j + 4 * n), 32'(link_model[j][n]));
      end
    end
    apb_write(16'h0018, 32'h1);
    for (int n = 0; n < EVENT_COUNTERS; n++) expect_read(16'(16'h0040 + 4 * n), 32'd0);
    expect_read(16'h0100 + 32 * 11 + 20, 32'd0);
    for (int side = 0; side < 2; side++) begin
      for (int n = 0; n < XCHG_COUNTERS; n++) expect_read(16'('h300 + 64 * side + 4 * n), 32'd0);
    end
  endtask

  // SCHEDULED COMMIT
  // Waits until no event holds a bank and both banks are equal
  task automatic settle();
    wait_cycles(4);
    check(users[0] == 0 && users[1] == 0 && !copy_pending_model, "events left in flight");
    check(evcfg[0] == evcfg[1] && xcfg[0] == xcfg[1], "banks differ after the copy");
  endtask

  task automatic run_schedule();
    logic [31:0] data;
    logic bank;
    logic bank_early;
    logic bank_hold;
    logic bank_next;
    logic old_active;
    bit due;
    bit had_table;
    logic [15:0] table_before;
    int unsigned swaps_before;
    int unsigned copies_before;

    // On time: the swap lands in the cycle of the first pretrigger at or after N, so that event
    // takes the new bank. The earlier event keeps the old bank and holds the copy.
    apb_write(16'h1018, 32'h0000_0055);
    apb_write(16'h1064, 32'h0123_0456);
    apb_write(16'h1244, 32'h0009_8765);
    old_active = active_bank;
    swaps_before = swaps;
    copies_before = copies;
    apb_write(16'h0020, 32'hFF00_0100);
    expect_read(16'h0020, 32'h0000_0100);
    expect_read(16'h0008, status_expected(1'b0, 1'b1, 1'b0));
    check(commit_at.pending && commit_at.evnum == 24'h000100 && !commit_at.any
            && !commit_at.overdue, $sformatf("commit_at %p after the write", commit_at));

    // Banked writes fail at once while it waits, and change nothing
    apb_write(16'h1018, 32'h0000_0077, 1'b1);
    check(last_wait == 1, $sformatf("refused banked write took %0d wait states", last_wait));
    had_table = table_model.exists(16'h4008);
    table_before = had_table ? table_model[16'h4008] : 16'h0;
    apb_write(16'h4008, 32'h0000_1111, 1'b1);
    check(last_wait == 3 + table_delay, $sformatf(
          "refused table write took %0d wait states", last_wait));
    check(table_model.exists(16'h4008) == had_table
            && (!had_table || table_model[16'h4008] == table_before), "refused table write landed");
    expect_read(16'h1018, 32'h0000_0055);
    expect_read(16'h1064, 32'h0123_0456);

    port_event(24'h0000FF, bank_early, due);
    check(!due && bank_early == old_active, "event before N left the old bank");
    port_event(24'h000100, bank, due);
    check(due && bank == !old_active, "event at N did not take the new bank");
    check(swaps == swaps_before + 1 && active_bank == !old_active, "no swap at N");
    check(xcfg[active_bank].deadline == 16'h0055 && xcfg[active_bank].edge_lo[1] == 14'h0456
            && xcfg[active_bank].edge_hi[1] == 14'h0123 && xcfg[active_bank].xform_b[1][0] == 16'h8765
            && xcfg[active_bank].xform_k[1][0] == 4'h9, "scheduled settings not active");
    expect_read(16'h0008, status_expected(1'b0, 1'b0, 1'b0));
    check(copies == copies_before, "copy over the bank of the earlier event");
    close_event(bank_early);
    wait_cycles(3);
    check(copies == copies_before + 1, "copy missing after the earlier event left");
    expect_read(16'h0074, 32'd0);
    expect_read(16'h0024, 32'h8000_0100);
    close_event(bank);
    settle();

    // Late at the lock: an event holds the old bank through an immediate commit, so the copy is
    // pending at the pretrigger of N. The swap follows the unlock, the events up to it keep the
    // old bank, and the late commit is counted once.
    port_event(24'h000180, bank_hold, due);
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    apb_write(16'h0020, 32'h0000_0200);
    old_active = active_bank;
    swaps_before = swaps;
    port_event(24'h000200, bank, due);
    check(due && bank == old_active && swaps == swaps_before, "swap into a locked shadow at N");
    check(commit_at.overdue, "overdue not raised at the locked pretrigger");
    expect_read(16'h0008, status_expected(1'b0, 1'b1, 1'b1));
    expect_read(16'h0074, 32'd1);
    port_event(24'h000201, bank_next, due);
    check(bank_next == old_active, "event after a locked N took the new bank");
    expect_read(16'h0074, 32'd1);
    apb_write(16'h1018, 32'h0000_0066, 1'b1);

    // Release in cycle r, copy in r + 1, swap in r + 2: the pretrigger of the copy cycle keeps
    // the old bank and the one of the swap cycle takes the new one
    close_event(bank_hold);
    copies_before = copies;
    port_pretrigger <= 1'b1;
    port_evnum <= 24'h000202;
    @(posedge clk);
    port_evnum <= 24'h000203;
    @(posedge clk);
    port_pretrigger <= 1'b0;
    check(port_open && bank_acquire_bank == old_active, "event of the copy cycle took the new bank");
    check(copies == copies_before + 1 && swaps == swaps_before, "copy not in the cycle after the release");
    @(posedge clk);
    check(port_open && bank_acquire_bank == !old_active, "event of the swap cycle kept the old bank");
    check(swaps == swaps_before + 1 && !commit_at.pending && !commit_at.overdue, "late swap missing");
    expect_read(16'h0008, status_expected(1'b0, 1'b0, 1'b1));
    expect_read(16'h0074, 32'd1);
    close_event(bank);
    close_event(bank_next);
    close_event(old_active);
    close_event(!old_active);
    settle();

    // Late write: the last sampled number is at or after N. STATUS[5] and the counter follow the
    // write, the sequencer gets the pulse one cycle after the access cycle, and the next
    // pretrigger swaps whatever its number.
    port_event(24'h000300, bank, due);
    close_event(bank);
    old_active = active_bank;
    swaps_before = swaps;
    fork
      apb_write(16'h0020, 32'h0000_02F0);
      begin
        int unsigned pulses;
        pulses = 0;
        repeat (8) begin
          @(posedge clk);
          if (commit_late.valid) begin
            pulses++;
            check(commit_late.evnum == 24'h0002F0 && !psel, "late pulse number or cycle");
          end
        end
        check(pulses == 1, "late pulse missing");
      end
    join
    expect_read(16'h0008, status_expected(1'b0, 1'b1, 1'b1));
    expect_read(16'h0074, 32'd2);
    check(commit_at.any, "late write without the any flag");
    port_event(24'hFF0000, bank, due);
    check(due && bank == !old_active && swaps == swaps_before + 1, "late write did not swap at the next pretrigger");
    expect_read(16'h0008, status_expected(1'b0, 1'b0, 1'b1));
    close_event(bank);
    settle();

    // A write ahead of the last number is not late and clears STATUS[5]
    apb_write(16'h0020, 32'hFF0001);
    expect_read(16'h0008, status_expected(1'b0, 1'b1, 1'b0));
    expect_read(16'h0074, 32'd2);

    // A dropped pretrigger at N swaps as well
    old_active = active_bank;
    port_event(24'hFF0001, bank, due, 1'b1);
    check(due && active_bank == !old_active, "dropped pretrigger at N did not swap");
    settle();

    // The pretrigger in the access cycle is not compared, but makes the write late
    old_active = active_bank;
    swaps_before = swaps;
    fork
      apb_write(16'h0020, 32'h0000_0400);
      begin
        wait_cycles(3);
        port_pretrigger <= 1'b1;
        port_evnum <= 24'h000400;
        @(posedge clk);
        port_pretrigger <= 1'b0;
        check(!port_due, "pretrigger of the access cycle compared");
        @(posedge clk);
        bank = bank_acquire_bank;
      end
    join
    check(bank == old_active && swaps == swaps_before, "swap in the access cycle of COMMIT_AT");
    expect_read(16'h0008, status_expected(1'b0, 1'b1, 1'b1));
    expect_read(16'h0074, 32'd3);
    close_event(bank);
    port_event(24'h000401, bank, due);
    check(bank == !old_active, "no swap after the late write");
    close_event(bank);
    settle();

    // LAST_EVNUM holds the number before the cycle of the read
    fork
      apb_read(16'h0024, data);
      begin
        wait_cycles(2);
        port_pretrigger <= 1'b1;
        port_evnum <= 24'h00ABCD;
        @(posedge clk);
        port_pretrigger <= 1'b0;
        @(posedge clk);
        close_event(bank_acquire_bank);
      end
    join
    check(data == 32'h8000_0401, $sformatf("LAST_EVNUM %h in the cycle of a pretrigger", data));
    expect_read(16'h0024, 32'h8000_ABCD);
    settle();

    // COMMIT cancels a pending scheduled commit and swaps by its own rule
    apb_write(16'h0020, 32'h0000_B000);
    old_active = active_bank;
    swaps_before = swaps;
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    check(swaps == swaps_before + 1, "COMMIT did not swap");
    expect_read(16'h0008, status_expected(1'b0, 1'b0, 1'b0));
    port_event(24'h00B000, bank, due);
    check(!due && swaps == swaps_before + 1, "cancelled scheduled commit swapped");
    close_event(bank);
    settle();

    // COMMIT in the cycle a scheduled commit lands: the scheduled swap, the copy, then a second
    // swap for the commit, which changes no setting
    apb_write(16'h1018, 32'h0000_0099);
    apb_write(16'h0020, 32'h0000_C000);
    old_active = active_bank;
    swaps_before = swaps;
    fork
      apb_write(16'h000C, 32'h1);
      begin
        wait_cycles(3);
        port_pretrigger <= 1'b1;
        port_evnum <= 24'h00C000;
        @(posedge clk);
        port_pretrigger <= 1'b0;
        @(posedge clk);
        bank = bank_acquire_bank;
      end
    join
    check(bank == !old_active, "event at N did not take the scheduled bank");
    wait_cycles(4);
    check(swaps == swaps_before + 2, $sformatf("%0d swaps, expected two", swaps - swaps_before));
    check(xcfg[active_bank].deadline == 16'h0099 && xcfg[!active_bank].deadline == 16'h0099,
          "second swap changed a setting");
    close_event(bank);
    settle();

    // A second COMMIT_AT replaces the number
    apb_write(16'h0020, 32'h0000_D000);
    apb_write(16'h0020, 32'h0000_D010);
    old_active = active_bank;
    port_event(24'h00D000, bank, due);
    check(!due && bank == old_active, "replaced number swapped");
    port_event(24'h00D010, bank_next, due);
    check(due && bank_next == !old_active, "new number did not swap");
    close_event(bank);
    close_event(bank_next);
    settle();

    // COMMIT_AT cancels an immediate commit that waits for the lock
    port_event(24'h00E000, bank_hold, due);
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    apb_write(16'h000C, 32'h1);
    expect_read(16'h0008, status_expected(1'b1, 1'b0, 1'b0));
    apb_write(16'h0020, 32'h0000_E100);
    expect_read(16'h0008, status_expected(1'b0, 1'b1, 1'b0));
    old_active = active_bank;
    swaps_before = swaps;
    close_event(bank_hold);
    wait_cycles(6);
    check(swaps == swaps_before, "cancelled immediate commit swapped");
    port_event(24'h00E100, bank, due);
    check(due && bank == !old_active && swaps == swaps_before + 1, "scheduled commit did not land");
    close_event(bank);
    settle();

    // COMMIT while a late swap waits cancels it, and the swap follows the commit
    port_event(24'h00F000, bank_hold, due);
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    apb_write(16'h0020, 32'h0000_F100);
    port_event(24'h00F100, bank, due);
    check(due && commit_at.overdue, "no late swap at the locked pretrigger");
    expect_read(16'h0074, 32'd4);
    apb_write(16'h000C, 32'h1);
    wait_cycles(1);
    check(!commit_at.pending && !commit_at.any && !commit_at.overdue,
          $sformatf("COMMIT did not cancel the late swap, commit_at %p", commit_at));
    expect_read(16'h0008, status_expected(1'b1, 1'b0, 1'b0));
    old_active = active_bank;
    swaps_before = swaps;
    close_event(bank_hold);
    wait_cycles(4);
    check(swaps == swaps_before + 1, "commit did not swap after the unlock");
    expect_read(16'h0074, 32'd4);
    close_event(bank);
    settle();

    // A COMMIT_AT write in the cycle of a locked pretrigger at N replaces the scheduled commit
    // before it is late
    port_event(24'h010000, bank_hold, due);
    apb_write(16'h000C, 32'h1);
    wait_cycles(3);
    apb_write(16'h0020, 32'h0001_0100);
    old_active = active_bank;
    swaps_before = swaps;
    fork
      apb_write(16'h0020, 32'h0001_0200);
      begin
        wait_cycles(3);
        port_pretrigger <= 1'b1;
        port_evnum <= 24'h010150;
        @(posedge clk);
        port_pretrigger <= 1'b0;
        check(port_due, "pretrigger at the old number not due");
        @(posedge clk);
        bank = bank_acquire_bank;
      end
    join
    check(bank == old_active && !commit_at.overdue && commit_at.evnum == 24'h010200,
          "replaced commit went on as late");
    expect_read(16'h0008, status_expected(1'b0, 1'b1, 1'b0));
    expect_read(16'h0074, 32'd4);
    close_event(bank_hold);
    wait_cycles(4);
    check(swaps == swaps_before, "replaced commit swapped after the unlock");
    port_event(24'h010200, bank_next, due);
    check(due && bank_next == !old_active, "new number did not swap");
    close_event(bank);
    close_event(bank_next);
    settle();

    // The compare with N = 0xFFFFF0, modulo 2^24. A pretrigger ahead of N before each write keeps
    // the write from being late.
    begin
      logic [EVNUM_W-1:0] numbers[6];
      bit expected[6];
      numbers = '{24'hFFFFEF, 24'hFFFFF0, 24'h000005, 24'h7FFFEF, 24'h7FFFF0, 24'h800000};
      expected = '{1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
      foreach (numbers[n]) begin
        port_event(24'hFFFFE0, bank, due);
        close_event(bank);
        apb_write(16'h0020, 32'h00FF_FFF0);
        old_active = active_bank;
        port_event(numbers[n], bank, due);
        check(due == expected[n] && active_bank == (expected[n] ? !old_active : old_active),
              $sformatf("pretrigger %h against N: due %b, bank %0d", numbers[n], due, active_bank));
        close_event(bank);
        settle();
      end
      apb_write(16'h000C, 32'h1);
      wait_cycles(3);
      settle();
    end
  endtask

  // Reset during a waiting write, and an access in the first cycle after reset
  task automatic run_reset_in_transfer();
    logic bank;
    open_event(bank);
    check(bank == active_bank, "event did not take the active bank");
    apb_write(16'h000C, 32'h1);
    fork
      apb_access(1'b1, 16'h1010, 32'h0000_0055);
      begin
        wait_cycles(6);
        rst_n <= 1'b0;
        repeat (5) begin
          @(posedge clk);
          check(!pready, "PREADY high during reset");
        end
        rst_n <= 1'b1;
      end
    join
    @(posedge clk);
    check(!last_error, "write after reset failed");
    check(evcfg[!active_bank].budget == 16'h55, "write across reset not applied");
    check(active_bank == 1'b0 && evcfg[active_bank].budget == 16'd192, "bank state not reset");
    // First cycle after reset: setup phase in the cycle where reset is released
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= 16'h0000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    check(prdata == 32'h5454_5031 && !pslverr, "access in the first cycle after reset");
    psel <= 1'b0;
    penable <= 1'b0;
    expect_read(16'h1010, 32'd192);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if ($value$plusargs("seed=%s", seed_name)) begin
      int unsigned seed;
      seed = 32'd2166136261;
      foreach (seed_name[i]) seed = (seed ^ 32'(seed_name[i])) * 32'd16777619;
      process::self().srandom(seed);
    end
    cycle = 0;
    errors = 0;
    table_requests = 0;
    active_previous = 1'b0;
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pretrigger = 1'b0;
    bank_release = 1'b0;
    bank_release_bank = 1'b0;
    busy = 1'b1;
    slots_free = (SLOT_W + 1)'(BUILD.events);
    queue_free = 7'(tt_queue_depth(BUILD));
    event_count = '0;
    link_count = '0;
    xin_count = '0;
    xout_sent = '0;
    xout_truncated = '0;
    xout_late = '0;
    port_pretrigger = 1'b0;
    port_evnum = '0;
    port_dropped = 1'b0;
    build_address_list();
    #1 rst_n = 1'b0;
    // An access started during reset waits and completes after it
    fork
      begin
        logic [31:0] data;
        apb_read(16'h0004, data);
        check(data == BUILD_VALUE, "read across the reset release");
      end
      begin
        repeat (4) begin
          @(posedge clk);
          check(!pready, "PREADY high during reset");
        end
        rst_n <= 1'b1;
      end
    join
    busy = 1'b0;

    if (test_name inside {"all", "reset"}) run_reset_values();
    if (test_name inside {"all", "access"}) run_access();
    if (test_name inside {"all", "commit"}) begin
      run_commit();
      run_commit_acquire();
    end
    if (test_name inside {"all", "tables"}) run_tables();
    if (test_name inside {"all", "counters"}) run_counters();
    if (test_name inside {"all", "schedule"}) run_schedule();
    if (test_name inside {"all", "reset"}) run_reset_in_transfer();
    if (!(test_name inside {"all", "reset", "access", "commit", "tables", "counters", "schedule"}))
    begin
      $fatal(1, "unknown test %s", test_name);
    end

    wait_cycles(4);
    $display("%0d cycles, %0d table requests, %0d swaps, %0d APB transfers timed", cycle,
             table_requests, swaps, apb_checked);
    check(apb_checked != 0, "no APB transfer was timed");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
