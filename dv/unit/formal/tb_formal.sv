// Random stimulus for the formal harnesses, which run their properties as concurrent assertions.
module tb_formal;
  import tt_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 40000;
  localparam int unsigned LINKS = 8;
  localparam int unsigned EVENTS = 4;

  logic  clk;
  logic  rst_n = 1'b0;
  string test;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // FIFO
  logic       fifo_push_valid = 1'b0;
  logic [3:0] fifo_push_data = '0;
  logic       fifo_pop_ready = 1'b0;
  logic [3:0] fifo_tracked = '0;

  tt_fifo_formal #(
      .DEPTH (3),
      .DATA_W(4)
  ) u_fifo (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_valid_i   (fifo_push_valid),
      .push_data_i    (fifo_push_data),
      .pop_ready_i    (fifo_pop_ready),
      .tracked_index_i(fifo_tracked)
  );

  // STREAM SLICE
  logic       slice_valid = 1'b0;
  logic [3:0] slice_data = '0;
  logic       slice_ready = 1'b0;
  logic [3:0] slice_tracked = '0;
  logic       slice_taken_q;

  tt_axis_slice_formal #(
      .DATA_W(4)
  ) u_slice (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_valid_i      (slice_valid),
      .s_data_i       (slice_data),
      .m_ready_i      (slice_ready),
      .tracked_index_i(slice_tracked)
  );

  always_ff @(posedge clk) begin
    slice_taken_q <= slice_valid && u_slice.s_ready;
  end

  // MULTIEVENT BUFFER
  logic                      meb_alloc_valid = 1'b0;
  tt_meb_alloc_t             meb_alloc = '0;
  logic          [LINKS-1:0] meb_close_valid = '0;
  tt_close_t     [LINKS-1:0] meb_close = '0;
  logic                      meb_done_valid = 1'b0;
  tt_trk_done_t              meb_done = '0;
  logic                      meb_free_valid = 1'b0;
  logic          [SLOT_W-1:0] meb_free_slot = '0;
  logic                      meb_cmd_valid = 1'b0;
  tt_meb_cmd_t               meb_cmd = '0;
  logic                      meb_daq_ready = 1'b0;
  logic                      meb_cmd_taken_q;

  tt_meb_formal u_meb (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_valid_i   (meb_alloc_valid),
      .alloc_i         (meb_alloc),
      .raw_valid_i     ('0),
      .raw_i           ('0),
      .close_valid_i   (meb_close_valid),
      .close_i         (meb_close),
      .trk_wr_valid_i  (1'b0),
      .trk_wr_i        ('0),
      .trk_done_valid_i(meb_done_valid),
      .trk_done_i      (meb_done),
      .free_valid_i    (meb_free_valid),
      .free_slot_i     (meb_free_slot),
      .cmd_valid_i     (meb_cmd_valid),
      .cmd_i           (meb_cmd),
      .daq_tready_i    (meb_daq_ready)
  );

  always_ff @(posedge clk) begin
    meb_cmd_taken_q <= meb_cmd_valid && u_meb.cmd_ready;
  end

  // CONFIGURATION
  logic               apb_sel = 1'b0;
  logic               apb_enable = 1'b0;
  logic               apb_write = 1'b0;
  logic        [15:0] apb_addr = '0;
  logic        [31:0] apb_wdata = '0;
  logic               cfg_acquire = 1'b0;
  logic [EVNUM_W-1:0] cfg_evnum = '0;
  logic               cfg_release = 1'b0;
  logic               cfg_release_bank = 1'b0;
  tt_tbl_rsp_t        cfg_table_rsp = '0;
  logic               apb_done_q;

  tt_cfg_formal u_cfg (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (apb_sel),
      .penable_i          (apb_enable),
      .pwrite_i           (apb_write),
      .paddr_i            (apb_addr),
      .pwdata_i           (apb_wdata),
      .pretrigger_i       (cfg_acquire),
      .pretrigger_evnum_i (cfg_evnum),
      .bank_acquire_i     (cfg_acquire),
      .bank_release_i     (cfg_release),
      .bank_release_bank_i(cfg_release_bank),
      .tbl_rsp_i          (cfg_table_rsp),
      .busy_i             (1'b0),
      .slots_free_i       ('0),
      .queue_free_i       ('0),
      .event_count_i      ('0),
      .link_count_i       ('0)
  );

  always_ff @(posedge clk) begin
    apb_done_q <= apb_sel && apb_enable && u_cfg.pready;
  end

  // EVENT SEQUENCER
  // One instance sees a stalling decision unit and buffer, the other a prompt one for the retire
  // bound. Bank 0 enables both links and every exchange side, bank 1 masks link 1 and enables the
  // lower input and the upper output.
  localparam int unsigned SEQ_EVENTS = 4;
  localparam int unsigned SEQ_LINKS = 2;
  localparam int unsigned SEQ_CHANNELS = 3;
  localparam int unsigned SEQ_DEPTH = 2 * SEQ_EVENTS;

  logic                                                  seq_pretrigger = 1'b0;
  logic      [EVNUM_W-1:0]                               seq_pretrigger_evnum = '0;
  logic                                                  seq_l1a = 1'b0;
  logic                                                  seq_l1r = 1'b0;
  logic      [EVNUM_W-1:0]                               seq_l1_evnum = '0;
  logic                                                  seq_l2a = 1'b0;
  logic                                                  seq_l2r = 1'b0;
  logic      [EVNUM_W-1:0]                               seq_l2_evnum = '0;
  logic                                                  seq_active_bank = 1'b0;
  tt_evcfg_t [        1:0]                               seq_evcfg;
  logic                                                  seq_slot_avail = 1'b0;
  logic      [ SLOT_W-1:0]                               seq_slot_next = '0;
  logic      [        1:0][SEQ_LINKS-1:0]                seq_close_valid = '0;
  tt_close_t [        1:0][SEQ_LINKS-1:0]                seq_close = '0;
  logic      [        1:0][SEQ_CHANNELS-1:0]             seq_walk_done = '0;
  logic      [        1:0]                               seq_be_release = '0;
  logic      [        1:0]                               seq_be_release_bank = '0;
  logic                                                  seq_dec_ready = 1'b0;
  logic      [        1:0]                               seq_dec_done = '0;
  logic      [        1:0][   QIDX_W-1:0]                seq_dec_done_qidx = '0;
  logic                                                  seq_cmd_ready = 1'b0;
  logic      [        1:0][          1:0]                seq_xin_close_valid = '0;
  tt_xin_close_t [    1:0][          1:0]                seq_xin_close = '0;
  logic      [        1:0][          1:0]                seq_xout_done = '0;
  tt_xout_status_t [  1:0][          1:0]                seq_xout_status = '0;
  logic                                                  seq_import_idle = 1'b1;
  logic      [        1:0][SEQ_DEPTH-1:0]                seq_valid;
  logic      [        1:0][SEQ_DEPTH-1:0][SEQ_LINKS-1:0] seq_closed;
  logic      [        1:0][SEQ_DEPTH-1:0]                seq_requested;
  logic      [        1:0][SEQ_DEPTH-1:0]                seq_decided;
  logic      [        1:0][SEQ_CHANNELS-1:0]             seq_walk_pending;
  logic      [        1:0][          1:0]                seq_bank_busy;
  logic      [        1:0][SEQ_DEPTH-1:0][          1:0] seq_xin_awaits;
  logic      [        1:0][          1:0]                seq_xout_due;
  logic                                                  seq_dec_take;
  logic      [ QIDX_W-1:0]                               seq_dec_qidx;

  always_comb begin
    seq_evcfg = '0;
    seq_evcfg[0].cfg_id = 8'd1;
    seq_evcfg[0].link_enable = '1;
    seq_evcfg[1].cfg_id = 8'd2;
    seq_evcfg[1].link_enable = ~MAX_LINKS'(2);
  end

  for (genvar mode = 0; mode < 2; mode++) begin : g_seq
    tt_event_seq_formal #(
        .EVENTS  (SEQ_EVENTS),
        .LAYERS  (SEQ_LINKS / 2),
        .PROGRESS(mode == 1)
    ) u_seq (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .pretrigger_i      (seq_pretrigger),
        .pretrigger_evnum_i(seq_pretrigger_evnum),
        .l1a_i             (seq_l1a),
        .l1r_i             (seq_l1r),
        .l1_evnum_i        (seq_l1_evnum),
        .l2a_i             (seq_l2a),
        .l2r_i             (seq_l2r),
        .l2_evnum_i        (seq_l2_evnum),
        .ctrl_i            ('0),
        .active_bank_i     (seq_active_bank),
        .evcfg_i           (seq_evcfg),
        .slot_avail_i      (seq_slot_avail),
        .slot_next_i       (seq_slot_next),
        .slots_free_i      ('0),
        .close_valid_i     (seq_close_valid[mode]),
        .close_i           (seq_close[mode]),
        .xchg_enable_i     ({4'b1001, 4'b1111}),
        .xin_close_valid_i (seq_xin_close_valid[mode]),
        .xin_close_i       (seq_xin_close[mode]),
        .xout_done_i       (seq_xout_done[mode]),
        .xout_status_i     (seq_xout_status[mode]),
        .import_idle_i     (seq_import_idle),
        .walk_done_i       (seq_walk_done[mode]),
        .be_release_i      (seq_be_release[mode]),
        .be_release_bank_i (seq_be_release_bank[mode]),
        .dec_req_ready_i   (mode == 1 || seq_dec_ready),
        .dec_done_i        (seq_dec_done[mode]),
        .dec_done_qidx_i   (seq_dec_done_qidx[mode]),
        .meb_readout_ready_i(mode == 1 || seq_cmd_ready)
    );

    // Model state that the drivers read
    assign seq_valid[mode]      = u_seq.valid_q;
    assign seq_closed[mode]     = u_seq.closed_q;
    assign seq_requested[mode]  = u_seq.requested_q;
    assign seq_decided[mode]    = u_seq.decided_q;
    assign seq_xout_due[mode]   = u_seq.xout_any;

    for (genvar entry = 0; entry < SEQ_DEPTH; entry++) begin : g_awaits
      assign seq_xin_awaits[mode][entry] = {2{u_seq.valid_q[entry]}} & u_seq.xin_wait_q[entry]
          & ~u_seq.xin_closed_q[entry];
    end
    assign seq_walk_pending[mode] = u_seq.u_seq.walk_pending_q;
    assign seq_bank_busy[mode]  = u_seq.u_seq.bank_busy_q;

    // Readout commands and retired events, so a run that reaches neither fails
    int unsigned readouts;
    int unsigned retired;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        readouts <= 0;
        retired  <= 0;
      end else begin
        if (u_seq.cmd_push) readouts <= readouts + 1;
        if (u_seq.retire) retired <= retired + 1;
      end
    end

    if (mode == 1) begin : g_prompt
      assign seq_dec_take = u_seq.dec_take;
      assign seq_dec_qidx = u_seq.dec_req.qidx;
    end
  end

  // The prompt decision unit answers in the cycle after the request is taken
  logic              seq_dec_taken_q;
  logic [QIDX_W-1:0] seq_dec_taken_qidx_q;

  always_ff @(posedge clk) begin
    seq_dec_taken_q      <= seq_dec_take;
    seq_dec_taken_qidx_q <= seq_dec_qidx;
  end

  // LINK INPUT
  // Bank 0 has both timers, bank 1 the event limit alone.
  logic             link_valid = 1'b0;
  logic      [31:0] link_data = '0;
  logic             link_parity = 1'b0;
  logic             link_open = 1'b0;
  tt_tag_t          link_tag = '0;
  tt_evcfg_t [ 1:0] link_evcfg;
  tt_time_t         link_now = '0;

  always_comb begin
    link_evcfg = '0;
    link_evcfg[0].link_enable = '1;
    link_evcfg[0].timeout = 16'd6;
    link_evcfg[0].event_limit = 16'd20;
    link_evcfg[1].event_limit = 16'd9;
  end

  int unsigned link_expiries;

  always_ff @(posedge clk) begin
    if (!rst_n) link_expiries <= 0;
    else if (u_link.close_now && !u_link.marker) link_expiries <= link_expiries + 1;
  end

  tt_link_input_formal #(
      .EVENTS(EVENTS)
  ) u_link (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .link_valid_i (link_valid),
      .link_data_i  (link_data),
      .link_parity_i(link_parity),
      .ev_open_i    (link_open),
      .ev_tag_i     (link_tag),
      .evcfg_i      (link_evcfg),
      .now_i        (link_now),
      .store_rd_i   ('0)
  );

  // SLOT ALLOCATOR OF THE REMOVER
  // Two sizes: the proof's and the default build's (nine ports, 255 slots). Phases with few
  // releases keep the remover's share at its limit.
  for (genvar size = 0; size < 2; size++) begin : g_alloc
    localparam int unsigned PORTS = size == 0 ? 3 : 9;
    localparam int unsigned SLOTS = size == 0 ? 19 : 255;
    localparam int unsigned HELD_LIMIT = SLOTS - 5 * PORTS;
    localparam int unsigned CLEAR_PER_MILLE = size == 0 ? 20 : 4;

    logic [1:0]            clear = '0;
    logic [1:0][PORTS-1:0] consume = '0;
    logic [1:0][SLOTS-1:0] release_slots = '0;

    tt_dedup_alloc_formal #(
        .PORTS(PORTS),
        .SLOTS(SLOTS)
    ) u_alloc (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .clear_i  (clear),
        .consume_i(consume),
        .release_i(release_slots)
    );

    // Clears, takes, cycles at the limit and slots taken again in a later event of their bank, so
    // a run that reaches none of them fails
    int unsigned clears;
    int unsigned takes;
    int unsigned full;
    int unsigned reuses;
    logic [1:0][SLOTS-1:0] earlier_q;  // taken in an earlier event of the bank
    logic [1:0][SLOTS-1:0] current_q;  // taken since the last clear

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        clears    <= 0;
        takes     <= 0;
        full      <= 0;
        reuses    <= 0;
        earlier_q <= '0;
        current_q <= '0;
      end else begin
        automatic int unsigned cycle_clears = 0;
        automatic int unsigned cycle_takes = 0;
        automatic int unsigned cycle_full = 0;
        automatic int unsigned cycle_reuses = 0;
        for (int bank = 0; bank < 2; bank++) begin
          if (clear[bank]) begin
            cycle_clears++;
            earlier_q[bank] <= earlier_q[bank] | current_q[bank];
            current_q[bank] <= '0;
          end else begin
            current_q[bank] <= current_q[bank] | u_alloc.taken[bank];
          end
          cycle_takes += $countones(consume[bank]);
          cycle_reuses += $countones(u_alloc.taken[bank] & earlier_q[bank]);
          if ($countones(u_alloc.held_q[bank]) == HELD_LIMIT) cycle_full++;
        end
        clears <= clears + cycle_clears;
        takes  <= takes + cycle_takes;
        full   <= full + cycle_full;
        reuses <= reuses + cycle_reuses;
      end
    end

    // Model state that the driver reads
    logic [1:0][SLOTS-1:0] held;
    logic [1:0][PORTS-1:0] rsv_valid;

    assign held      = u_alloc.held_q;
    assign rsv_valid = u_alloc.rsv_valid;

    // A clear mark comes now and then, sometimes in two cycles in a row. A port takes from one
    // bank per cycle while the remover's share is below its limit.
    task automatic drive();
      int unsigned release_percent;
      release_percent = (takes / (40 * PORTS)) % 2 == 0 ? 30 : 1;
      for (int bank = 0; bank < 2; bank++) begin
        int unsigned kept;
        clear[bank] = clear[bank] ? chance(30) : $urandom_range(999) < CLEAR_PER_MILLE;
        release_slots[bank] = '0;
        if (!clear[bank]) begin
          for (int slot = 0; slot < int'(SLOTS); slot++) begin
            release_slots[bank][slot] = held[bank][slot] && chance(release_percent);
          end
        end
        kept = $countones(held[bank] & ~release_slots[bank]);
        for (int port = 0; port < int'(PORTS); port++) consume[bank][port] = 1'b0;
        for (int port = 0; port < int'(PORTS); port++) begin
          if (!clear[bank] && rsv_valid[bank][port] && kept < HELD_LIMIT
              && (bank == 0 || !consume[0][port]) && chance(
                  60
              )) begin
            consume[bank][port] = 1'b1;
            kept++;
          end
        end
      end
    endtask
  end

  // DUPLICATE REMOVER
  // Two sizes: the proof's two segments per link and four, which gives ten candidates per port and
  // event with the import of each side.
  localparam int unsigned DEDUP_PORTS = 3;
  localparam int unsigned DEDUP_LAYERS = 4;

  logic                                                dedup_open = 1'b0;
  tt_tag_t                                             dedup_tag = '0;
  logic      [1:0][ DEDUP_PORTS-1:0]                   dedup_valid = '0;
  logic      [1:0][ DEDUP_PORTS-1:0]                   dedup_bank = '0;
  tt_segid_t [1:0][ DEDUP_PORTS-1:0][DEDUP_LAYERS-1:0] dedup_segid = '0;
  logic      [1:0][MAX_CHANNELS-1:0]                   dedup_done = '0;
  logic      [1:0][MAX_CHANNELS-1:0]                   dedup_done_bank = '0;

  for (genvar size = 0; size < 2; size++) begin : g_dedup
    localparam int unsigned SEGS = 2 << size;
    localparam int unsigned LOCALS = 2 * SEGS;
    localparam int unsigned DEPTH = LOCALS + 2;  // one import per layer and side
    localparam tt_build_t BUILD = '{
        layers: DEDUP_LAYERS,
        channels: 3,
        segs_per_link: SEGS,
        events: 4,
        min_layers: 4
    };
    localparam int unsigned REF_LAYER = tt_ref_layer(BUILD, 0);

    tt_dedup_formal #(
        .SEGS(SEGS)
    ) u_dedup (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .ev_open_i        (dedup_open),
        .ev_tag_i         (dedup_tag),
        .cand_valid_i     (dedup_valid[size]),
        .cand_bank_i      (dedup_bank[size]),
        .cand_segid_i     (dedup_segid[size]),
        .event_done_i     (dedup_done[size]),
        .event_done_bank_i(dedup_done_bank[size])
    );

    // Finals, survivors, drops and issues with an import reference of each side, so a run that
    // reaches none fails
    int unsigned finals;
    int unsigned survivors;
    int unsigned drops;
    int unsigned lower_refs;
    int unsigned upper_refs;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        finals     <= 0;
        survivors  <= 0;
        drops      <= 0;
        lower_refs <= 0;
        upper_refs <= 0;
      end else begin
        for (int port = 0; port < int'(DEDUP_PORTS); port++) begin
          if (u_dedup.fit_valid[port]) begin
            case (u_dedup.fit_req[port].cand.segid[REF_LAYER].source)
              SOURCE_LOWER: lower_refs <= lower_refs + 1;
              SOURCE_UPPER: upper_refs <= upper_refs + 1;
              default: ;
            endcase
          end
        end
        for (int bank = 0; bank < 2; bank++) begin
          if (u_dedup.final_flag[bank] && !u_dedup.final_q[bank]) begin
            finals <= finals + 1;
            survivors <= survivors + $countones(u_dedup.survivors[bank]);
          end
          if (!u_dedup.clear_q[bank] && (u_dedup.live_q[bank] & ~u_dedup.live[bank]) != '0) begin
            drops <= drops + 1;
          end
        end
      end
    end

    // Model state that the drivers read
    localparam int unsigned ARRIVAL_W = $clog2(DEPTH + 1);
    localparam int unsigned LOCAL_W = $clog2(LOCALS + 1);

    logic [1:0] open;
    logic [1:0] final_flag;
    logic [DEDUP_PORTS-1:0] waiting;
    logic [1:0][MAX_CHANNELS-1:0] ended;
    logic [1:0][DEDUP_PORTS-1:0][ARRIVAL_W-1:0] arrivals;
    logic [1:0][DEDUP_PORTS-1:0][LOCAL_W-1:0] locals;
    logic [1:0][DEDUP_PORTS-1:0][1:0] ref_used;

    logic [1:0] cleared;

    assign open       = u_dedup.open_q;
    assign cleared    = u_dedup.clear_q;
    assign final_flag = u_dedup.final_flag;
    assign waiting    = u_dedup.waiting_q;
    assign ended      = u_dedup.ended_q;
    assign arrivals   = u_dedup.arrivals_q;
    assign locals     = u_dedup.locals_q;
    assign ref_used   = u_dedup.ref_used_q;

    // Both sizes take the same event opens, each bank once its last event is final
    function automatic logic may_open(logic bank);
      return !open[bank] || final_flag[bank];
    endfunction

    function automatic tt_segid_t local_segid();
      return '{
          source: $urandom_range(0, 1) == 1 ? SOURCE_HALF1 : SOURCE_HALF0,
          index: INDEX_W'($urandom_range(SEGS - 1))
      };
    endfunction

    // A quarter of the segments are imports. A port takes one candidate per reference entry, so a
    // reference already taken is replaced by one that is still free.
    task automatic drive(int unsigned percent);
      logic bank;
      tt_segid_t reference;

      for (int port = 0; port < int'(DEDUP_PORTS); port++) begin
        if (!waiting[port]) begin
          bank = 1'($urandom);
          dedup_bank[size][port] = bank;
          dedup_valid[size][port] = open[bank] && !dedup_open && !cleared[bank]
              && !ended[bank][port] && int'(arrivals[bank][port]) < DEPTH && chance(percent);
          for (int layer = 0; layer < int'(DEDUP_LAYERS); layer++) begin
            case ($urandom_range(0, 7))
              0: dedup_segid[size][port][layer] = '{source: SOURCE_LOWER, index: '0};
              1: dedup_segid[size][port][layer] = '{source: SOURCE_UPPER, index: '0};
              default: dedup_segid[size][port][layer] = local_segid();
            endcase
          end
          reference = dedup_segid[size][port][REF_LAYER];
          if (reference.source[1] && ref_used[bank][port][reference.source[0]]) begin
            reference = local_segid();
          end
          if (!reference.source[1] && int'(locals[bank][port]) == LOCALS) begin
            reference = '{source: ref_used[bank][port][0] ? SOURCE_UPPER : SOURCE_LOWER, index: '0};
          end
          dedup_segid[size][port][REF_LAYER] = reference;
        end
      end
      for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
        bank = 1'($urandom);
        dedup_done_bank[size][channel] = bank;
        dedup_done[size][channel] = open[bank] && !dedup_open && !ended[bank][channel]
            && !(dedup_valid[size][channel] && dedup_bank[size][channel] == bank)
            && (int'(arrivals[bank][channel]) == DEPTH || chance(4));
      end
    endtask
  end

  // DRIVERS
  // Inputs change on the falling edge, from the state the rising edge left.
  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic drive_fifo();
    fifo_push_valid = chance(60);
    fifo_push_data  = 4'($urandom);
    fifo_pop_ready  = chance(50);
  endtask

  task automatic drive_slice();
    if (!slice_valid || slice_taken_q) begin
      slice_valid = chance(70);
      slice_data  = 4'($urandom);
    end
    slice_ready = chance(60);
  endtask

  task automatic drive_meb();
    int unsigned slot;

    meb_alloc_valid = chance(20);
    meb_alloc       = '0;
    meb_alloc.evnum = 24'($urandom);

    for (int link = 0; link < LINKS; link++) begin
      slot = $urandom_range(EVENTS - 1);
      meb_close_valid[link] = u_meb.owned_q[slot] && !u_meb.closed_q[slot][link] && chance(30);
      meb_close[link] = '0;
      meb_close[link].slot_valid = 1'b1;
      meb_close[link].slot = SLOT_W'(slot);
    end

    slot = $urandom_range(EVENTS - 1);
    meb_done_valid = u_meb.owned_q[slot] && !u_meb.done_q[slot] && chance(30);
    meb_done = '0;
    meb_done.slot = SLOT_W'(slot);

    if (!meb_cmd_valid || meb_cmd_taken_q) begin
      slot = $urandom_range(EVENTS - 1);
      meb_cmd_valid = u_meb.owned_q[slot] && !u_meb.commanded_q[slot] && chance(15);
      meb_cmd = '0;
      meb_cmd.op = MEB_READOUT;
      meb_cmd.slot_valid = 1'b1;
      meb_cmd.slot = SLOT_W'(slot);
      meb_cmd.evnum = u_meb.u_meb.desc_q[slot].evnum;
    end

    // A free never names the slot of a readout still waiting on the port
    slot = $urandom_range(EVENTS - 1);
    meb_free_valid = u_meb.owned_q[slot] && !u_meb.commanded_q[slot] && chance(15)
        && !(meb_cmd_valid && meb_cmd.slot == SLOT_W'(slot));
    meb_free_slot = SLOT_W'(slot);
    meb_daq_ready = chance(70);
  endtask

  task automatic drive_cfg();
    int unsigned pick;

    // APB: setup, then access until ready
    if (apb_done_q) begin
      apb_sel    = 1'b0;
      apb_enable = 1'b0;
    end else if (apb_sel) begin
      apb_enable = 1'b1;
    end else if (chance(40)) begin
      pick      = $urandom_range(5);
      apb_sel   = 1'b1;
      apb_write = pick != 5;
      apb_wdata = $urandom;
      apb_addr  = 16'h1000 + 16'(4 * $urandom_range(4));
      if (pick == 0) begin
        apb_addr  = 16'h000C;
        apb_wdata = 32'd1;
      end else if (pick == 1) begin
        apb_addr = 16'h4000 + 16'(4 * $urandom_range(15));
      end else if (pick == 5) begin
        apb_addr = 16'h0008;
      end
    end
    cfg_table_rsp = '0;
    cfg_table_rsp.ready = chance(50);
    cfg_table_rsp.rdata = $urandom;

    // Events take the active bank and give back a bank they hold
    cfg_acquire = chance(10) && int'(u_cfg.users_q[0]) + int'(u_cfg.users_q[1]) < 2 * EVENTS;
    cfg_evnum = EVNUM_W'($urandom);
    pick = $urandom_range(1);
    cfg_release = u_cfg.users_q[pick] != '0 && chance(10);
    cfg_release_bank = 1'(pick);
  endtask

  task automatic drive_seq();
    int unsigned entry;

    seq_pretrigger = chance(15);
    seq_pretrigger_evnum = EVNUM_W'($urandom_range(3));
    seq_l1a = chance(8);
    seq_l1r = chance(5);
    seq_l1_evnum = EVNUM_W'($urandom_range(3));
    seq_l2a = chance(8);
    seq_l2r = chance(5);
    seq_l2_evnum = EVNUM_W'($urandom_range(3));
    if (chance(2)) seq_active_bank = !seq_active_bank;
    seq_slot_avail = chance(80);
    seq_slot_next  = SLOT_W'($urandom_range(SEQ_EVENTS - 1));
    seq_dec_ready  = chance(60);
    seq_cmd_ready  = chance(60);
    seq_import_idle = chance(70);

    for (int mode = 0; mode < 2; mode++) begin
      for (int link = 0; link < SEQ_LINKS; link++) begin
        entry = $urandom_range(SEQ_DEPTH - 1);
        seq_close_valid[mode][link] = seq_valid[mode][entry] && !seq_closed[mode][entry][link]
            && chance(20);
        seq_close[mode][link] = '0;
        seq_close[mode][link].qidx = QIDX_W'(entry);
      end
      for (int side = 0; side < 2; side++) begin
        entry = $urandom_range(SEQ_DEPTH - 1);
        seq_xin_close_valid[mode][side] = seq_xin_awaits[mode][entry][side] && chance(20);
        seq_xin_close[mode][side].qidx = QIDX_W'(entry);
        seq_xin_close[mode][side].status = tt_xin_status_t'($urandom);
        seq_xout_done[mode][side] = seq_xout_due[mode][side] && chance(25);
        seq_xout_status[mode][side] = tt_xout_status_t'($urandom);
      end
      for (int channel = 0; channel < SEQ_CHANNELS; channel++) begin
        seq_walk_done[mode][channel] = seq_walk_pending[mode][channel] && chance(30);
      end
      entry = $urandom_range(1);
      seq_be_release[mode] = seq_bank_busy[mode][entry] && chance(20);
      seq_be_release_bank[mode] = 1'(entry);
      if (mode == 1) begin
        seq_dec_done[mode] = seq_dec_taken_q;
        seq_dec_done_qidx[mode] = seq_dec_taken_qidx_q;
      end else begin
        entry = $urandom_range(SEQ_DEPTH - 1);
        seq_dec_done[mode] = seq_requested[mode][entry] && !seq_decided[mode][entry] && chance(40);
        seq_dec_done_qidx[mode] = QIDX_W'(entry);
      end
    end
  endtask

  task automatic drive_link();
    link_valid = chance(30);
    link_data  = $urandom;
    if (chance(25)) link_data[Y_W-1:0] = MARKER_Y;
    link_parity = 1'($urandom);
    link_open = int'(u_link.open_q) < 2 * EVENTS && chance(10);
    link_tag = '0;
    link_tag.cfg_bank = 1'($urandom);
    link_tag.slot_valid = 1'b1;
    link_tag.processed = 1'($urandom);
    link_now = link_now + 1'b1;
  endtask

  // A port takes the head of one bank's queue, and the held slots stay within the bound.
  task automatic drive_alloc();
    g_alloc[0].drive();
    g_alloc[1].drive();
  endtask

  task automatic drive_dedup();
    logic bank;

    bank = 1'($urandom);
    dedup_open = chance(5) && g_dedup[0].may_open(bank) && g_dedup[1].may_open(bank);
    dedup_tag = tt_tag_t'($urandom);
    dedup_tag.processed = chance(80);
    dedup_tag.be_bank = bank;
    g_dedup[0].drive(40);
    g_dedup[1].drive(40);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      unique case (test)
        "fifo": drive_fifo();
        "slice": drive_slice();
        "meb": drive_meb();
        "cfg": drive_cfg();
        "seq": drive_seq();
        "link": drive_link();
        "dedup": drive_dedup();
        "dedup_alloc": drive_alloc();
        default: ;
      endcase
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      $fatal(1, "no +test given");
    end
    fifo_tracked  = 4'($urandom);
    slice_tracked = 4'($urandom);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (test == "seq") begin
      $display("seq: %0d and %0d readout commands, %0d and %0d retired", g_seq[0].readouts,
               g_seq[1].readouts, g_seq[0].retired, g_seq[1].retired);
      if (g_seq[0].readouts == 0 || g_seq[1].readouts == 0 || g_seq[0].retired == 0
          || g_seq[1].retired == 0) begin
        $fatal(1, "seq: no readout command or no retired event");
      end
    end
    if (test == "link") begin
      $display("link: %0d closes at an expiry", link_expiries);
      if (link_expiries == 0) $fatal(1, "link: no close at an expiry");
    end
    if (test == "dedup_alloc") begin
      for (int size = 0; size < 2; size++) begin
        $display("dedup_alloc size %0d: %0d clears, %0d takes, %0d cycles full, %0d taken again",
                 size, size == 0 ? g_alloc[0].clears : g_alloc[1].clears,
                 size == 0 ? g_alloc[0].takes : g_alloc[1].takes,
                 size == 0 ? g_alloc[0].full : g_alloc[1].full,
                 size == 0 ? g_alloc[0].reuses : g_alloc[1].reuses);
      end
      if (g_alloc[0].clears == 0 || g_alloc[0].full == 0 || g_alloc[0].reuses == 0
          || g_alloc[1].clears == 0 || g_alloc[1].full == 0 || g_alloc[1].reuses == 0) begin
        $fatal(1, "dedup_alloc: no clear, no cycle at the limit or no slot taken again");
      end
    end
    if (test == "dedup") begin
      for (int size = 0; size < 2; size++) begin
        $display("dedup size %0d: %0d finals, %0d survivors, %0d drops, %0d and %0d issues with a lower and an upper import reference",
                 size, size == 0 ? g_dedup[0].finals : g_dedup[1].finals,
                 size == 0 ? g_dedup[0].survivors : g_dedup[1].survivors,
                 size == 0 ? g_dedup[0].drops : g_dedup[1].drops,
                 size == 0 ? g_dedup[0].lower_refs : g_dedup[1].lower_refs,
                 size == 0 ? g_dedup[0].upper_refs : g_dedup[1].upper_refs);
      end
      if (g_dedup[0].finals == 0 || g_dedup[1].finals == 0 || g_dedup[0].drops == 0
          || g_dedup[1].drops == 0) begin
        $fatal(1, "dedup: no final or no dropped candidate");
      end
      if (g_dedup[0].lower_refs == 0 || g_dedup[0].upper_refs == 0
          || g_dedup[1].lower_refs == 0 || g_dedup[1].upper_refs == 0) begin
        $fatal(1, "dedup: no issue with an import reference of one side");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
