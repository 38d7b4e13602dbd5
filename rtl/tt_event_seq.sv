// Event queue and trigger sequence of the track trigger processor.
module tt_event_seq
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD       = TT_BUILD_DEFAULT,
    localparam int unsigned LINKS       = tt_links(BUILD),
    localparam int unsigned LAYERS      = BUILD.layers,
    localparam int unsigned CHANNELS    = BUILD.channels,
    localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Trigger sequence
    input  logic                              pretrigger_i,
    input  logic            [    EVNUM_W-1:0] pretrigger_evnum_i,
    input  logic                              l1a_i,
    input  logic                              l1r_i,
    input  logic            [    EVNUM_W-1:0] l1_evnum_i,
    input  logic                              l2a_i,
    input  logic                              l2r_i,
    input  logic            [    EVNUM_W-1:0] l2_evnum_i,
    output logic                              busy_o,
    output tt_time_t                          now_o,
    // Configuration
    input  tt_ctrl_t                          ctrl_i,
    input  logic                              active_bank_i,
    input  tt_evcfg_t       [            1:0] evcfg_i,
    output logic                              bank_acquire_o,
    output logic                              bank_release_o,
    output logic                              bank_release_bank_o,
    // Scheduled commit
    /* verilator lint_off UNUSEDSIGNAL */  // only the overdue flag is read here
    input  tt_commit_at_t                     commit_at_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tt_evnum_valid_t                   commit_late_i,
    // Buffer slots
    input  logic                              slot_avail_i,
    input  logic            [     SLOT_W-1:0] slot_next_i,
    input  logic            [       SLOT_W:0] slots_free_i,
    output tt_meb_alloc_t                     alloc_o,
    output logic            [       QIDX_W:0] queue_free_o,
    // Event open broadcast, whose tag the top completes with the bank and the slot
    output logic                              ev_open_o,
    output tt_seq_tag_t                       ev_seq_tag_o,
    // The same open for each exchange receiver, from registers of its own
    output logic            [            1:0] xin_open_o,
    output tt_seq_tag_t     [            1:0] xin_seq_tag_o,
    output logic            [            1:0][EVNUM_W-1:0] xin_evnum_o,
    // Link closes
    input  logic            [      LINKS-1:0] close_valid_i,
    input  tt_close_t       [      LINKS-1:0] close_i,
    // Exchange: settings, receiver closes, collector reports and the sorters' import queues
    /* verilator lint_off UNUSEDSIGNAL */  // only the enable bits are read here
    input  tt_xchg_cfg_t    [            1:0] xcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [            1:0] xin_close_valid_i,  // [side], once per awaited event
    input  tt_xin_close_t   [            1:0] xin_close_i,
    input  logic            [            1:0] xout_done_i,        // [side], once per opened event, in order
    input  tt_xout_status_t [            1:0] xout_status_i,
    input  logic            [     LAYERS-1:0] import_idle_i,
    // Front end
    output logic                              fe_start_o,
    output logic                              fe_be_bank_o,
    output logic                              fe_cfg_bank_o,
    input  logic            [   CHANNELS-1:0] walk_done_i,
    // Back end
    output logic            [            1:0] be_cfg_bank_o,
    input  logic                              be_release_i,
    input  logic                              be_release_bank_i,
    // Decision requests in event order
    output logic                              dec_req_valid_o,
    output tt_dec_req_t                       dec_req_o,
    input  logic                              dec_req_ready_i,
    input  logic                              dec_done_i,
    input  logic            [     QIDX_W-1:0] dec_done_qidx_i,
    // Entries left on the old bank by a late scheduled commit
    output logic            [QUEUE_DEPTH-1:0] late_entries_o,
    // Buffer frees and readouts
    output logic                              meb_free_valid_o,
    output logic            [     SLOT_W-1:0] meb_free_slot_o,
    output logic                              meb_readout_valid_o,
    output tt_meb_cmd_t                       meb_readout_o,
    input  logic                              meb_readout_ready_i,
    // Counters
    output tt_event_count_t                   event_count_o
);

  localparam int unsigned DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [QIDX_W:0] FULL = (QIDX_W + 1)'(DEPTH);
  localparam int unsigned CMD_DEPTH = 4;
  localparam tt_time_t XIN_CLOSE_DELAY = tt_time_t'(8);  // receiver close after its last input

  typedef enum logic [1:0] {
    TRIG_WAIT_L1,
    TRIG_WAIT_L2,
    TRIG_ACCEPTED,
    TRIG_REJECTED
  } tt_trig_state_e;

  typedef logic [DEPTH-1:0] tt_entry_mask_t;

  // Requests below each entry, as a parallel prefix of log2(DEPTH) levels of OR
  function automatic tt_entry_mask_t below(tt_entry_mask_t request);
    tt_entry_mask_t span;
    span = request << 1;
    for (int unsigned shift = 1; shift < DEPTH; shift *= 2) begin
      span |= span << shift;
    end
    return span;
  endfunction

  // Requests older than each entry, counting around the ring from the head, given the entries from
  // the head to the top of the ring
  function automatic tt_entry_mask_t ahead(tt_entry_mask_t request, tt_entry_mask_t from_first);
    tt_entry_mask_t first;
    first = request & from_first;
    return (from_first & below(first)) | (~from_first & (below(request) | {DEPTH{first != '0}}));
  endfunction

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] pointer);
    return pointer == LAST ? '0 : pointer + 1'b1;
  endfunction

  // CYCLE COUNTER
  // The receiver stamp runs XIN_CLOSE_DELAY cycles behind the counter, so that a receiver close
  // takes the cycle of its closing beat or timeout without an adder on the update path.
  tt_time_t xin_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_o       <= '0;
      xin_stamp_q <= '0 - XIN_CLOSE_DELAY;
    end else begin
      now_o       <= now_o + 1'b1;
      xin_stamp_q <= now_o - XIN_CLOSE_DELAY + 1'b1;
    end
  end

  // INPUT REGISTER
  logic               pre_valid_q;
  logic [EVNUM_W-1:0] pre_evnum_q;
  logic               pre_bank;
  logic [CFGID_W-1:0] pre_cfg_id;
  logic               l1_valid_q;
  logic               l1_accept_q;
  logic               l1_both_q;
  logic [EVNUM_W-1:0] l1_evnum_q;
  logic               l2_valid_q;
  logic               l2_accept_q;
  logic               l2_both_q;
  logic [EVNUM_W-1:0] l2_evnum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      l1_valid_q  <= 1'b0;
      l2_valid_q  <= 1'b0;
    end else begin
      pre_valid_q <= pretrigger_i;
      l1_valid_q  <= l1a_i || l1r_i;
      l2_valid_q  <= l2a_i || l2r_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pre_evnum_q <= pretrigger_evnum_i;
    l1_accept_q <= l1a_i;
    l1_both_q   <= l1a_i && l1r_i;
    l1_evnum_q  <= l1_evnum_i;
    l2_accept_q <= l2a_i;
    l2_both_q   <= l2a_i && l2r_i;
    l2_evnum_q  <= l2_evnum_i;
  end

  // QUEUE STATE
  logic           [    PTR_W-1:0] head_q;
  tt_entry_mask_t                 from_head_q;
  logic           [    PTR_W-1:0] tail_q;
  logic           [     QIDX_W:0] count_q;
  tt_entry_mask_t                 valid_q;
  tt_trig_state_e                 trig_q        [DEPTH];
  logic           [    LINKS-1:0] closed_q      [DEPTH];
  logic           [    LINKS-1:0] enabled_q     [DEPTH];  // link enables of the event's bank
  tt_entry_mask_t                 requested_q;
  tt_entry_mask_t                 dec_done_q;
  tt_entry_mask_t                 released_q;
  tt_entry_mask_t                 free_pending_q;
  tt_entry_mask_t                 readout_pending_q;

  logic           [  EVNUM_W-1:0] evnum_q       [DEPTH];
  logic           [  CFGID_W-1:0] cfg_id_q      [DEPTH];
  tt_entry_mask_t                 processed_q;
  tt_entry_mask_t                 be_bank_q;
  tt_entry_mask_t                 cfg_bank_q;
  tt_entry_mask_t                 slot_valid_q;
  logic           [   SLOT_W-1:0] slot_q        [DEPTH];
  tt_entry_mask_t                 link_error_q;
  tt_entry_mask_t                 timeout_q;
  tt_entry_mask_t                 late_q;
  tt_time_t                       last_time_q   [DEPTH];
  logic           [SUMMARY_W-1:0] summary_q     [DEPTH];

  // Exchange sides of each entry, [0] lower and [1] upper
  logic             [        1:0] xin_wait_q    [DEPTH];  // input enabled in a processed event
  logic             [        1:0] xout_used_q   [DEPTH];  // output enabled in a processed event
  logic             [        1:0] xin_closed_q  [DEPTH];
  logic             [        1:0] xout_done_q   [DEPTH];
  tt_xside_status_t [        1:0] xstatus_q     [DEPTH];
  logic             [  PTR_W-1:0] xout_ptr_q    [2];     // oldest entry without xout_done

  tt_entry_mask_t                 input_closed;
  tt_entry_mask_t                 all_closed;
  tt_entry_mask_t                 outputs_done;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    assign input_closed[entry] = valid_q[entry] && (closed_q[entry] | ~enabled_q[entry]) == '1
        && (xin_closed_q[entry] | ~xin_wait_q[entry]) == 2'b11;
    assign all_closed[entry] = valid_q[entry] && closed_q[entry] == '1;
    assign outputs_done[entry] = xout_done_q[entry] == 2'b11;
  end

  // PROCESSED DECISION
  logic             fe_active_q;
  logic             fe_started_q;
  logic [PTR_W-1:0] fe_qidx_q;
  logic [      1:0] bank_busy_q;
  logic             full_q;
  logic             open_event;
  logic             processed;
  logic             be_bank;

  // The bank is sampled in the cycle of its acquire, so the register file never copies into a
  // bank whose new event has not been counted yet.
  assign pre_bank   = active_bank_i;
  assign pre_cfg_id = evcfg_i[active_bank_i].cfg_id;

  assign open_event = pre_valid_q && !full_q;
  assign processed  = !fe_active_q && bank_busy_q != 2'b11;
  assign be_bank    = bank_busy_q[0];

  // The bank and the slot of the tag come from their owners through the top, so no input of the
  // sequencer reaches the tag, the allocation or the acquire.
  always_comb begin
    ev_open_o              = open_event;
    ev_seq_tag_o.qidx      = QIDX_W'(tail_q);
    ev_seq_tag_o.processed = processed;
    ev_seq_tag_o.be_bank   = processed && be_bank;
  end

  always_comb begin
    alloc_o.evnum     = pre_evnum_q;
    alloc_o.processed = processed;
  end

  assign bank_acquire_o = open_event;

  // LATE COMMIT
  // A processed event takes the late bit when it opens while the swap waits for the unlock. An
  // event opened in the cycle of the late pulse was pretriggered in the access cycle of the late
  // write, so it is compared with the pulse's number as well.
  logic pre_late_after;
  logic open_late;

  assign pre_late_after = tt_evnum_at_or_after(pre_evnum_q, commit_late_i.evnum);
  assign open_late = processed && (commit_at_i.overdue || (commit_late_i.valid && pre_late_after));

  // STROBE COMPARE
  // The event numbers are compared a cycle ahead of the match. The entry written in that cycle is
  // compared against the incoming pretrigger, so a strobe sees a pretrigger of its own cycle.
  tt_entry_mask_t l1_equal;
  tt_entry_mask_t l2_equal;

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (open_event && tail_q == PTR_W'(entry)) begin
        l1_equal[entry] = pre_evnum_q == l1_evnum_q;
        l2_equal[entry] = pre_evnum_q == l2_evnum_q;
      end else begin
        l1_equal[entry] = evnum_q[entry] == l1_evnum_q;
        l2_equal[entry] = evnum_q[entry] == l2_evnum_q;
      end
    end
  end

  // A strobe with accept and reject both high keeps its compare at zero and matches nothing.
  logic           l1_match_valid_q;
  logic           l1_match_accept_q;
  tt_entry_mask_t l1_equal_q;
  logic           l2_match_valid_q;
  logic           l2_match_accept_q;
  tt_entry_mask_t l2_equal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_match_valid_q <= 1'b0;
      l2_match_valid_q <= 1'b0;
    end else begin
      l1_match_valid_q <= l1_valid_q;
      l2_match_valid_q <= l2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l1_match_accept_q <= l1_accept_q;
    l1_equal_q        <= l1_valid_q && !l1_both_q ? l1_equal : '0;
    l2_match_accept_q <= l2_accept_q;
    l2_equal_q        <= l2_valid_q && !l2_both_q ? l2_equal : '0;
  end

  // STROBE MATCH
  // L1 and L2 strobes of one cycle both match against the states at the start of the cycle, so an
  // L2 in the cycle of its own L1 accept is stray. A strobe takes the waiting entries from the head
  // up to its oldest match, so the hit and the lost entries both come from one prefix of the
  // requests, and the lost ones need not wait for the hit.
  tt_entry_mask_t wait_l1;
  tt_entry_mask_t wait_l2;
  tt_entry_mask_t l1_request;
  tt_entry_mask_t l2_request;
  tt_entry_mask_t l1_taken;
  tt_entry_mask_t l2_taken;
  tt_entry_mask_t l1_hit;
  tt_entry_mask_t l2_hit;
  tt_entry_mask_t l1_lost;
  tt_entry_mask_t l2_lost;
  logic           l1_apply;
  logic           l2_apply;
  logic           l1_stray;
  logic           l2_stray;

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      wait_l1[entry] = valid_q[entry] && trig_q[entry] == TRIG_WAIT_L1;
      wait_l2[entry] = valid_q[entry] && trig_q[entry] == TRIG_WAIT_L2;
    end
  end

  assign l1_request = l1_equal_q & wait_l1;
  assign l2_request = l2_equal_q & wait_l2;
  assign l1_apply   = l1_request != '0;
  assign l2_apply   = l2_request != '0;
  assign l1_stray   = l1_match_valid_q && !l1_apply;
  assign l2_stray   = l2_match_valid_q && !l2_apply;
  assign l1_taken   = l1_apply ? wait_l1 & ~ahead(l1_request, from_head_q) : '0;
  assign l2_taken   = l2_apply ? wait_l2 & ~ahead(l2_request, from_head_q) : '0;
  assign l1_hit     = l1_taken & l1_request;
  assign l2_hit     = l2_taken & l2_request;
  assign l1_lost    = l1_taken & ~l1_request;
  assign l2_lost    = l2_taken & ~l2_request;

  // BUFFER FREES
  // Frees take no backpressure, so a free never waits behind a readout that the DAQ sink holds.
  tt_entry_mask_t              free_pick;
  logic           [SLOT_W-1:0] free_slot;

  assign free_pick = free_pending_q & ~ahead(free_pending_q, from_head_q);

  always_comb begin
    free_slot = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      free_slot |= free_pick[entry] ? slot_q[entry] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meb_free_valid_o <= 1'b0;
      meb_free_slot_o  <= '0;
    end else begin
      meb_free_valid_o <= free_pending_q != '0;
      meb_free_slot_o  <= free_slot;
    end
  end

  // BUFFER READOUTS
  tt_entry_mask_t                           readout_pick;
  logic                                     readout_push;
  logic           [$clog2(CMD_DEPTH+1)-1:0] readout_count;
  logic                                     readout_ready;
  tt_meb_cmd_t                              readout_cmd;

  assign readout_pick = readout_pending_q & ~ahead(readout_pending_q, from_head_q);
  assign readout_push = readout_pending_q != '0;

  // The pick selects its command by an AND-OR over the entries, without encoding an index.
  tt_meb_cmd_t entry_cmd[DEPTH];

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_cmd
    always_comb begin
      entry_cmd[entry]            = '0;
      entry_cmd[entry].op         = MEB_READOUT;
      entry_cmd[entry].slot_valid = slot_valid_q[entry];
      entry_cmd[entry].slot       = slot_q[entry];
      entry_cmd[entry].evnum      = evnum_q[entry];
      entry_cmd[entry].cfg_id     = cfg_id_q[entry];
      entry_cmd[entry].processed  = processed_q[entry];
    end
  end

  always_comb begin
    readout_cmd = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      readout_cmd |= readout_pick[entry] ? entry_cmd[entry] : '0;
    end
  end

  tt_fifo #(
      .T    (tt_meb_cmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(readout_push),
      .push_ready_o(readout_ready),
      .push_data_i (readout_cmd),
      .pop_valid_o (meb_readout_valid_o),
      .pop_ready_i (meb_readout_ready_i),
      .pop_data_o  (meb_readout_o),
      .count_o     (readout_count)
  );

  // DECISION REQUESTS
  // A take hands the request to the decision, which may hold it before its accept. The take only
  // moves the request pointer, and the entry and its bank wait for dec_done.
  logic [PTR_W-1:0] dec_ptr_q;
  logic             dec_take;

  assign dec_req_valid_o = input_closed[dec_ptr_q] && outputs_done[dec_ptr_q]
      && !requested_q[dec_ptr_q];
  assign dec_take        = dec_req_valid_o && dec_req_ready_i;

  always_comb begin
    dec_req_o            = '0;
    dec_req_o.qidx       = QIDX_W'(dec_ptr_q);
    dec_req_o.evnum      = evnum_q[dec_ptr_q];
    dec_req_o.cfg_id     = cfg_id_q[dec_ptr_q];
    dec_req_o.cfg_bank   = cfg_bank_q[dec_ptr_q];
    dec_req_o.processed  = processed_q[dec_ptr_q];
    dec_req_o.be_bank    = be_bank_q[dec_ptr_q];
    dec_req_o.slot_valid = slot_valid_q[dec_ptr_q];
    dec_req_o.slot       = slot_q[dec_ptr_q];
    dec_req_o.link_error = link_error_q[dec_ptr_q];
    dec_req_o.timeout    = timeout_q[dec_ptr_q];
    dec_req_o.last_time  = last_time_q[dec_ptr_q];
    dec_req_o.summary    = summary_q[dec_ptr_q];
    dec_req_o.xstatus    = xstatus_q[dec_ptr_q];
  end

  // CONFIGURATION RELEASE
  // A bank is given back in event order once the contribution word has left, every link, enabled
  // or not, has closed the event and both collectors have reported it. A disabled link still reads
  // its enable bit and timers from the bank until it closes, and a collector reads the event's
  // settings until its links have closed.
  logic [PTR_W-1:0] release_ptr_q;
  logic             release_now;

  assign release_now = all_closed[release_ptr_q] && outputs_done[release_ptr_q]
      && dec_done_q[release_ptr_q] && !released_q[release_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_release_o      <= 1'b0;
      bank_release_bank_o <= 1'b0;
    end else begin
      bank_release_o      <= release_now;
      bank_release_bank_o <= cfg_bank_q[release_ptr_q];
    end
  end

  // RETIRE
  // Entries leave in queue order, which keeps the tag of every entry its age position.
  logic retire;

  assign retire = valid_q[head_q] && released_q[head_q] && !free_pending_q[head_q]
      && !readout_pending_q[head_q]
      && (trig_q[head_q] == TRIG_ACCEPTED || trig_q[head_q] == TRIG_REJECTED);

  // QUEUE UPDATE
  // The head mask moves with the head, so the strobe match and the command pick start from a flop
  // instead of decoding the head pointer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      from_head_q   <= '1;
      tail_q        <= '0;
      count_q       <= '0;
      dec_ptr_q     <= '0;
      release_ptr_q <= '0;
      xout_ptr_q    <= '{default: '0};
    end else begin
      if (open_event) begin
        tail_q <= next_ptr(tail_q);
      end
      if (retire) begin
        head_q      <= next_ptr(head_q);
        from_head_q <= head_q == LAST ? '1 : from_head_q << 1;
      end
      if (open_event && !retire) begin
        count_q <= count_q + 1'b1;
      end else if (retire && !open_event) begin
        count_q <= count_q - 1'b1;
      end
      if (dec_take) begin
        dec_ptr_q <= next_ptr(dec_ptr_q);
      end
      if (release_now) begin
        release_ptr_q <= next_ptr(release_ptr_q);
      end
      for (int unsigned side = 0; side < 2; side++) begin
        if (xout_done_i[side]) begin
          xout_ptr_q[side] <= next_ptr(xout_ptr_q[side]);
        end
      end
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_update
    localparam logic [QIDX_W-1:0] QIDX = QIDX_W'(entry);
    localparam logic [PTR_W-1:0] INDEX = PTR_W'(entry);
    logic opened;
    logic retired;
    logic l1_accepted;
    logic l2_accepted;
    logic rejected;
    logic [LINKS-1:0] closing;
    logic [SUMMARY_W-1:0] summary_set;
    logic error_set;
    logic timeout_set;
    logic time_set;
    tt_time_t time_value;
    logic late_after;
    logic late_set;
    logic [1:0] xin_closing;
    logic [1:0] xout_closing;
    tt_time_t xin_difference;
    logic xin_time_set;

    assign opened = open_event && tail_q == INDEX;
    assign retired = retire && head_q == INDEX;
    assign l1_accepted = l1_request[entry] && l1_match_accept_q;
    assign l2_accepted = l2_request[entry] && l2_match_accept_q;
    assign rejected = (l1_taken[entry] && !l1_accepted) || (l2_taken[entry] && !l2_accepted);

    assign late_after = tt_evnum_at_or_after(evnum_q[entry], commit_late_i.evnum);
    assign late_set = commit_late_i.valid && processed_q[entry] && late_after;

    for (genvar side = 0; side < 2; side++) begin : g_side
      assign xin_closing[side] = xin_close_valid_i[side] && xin_close_i[side].qidx == QIDX;
      assign xout_closing[side] = xout_done_i[side] && xout_ptr_q[side] == INDEX;
    end

    // A receiver close counts for the late flag only when it is later than the inputs so far. Link
    // closes replace the time without a compare, because they reach the sequencer in input order
    // five cycles after their input and are never older than a receiver close of the same or an
    // earlier cycle.
    assign xin_difference = xin_stamp_q - last_time_q[entry];
    assign xin_time_set = (xin_closing & xin_wait_q[entry]) != '0 && !xin_difference[TIME_W-1];

    // Closes of this entry, folded over the links
    always_comb begin
      summary_set = '0;
      error_set   = 1'b0;
      timeout_set = 1'b0;
      time_set    = 1'b0;
      time_value  = last_time_q[entry];
      for (int unsigned link = 0; link < LINKS; link++) begin
        closing[link] = close_valid_i[link] && close_i[link].qidx == QIDX;
        if (closing[link] && enabled_q[entry][link]) begin
          summary_set[3*link+2] = close_i[link].err.timeout;
          summary_set[3*link+1] = close_i[link].err.framing || close_i[link].err.capacity;
          summary_set[3*link] = close_i[link].err.parity;
          error_set = error_set || close_i[link].err.framing || close_i[link].err.capacity
              || close_i[link].err.parity;
          timeout_set = timeout_set || close_i[link].err.timeout;
          time_set = 1'b1;
          time_value = close_i[link].last_time;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]           <= 1'b0;
        trig_q[entry]            <= TRIG_WAIT_L1;
        closed_q[entry]          <= '0;
        requested_q[entry]       <= 1'b0;
        dec_done_q[entry]        <= 1'b0;
        released_q[entry]        <= 1'b0;
        free_pending_q[entry]    <= 1'b0;
        readout_pending_q[entry] <= 1'b0;
        late_q[entry]            <= 1'b0;
        xin_closed_q[entry]      <= '0;
        xout_done_q[entry]       <= '0;
      end else if (opened) begin
        valid_q[entry]           <= 1'b1;
        trig_q[entry]            <= TRIG_WAIT_L1;
        closed_q[entry]          <= '0;
        requested_q[entry]       <= 1'b0;
        dec_done_q[entry]        <= 1'b0;
        released_q[entry]        <= 1'b0;
        free_pending_q[entry]    <= 1'b0;
        readout_pending_q[entry] <= 1'b0;
        late_q[entry]            <= open_late;
        xin_closed_q[entry]      <= '0;
        xout_done_q[entry]       <= '0;
      end else if (retired) begin
        valid_q[entry] <= 1'b0;
      end else begin
        closed_q[entry]     <= closed_q[entry] | closing;
        xin_closed_q[entry] <= xin_closed_q[entry] | xin_closing;
        xout_done_q[entry]  <= xout_done_q[entry] | xout_closing;
        if (late_set) begin
          late_q[entry] <= 1'b1;
        end
        if (dec_take && dec_ptr_q == INDEX) begin
          requested_q[entry] <= 1'b1;
        end
        if (dec_done_i && dec_done_qidx_i == QIDX) begin
          dec_done_q[entry] <= 1'b1;
        end
        if (release_now && release_ptr_q == INDEX) begin
          released_q[entry] <= 1'b1;
        end
        if (l1_taken[entry]) begin
          trig_q[entry] <= l1_accepted ? TRIG_WAIT_L2 : TRIG_REJECTED;
        end else if (l2_taken[entry]) begin
          trig_q[entry] <= l2_accepted ? TRIG_ACCEPTED : TRIG_REJECTED;
        end
        if (rejected && slot_valid_q[entry]) begin
          free_pending_q[entry] <= 1'b1;
        end else if (free_pick[entry]) begin
          free_pending_q[entry] <= 1'b0;
        end
        if (l2_taken[entry] && l2_accepted) begin
          readout_pending_q[entry] <= 1'b1;
        end else if (readout_ready && readout_pick[entry]) begin
          readout_pending_q[entry] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (opened) begin
        evnum_q[entry]      <= pre_evnum_q;
        cfg_id_q[entry]     <= pre_cfg_id;
        processed_q[entry]  <= processed;
        be_bank_q[entry]    <= processed && be_bank;
        cfg_bank_q[entry]   <= pre_bank;
        enabled_q[entry]    <= evcfg_i[pre_bank].link_enable[LINKS-1:0];
        slot_valid_q[entry] <= slot_avail_i;
        slot_q[entry]       <= slot_next_i;
        link_error_q[entry] <= 1'b0;
        timeout_q[entry]    <= 1'b0;
        last_time_q[entry]  <= now_o - 1'b1;
        summary_q[entry]    <= '0;
        xin_wait_q[entry]   <= processed ? xcfg_i[pre_bank].enable[1:0] : '0;
        xout_used_q[entry]  <= processed ? xcfg_i[pre_bank].enable[3:2] : '0;
        xstatus_q[entry]    <= '0;
      end else begin
        link_error_q[entry] <= link_error_q[entry] || error_set;
        timeout_q[entry]    <= timeout_q[entry] || timeout_set;
        summary_q[entry]    <= summary_q[entry] | summary_set;
        if (time_set) begin
          last_time_q[entry] <= time_value;
        end else if (xin_time_set) begin
          last_time_q[entry] <= xin_stamp_q;
        end
        // Status of a disabled side stays zero
        for (int unsigned side = 0; side < 2; side++) begin
          if (xin_closing[side] && xin_wait_q[entry][side]) begin
            xstatus_q[entry][side].in <= xin_close_i[side].status;
          end
          if (xout_closing[side] && xout_used_q[entry][side]) begin
            xstatus_q[entry][side].out <= xout_status_i[side];
          end
        end
      end
    end
  end

  // WALK ENDS
  // Every finder ends its walk once per start, and the front end is free in the cycle of the last
  // walk end.
  logic [CHANNELS-1:0] walk_pending_q;
  logic                fe_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q <= '0;
    end else if (fe_start_o) begin
      walk_pending_q <= '1;
    end else begin
      walk_pending_q <= walk_pending_q & ~walk_done_i;
    end
  end

  assign fe_done = walk_pending_q != '0 && (walk_pending_q & ~walk_done_i) == '0;

  // FRONT END AND BACK-END BANKS
  // The front end starts once the input has closed and the import queues have drained into the
  // sorters. The close is kept in a flag, because the entry can retire while the imports drain.
  logic fe_closed_q;
  logic fe_ready;

  assign fe_ready = fe_active_q && (fe_closed_q || input_closed[fe_qidx_q]) && import_idle_i == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_active_q   <= 1'b0;
      fe_started_q  <= 1'b0;
      fe_closed_q   <= 1'b0;
      fe_qidx_q     <= '0;
      fe_be_bank_o  <= 1'b0;
      fe_cfg_bank_o <= 1'b0;
      fe_start_o    <= 1'b0;
      bank_busy_q   <= '0;
      be_cfg_bank_o <= '0;
    end else begin
      fe_start_o <= fe_ready && !fe_started_q;
      if (open_event && processed) begin
        fe_closed_q <= 1'b0;
      end else if (input_closed[fe_qidx_q]) begin
        fe_closed_q <= 1'b1;
      end
      if (open_event && processed) begin
        fe_active_q            <= 1'b1;
        fe_started_q           <= 1'b0;
        fe_qidx_q              <= tail_q;
        fe_be_bank_o           <= be_bank;
        fe_cfg_bank_o          <= pre_bank;
        be_cfg_bank_o[be_bank] <= pre_bank;
      end else if (fe_done) begin
        fe_active_q <= 1'b0;
      end else if (fe_ready) begin
        fe_started_q <= 1'b1;
      end
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (open_event && processed && be_bank == bank[0]) begin
          bank_busy_q[bank] <= 1'b1;
        end else if (be_release_i && be_release_bank_i == bank[0]) begin
          bank_busy_q[bank] <= 1'b0;
        end
      end
    end
  end

  // BUSY
  // A pretrigger that the queue takes raises busy_o in the next cycle, the cycle of its open. A
  // processed event takes the front end, and an event that is not processed finds the front end or
  // both banks taken, so every term it changes is covered. The slot count takes off the allocation
  // of this cycle, not the frees, which can hold busy_o one cycle longer than the slots need.
  logic [QIDX_W:0] count_next;
  logic            fe_active_next;
  logic [     1:0] bank_busy_next;
  logic [SLOT_W:0] slots_free_next;
  logic            processed_next;
  logic            busy_next;
  logic            full_next;

  always_comb begin
    count_next = count_q;
    if (open_event && !retire) begin
      count_next = count_q + 1'b1;
    end else if (retire && !open_event) begin
      count_next = count_q - 1'b1;
    end
    fe_active_next = (open_event && processed) || (fe_active_q && !fe_done);
    bank_busy_next = bank_busy_q;
    if (be_release_i) begin
      bank_busy_next[be_release_bank_i] = 1'b0;
    end
    if (open_event && processed) begin
      bank_busy_next[be_bank] = 1'b1;
    end
    slots_free_next = slots_free_i;
    if (open_event && slot_avail_i && slots_free_i != '0) begin
      slots_free_next = slots_free_i - 1'b1;
    end
  end

  assign processed_next = !fe_active_next && bank_busy_next != 2'b11;
  assign busy_next = !processed_next || slots_free_next < (SLOT_W + 1)'(ctrl_i.slot_thresh)
      || FULL - count_next < (QIDX_W + 1)'(ctrl_i.queue_thresh);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b1;
    end else begin
      busy_o <= busy_next || (pretrigger_i && !full_next);
    end
  end

  assign queue_free_o   = FULL - count_q;
  assign late_entries_o = late_q;

  // QUEUE FULL
  // Registered, so that the open is an AND of two flops. A retire always leaves room, because an
  // open cannot come with it while the queue is full.
  assign full_next = !retire && (full_q || (open_event && count_q == FULL - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= full_next;
    end
  end

  // RECEIVER OPEN
  // Each exchange receiver takes the open, the processed decision, the entry and the event number
  // from flops of its own, set from the next state of the originals. Without the keep attribute
  // synthesis joins the equal copies into one flop that drives both receivers again.
  logic [PTR_W-1:0]   tail_next;

  assign tail_next = open_event ? next_ptr(tail_q) : tail_q;

  (* keep *) logic               xin_open_q      [2];
  (* keep *) logic               xin_processed_q [2];
  (* keep *) logic               xin_be_bank_q   [2];
  (* keep *) logic [  PTR_W-1:0] xin_qidx_q      [2];
  (* keep *) logic [EVNUM_W-1:0] xin_evnum_q     [2];

  for (genvar side = 0; side < 2; side++) begin : g_xin_open
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xin_open_q[side]      <= 1'b0;
        xin_processed_q[side] <= 1'b1;
        xin_be_bank_q[side]   <= 1'b0;
        xin_qidx_q[side]      <= '0;
      end else begin
        xin_open_q[side]      <= pretrigger_i && !full_next;
        xin_processed_q[side] <= processed_next;
        xin_be_bank_q[side]   <= processed_next && bank_busy_next[0];
        xin_qidx_q[side]      <= tail_next;
      end
    end

    always_ff @(posedge clk_i) begin
      xin_evnum_q[side] <= pretrigger_evnum_i;
    end

    always_comb begin
      xin_seq_tag_o[side].qidx      = QIDX_W'(xin_qidx_q[side]);
      xin_seq_tag_o[side].processed = xin_processed_q[side];
      xin_seq_tag_o[side].be_bank   = xin_be_bank_q[side];
    end

    assign xin_open_o[side]  = xin_open_q[side];
    assign xin_evnum_o[side] = xin_evnum_q[side];
  end

  // COUNTERS
  // Lost events are counted one cycle after the match to keep the population count off the match
  // path.
  tt_entry_mask_t l1_lost_q;
  tt_entry_mask_t l2_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_lost_q     <= '0;
      l2_lost_q     <= '0;
      event_count_o <= '0;
    end else begin
      l1_lost_q                   <= l1_lost;
      l2_lost_q                   <= l2_lost;
      event_count_o               <= '0;
      event_count_o.pretrigger    <= pre_valid_q;
      event_count_o.queue_full    <= pre_valid_q && full_q;
      event_count_o.not_processed <= open_event && !processed;
      event_count_o.overflow      <= open_event && !slot_avail_i;
      event_count_o.lost_l1       <= (QIDX_W + 1)'($countones(l1_lost_q));
      event_count_o.lost_l2       <= (QIDX_W + 1)'($countones(l2_lost_q));
      event_count_o.stray_l1      <= l1_stray;
      event_count_o.stray_l2      <= l2_stray;
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (from_head_q == ~((DEPTH'(1) << head_q) - 1'b1))
  else $error("head mask out of step with the head");

  assert property (count_q <= FULL)
  else $error("event queue count above depth");

  assert property (full_q == (count_q == FULL))
  else $error("queue full flag out of step with the count");

  assert property ($countones(valid_q) == int'(count_q))
  else $error("event queue count disagrees with the valid entries");

  assert property (ev_open_o |-> busy_o)
  else $error("event opened while busy was low");

  assert property (dec_req_valid_o && !dec_req_ready_i |=> dec_req_valid_o && $stable(dec_req_o))
  else $error("decision request changed while waiting");

  assert property (dec_done_i |-> valid_q[PTR_W'(dec_done_qidx_i)]
      && requested_q[PTR_W'(dec_done_qidx_i)] && !dec_done_q[PTR_W'(dec_done_qidx_i)])
  else $error("decision done for an entry without an open request");

  assert property (fe_done |-> fe_active_q && fe_started_q)
  else $error("front end done without a started event");

  assert property ((walk_done_i & ~walk_pending_q) == '0)
  else $error("walk end of a finder without a pending walk");

  assert property (fe_start_o |-> fe_active_q)
  else $error("front-end start without an active event");

  assert property (be_release_i |-> bank_busy_q[be_release_bank_i])
  else $error("release of a free back-end bank");

  assert property ((l1_hit & l2_hit) == '0)
  else $error("one entry matched at both levels");

  assert property ($onehot0(l1_hit) && $onehot0(l2_hit))
  else $error("strobe applied to more than one entry");

  assert property ($onehot0(free_pick) && $onehot0(readout_pick))
  else $error("buffer free or readout picked from more than one entry");

  assert property (free_pending_q != '0 |=> meb_free_valid_o)
  else $error("pending free not sent in the next cycle");

  assert property (meb_readout_valid_o == (readout_count != '0))
  else $error("command FIFO valid disagrees with its count");

  assert property (((free_pending_q | readout_pending_q) & ~valid_q) == '0)
  else $error("buffer command pending on a free entry");

  assert property ((free_pending_q & (readout_pending_q | ~slot_valid_q)) == '0)
  else $error("free pending on an entry without a slot or with a readout");

  assert property (fe_start_o |=> !fe_start_o)
  else $error("front-end start longer than one cycle");

  assert property ((late_q & ~processed_q & valid_q) == '0)
  else $error("late commit flag on an event that was not processed");

  assert property (retire |-> outputs_done[head_q])
  else $error("entry retired before both collectors reported it");

  for (genvar side = 0; side < 2; side++) begin : g_xchg_check
    assert property (xin_open_q[side] == open_event && xin_qidx_q[side] == tail_q
        && xin_processed_q[side] == processed && xin_be_bank_q[side] == (processed && be_bank))
    else $error("open copy of receiver %0d out of step with the open", side);

    assert property (xin_open_q[side] |-> xin_evnum_q[side] == pre_evnum_q)
    else $error("event number copy of receiver %0d differs at an open", side);

    assert property (xin_close_valid_i[side] |-> valid_q[PTR_W'(xin_close_i[side].qidx)]
        && xin_wait_q[PTR_W'(xin_close_i[side].qidx)][side]
        && !xin_closed_q[PTR_W'(xin_close_i[side].qidx)][side])
    else $error("exchange input %0d closed an entry that does not await it", side);

    assert property (xout_done_i[side] |-> valid_q[xout_ptr_q[side]]
        && !xout_done_q[xout_ptr_q[side]][side])
    else $error("exchange output %0d reported with no opened event outstanding", side);
  end

  // The bank of an event is acquired at its open and never written while the event holds it
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_enable_check
    assert property (valid_q[entry] && !released_q[entry]
        |-> enabled_q[entry] == evcfg_i[cfg_bank_q[entry]].link_enable[LINKS-1:0])
    else $error("link enables of entry %0d differ from its bank", entry);
  end

  for (genvar link = 0; link < LINKS; link++) begin : g_close_check
    assert property (close_valid_i[link] |-> valid_q[PTR_W'(close_i[link].qidx)]
        && !closed_q[PTR_W'(close_i[link].qidx)][link])
    else $error("link %0d closed an entry that is not open on it", link);
  end

endmodule
