// Unit testbench of the register file, the configuration banks and the table bus.
module tb_cfg;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int unsigned LINKS = tt_links(BUILD);
  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned EVENT_COUNTERS = 12;
  localparam int unsigned LINK_COUNTERS = 6;
  localparam logic [31:0] VERSION = {8'd0, 8'd1, 8'd0, 8'd0};  // 1.0.0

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
  logic bank_acquire_bank;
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
      .bank_acquire_bank_i(bank_acquire_bank),
      .bank_release_i     (bank_release),
      .bank_release_bank_i(bank_release_bank),
      .ctrl_o             (ctrl),
      .tbl_req_o          (tbl_req),
      .tbl_rsp_i          (tbl_rsp),
      .busy_i             (busy),
      .slots_free_i       (slots_free),
      .queue_free_i       (queue_free),
      .event_count_i      (event_count),
      .link_count_i       (link_count)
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
      reset_value = {10'd0, 6'(BUILD.events), 8'(BUILD.segs_per_link - 1), 4'd0, 4'(LAYERS)};
      return KIND_RO;
    end
    if (addr == 16'h001C) begin
      reset_value = VERSION;
      return KIND_RO;
    end
    if (addr == 16'h0008 || addr == 16'h0014) return KIND_RO;
    if (addr == 16'h000C || addr == 16'h0018) return KIND_WO;
    if (addr == 16'h0010) begin
      reset_value = 32'h0000_0101;
      mask = 32'h0000_7F3F;
      return KIND_RW;
    end
    if (int'(addr) >= 'h40 && int'(addr) < 'h40 + 4 * EVENT_COUNTERS) return KIND_RO;
    if (addr >= 16'h0100 && addr < 16'h0300 && int'(addr[4:2]) < LINK_COUNTERS) return KIND_RO;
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
      default:  ;
    endcase
    if (addr inside {16'h1000, 16'h1004, 16'h1008, 16'h100C, 16'h1010}) return KIND_BANKED;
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
    if (write && addr == 16'h000C && wdata[0]) commit_pending_model = 1'b1;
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
  // side below: an event takes the bank sampled in the cycle before its acquire and holds it up to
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
    if (tt_model_pkg::access_held(addr, apb_write_seen)) begin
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
        apb_open = 1'b0;
        apb_across_reset = psel;
      end else begin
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
        else apb_waits++;
      end
      monitor_cycle++;
    end
  end

  // BANK USERS
  // The sequencer's side: a pretrigger samples the active bank and acquires it in the next cycle
  int unsigned users[2];
  int unsigned copies;
  int unsigned swaps;
  bit copy_pending_model;
  bit commit_pending_model;
  logic pretrigger;
  logic active_previous;

  initial begin
    forever begin
      @(posedge clk);
      bank_acquire <= pretrigger;
      bank_acquire_bank <= active_bank;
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

  task automatic open_event(output logic bank);
    @(posedge clk);
    pretrigger <= 1'b1;
    @(posedge clk);
    bank = active_bank;
    pretrigger <= 1'b0;
  endtask

  task automatic close_event(logic bank);
    @(posedge clk);
    bank_release <= 1'b1;
    bank_release_bank <= bank;
    @(posedge clk);
    bank_release <= 1'b0;
  endtask

  function automatic logic [31:0] status_expected(logic pending);
    logic [31:0] value;
    value = '0;
    value[0] = active_bank;
    value[1] = users[!active_bank] != 0 || copy_pending_model;
    value[2] = pending;
    value[3] = busy;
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
        apb_read(all_addresses[i], data);
        check(data == status_expected(1'b0), $sformatf("STATUS %h", data));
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
    // Unaligned addresses select their word
    expect_read(16'h0013, written[16'h0010]);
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

      // Counted from the setup phase in cycle 0. The model's pretrigger stands for the sequencer's
      // registered one, so the port saw it a cycle earlier, and only a port pretrigger after the
      // access cycle takes the new bank.
      access = last_wait + 1;
      check(bank == (delay <= access + 1 ? old_active : !old_active), $sformatf(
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
    apb_write(16'h0018, 32'h1);
    foreach (event_model[n]) event_model[n] = 0;
    foreach (link_model[j, n]) link_model[j][n] = 0;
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
    for (int n = 0; n < EVENT_COUNTERS; n++)
      expect_read(16'(16'h0040 + 4 * n), 32'(event_model[n]));
    for (int j = 0; j < LINKS; j++) begin
      for (int n = 0; n < LINK_COUNTERS; n++) begin
        expect_read(16'('h100 + 32 * j + 4 * n), 32'(link_model[j][n]));
      end
    end
    apb_write(16'h0018, 32'h1);
    for (int n = 0; n < EVENT_COUNTERS; n++) expect_read(16'(16'h0040 + 4 * n), 32'd0);
    expect_read(16'h0100 + 32 * 11 + 20, 32'd0);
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
    build_address_list();
    #1 rst_n = 1'b0;
    // An access started during reset waits and completes after it
    fork
      begin
        logic [31:0] data;
        apb_read(16'h0004, data);
        check(data == {10'd0, 6'(BUILD.events), 8'(BUILD.segs_per_link - 1), 4'd0, 4'(LAYERS)},
              "read across the reset release");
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
    if (test_name inside {"all", "reset"}) run_reset_in_transfer();
    if (!(test_name inside {"all", "reset", "access", "commit", "tables", "counters"})) begin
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
