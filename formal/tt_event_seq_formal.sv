// Formal harness of the event order, strobe matching, close rule and retirement of tt_event_seq.
module tt_event_seq_formal
  import tt_pkg::*;
#(
    parameter int unsigned EVENTS = 2,
    parameter int unsigned LAYERS = 1,
    parameter bit PROGRESS = 1'b0,  // a prompt decision unit and buffer, for the retire bound
    localparam tt_build_t BUILD = '{
        layers: LAYERS,
        channels: 3,
        segs_per_link: 16,
        events: EVENTS,
        min_layers: 1
    },
    localparam int unsigned LINKS = tt_links(BUILD),
    localparam int unsigned CHANNELS = BUILD.channels,
    localparam int unsigned DEPTH = tt_queue_depth(BUILD)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pretrigger_i,
    input logic      [EVNUM_W-1:0] pretrigger_evnum_i,
    input logic                    l1a_i,
    input logic                    l1r_i,
    input logic      [EVNUM_W-1:0] l1_evnum_i,
    input logic                    l2a_i,
    input logic                    l2r_i,
    input logic      [EVNUM_W-1:0] l2_evnum_i,
    input tt_ctrl_t                ctrl_i,
    input logic                    active_bank_i,
    input tt_evcfg_t [        1:0] evcfg_i,
    input logic                    slot_avail_i,
    input logic      [ SLOT_W-1:0] slot_next_i,
    input logic      [   SLOT_W:0] slots_free_i,
    input logic      [  LINKS-1:0] close_valid_i,
    input tt_close_t [  LINKS-1:0] close_i,
    input logic      [        1:0][3:0] xchg_enable_i,  // [bank] exchange enables
    input logic      [        1:0] xin_close_valid_i,
    input tt_xin_close_t [    1:0] xin_close_i,
    input logic      [        1:0] xout_done_i,
    input tt_xout_status_t [  1:0] xout_status_i,
    input logic      [ LAYERS-1:0] import_idle_i,
    input logic      [CHANNELS-1:0] walk_done_i,
    input logic                    be_release_i,
    input logic                    be_release_bank_i,
    input logic                    dec_req_ready_i,
    input logic                    dec_done_i,
    input logic      [ QIDX_W-1:0] dec_done_qidx_i,
    input logic                    meb_readout_ready_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned TAG_W = 2;  // event numbers are drawn from four values
  localparam int unsigned RETIRE_BOUND = 6;

  // Same encoding as the sequencer's own states, so the two compare as bits
  typedef enum logic [1:0] {
    WAIT_L1,
    WAIT_L2,
    ACCEPTED,
    REJECTED
  } trigger_e;

  logic                        busy;
  tt_time_t                    now;
  logic                        bank_acquire;
  logic                        bank_release;
  logic                        bank_release_bank;
  tt_meb_alloc_t               alloc;
  logic            [ QIDX_W:0] queue_free;
  logic                        ev_open;
  tt_seq_tag_t                 ev_tag;
  logic            [      1:0] xin_open;
  tt_seq_tag_t     [      1:0] xin_tag;
  logic            [      1:0][EVNUM_W-1:0] xin_evnum;
  logic                        fe_start;
  logic                        fe_be_bank;
  logic                        fe_cfg_bank;
  logic            [      1:0] be_cfg_bank;
  logic                        dec_req_valid;
  tt_dec_req_t                 dec_req;
  logic                        meb_free_valid;
  logic            [SLOT_W-1:0] meb_free_slot;
  logic                        meb_readout_valid;
  tt_meb_cmd_t                 meb_readout;
  tt_event_count_t             event_count;
  logic            [DEPTH-1:0] late_entries;
  logic                        unused_outputs;
  tt_xchg_cfg_t    [      1:0] xcfg;

  always_comb begin
    xcfg = '0;
    for (int bank = 0; bank < 2; bank++) begin
      xcfg[bank].enable = xchg_enable_i[bank];
    end
  end

  tt_event_seq #(
      .BUILD(BUILD)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .pretrigger_i       (pretrigger_i),
      .pretrigger_evnum_i (pretrigger_evnum_i),
      .l1a_i              (l1a_i),
      .l1r_i              (l1r_i),
      .l1_evnum_i         (l1_evnum_i),
      .l2a_i              (l2a_i),
      .l2r_i              (l2r_i),
      .l2_evnum_i         (l2_evnum_i),
      .busy_o             (busy),
      .now_o              (now),
      .ctrl_i             (ctrl_i),
      .active_bank_i      (active_bank_i),
      .evcfg_i            (evcfg_i),
      .bank_acquire_o     (bank_acquire),
      .bank_release_o     (bank_release),
      .bank_release_bank_o(bank_release_bank),
      .commit_at_i        ('0),
      .commit_late_i      ('0),
      .slot_avail_i       (slot_avail_i),
      .slot_next_i        (slot_next_i),
      .slots_free_i       (slots_free_i),
      .alloc_o            (alloc),
      .queue_free_o       (queue_free),
      .ev_open_o          (ev_open),
      .ev_seq_tag_o       (ev_tag),
      .xin_open_o         (xin_open),
      .xin_seq_tag_o      (xin_tag),
      .xin_evnum_o        (xin_evnum),
      .close_valid_i      (close_valid_i),
      .close_i            (close_i),
      .xcfg_i             (xcfg),
      .xin_close_valid_i  (xin_close_valid_i),
      .xin_close_i        (xin_close_i),
      .xout_done_i        (xout_done_i),
      .xout_status_i      (xout_status_i),
      .import_idle_i      (import_idle_i),
      .fe_start_o         (fe_start),
      .fe_be_bank_o       (fe_be_bank),
      .fe_cfg_bank_o      (fe_cfg_bank),
      .walk_done_i        (walk_done_i),
      .be_cfg_bank_o      (be_cfg_bank),
      .be_release_i       (be_release_i),
      .be_release_bank_i  (be_release_bank_i),
      .dec_req_valid_o    (dec_req_valid),
      .dec_req_o          (dec_req),
      .dec_req_ready_i    (dec_req_ready_i),
      .dec_done_i         (dec_done_i),
      .dec_done_qidx_i    (dec_done_qidx_i),
      .late_entries_o     (late_entries),
      .meb_free_valid_o   (meb_free_valid),
      .meb_free_slot_o    (meb_free_slot),
      .meb_readout_valid_o(meb_readout_valid),
      .meb_readout_o      (meb_readout),
      .meb_readout_ready_i(meb_readout_ready_i),
      .event_count_o      (event_count)
  );

  // STROBE DELAY
  // The sequencer registers the strobes and compares event numbers one cycle ahead of the match,
  // so the model applies a strobe two cycles after the port and a pretrigger one cycle after it.
  // A strobe then sees the pretrigger of its own cycle and no later one.
  logic             pre_q;
  logic [TAG_W-1:0] pre_evnum_q;
  logic [      1:0] l1_q;
  logic [      1:0] l1_accept_q;
  logic [      1:0] l1_both_q;
  logic [TAG_W-1:0] l1_evnum_q  [2];
  logic [      1:0] l2_q;
  logic [      1:0] l2_accept_q;
  logic [      1:0] l2_both_q;
  logic [TAG_W-1:0] l2_evnum_q  [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q <= 1'b0;
      l1_q  <= '0;
      l2_q  <= '0;
    end else begin
      pre_q <= pretrigger_i;
      l1_q  <= {l1_q[0], l1a_i || l1r_i};
      l2_q  <= {l2_q[0], l2a_i || l2r_i};
    end
  end

  always_ff @(posedge clk_i) begin
    pre_evnum_q   <= pretrigger_evnum_i[TAG_W-1:0];
    l1_accept_q   <= {l1_accept_q[0], l1a_i};
    l1_both_q     <= {l1_both_q[0], l1a_i && l1r_i};
    l1_evnum_q[1] <= l1_evnum_q[0];
    l1_evnum_q[0] <= l1_evnum_i[TAG_W-1:0];
    l2_accept_q   <= {l2_accept_q[0], l2a_i};
    l2_both_q     <= {l2_both_q[0], l2a_i && l2r_i};
    l2_evnum_q[1] <= l2_evnum_q[0];
    l2_evnum_q[0] <= l2_evnum_i[TAG_W-1:0];
  end

  // EVENT MODEL
  // One model entry per queue position. The age is the number of events opened after the entry,
  // so the oldest entry has the largest age and entries need no ring arithmetic.
  logic        [DEPTH-1:0]            valid_q;
  logic        [DEPTH-1:0][PTR_W-1:0] age_q;
  logic        [DEPTH-1:0][TAG_W-1:0] evnum_q;
  trigger_e    [DEPTH-1:0]            trigger_q;
  logic        [DEPTH-1:0][LINKS-1:0] closed_q;
  logic        [DEPTH-1:0]            bank_q;
  logic        [DEPTH-1:0]            slot_valid_q;
  logic        [DEPTH-1:0]            requested_q;
  logic        [DEPTH-1:0]            decided_q;
  logic        [DEPTH-1:0]            commanded_q;
  logic        [DEPTH-1:0][      1:0] xin_wait_q;   // [side] processed with the input enabled
  logic        [DEPTH-1:0][      1:0] xout_used_q;  // [side] processed with the output enabled
  logic        [DEPTH-1:0][      1:0] xin_closed_q;
  logic        [DEPTH-1:0][      1:0] xout_done_q;
  logic        [  PTR_W:0]            count;

  logic                               open;
  logic        [PTR_W-1:0]            tail;
  logic        [PTR_W-1:0]            head;
  logic                               retire;
  logic                               dec_take;
  logic        [PTR_W-1:0]            dec_index;
  logic                               cmd_push;
  logic        [PTR_W-1:0]            cmd_index;
  logic                               cmd_single;
  tt_meb_cmd_t                        cmd;
  logic                               free_take;
  logic        [PTR_W-1:0]            free_index;
  logic                               free_single;
  logic                               free_taken_q;

  always_comb begin
    count = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      count += (PTR_W + 1)'(valid_q[entry]);
    end
  end

  assign open = pre_q && int'(count) < DEPTH;
  assign tail = u_seq.tail_q;
  assign head = u_seq.head_q;
  assign retire = u_seq.retire;
  assign dec_take = dec_req_valid && dec_req_ready_i;
  assign dec_index = dec_req.qidx[PTR_W-1:0];
  assign cmd_push = u_seq.readout_push && u_seq.readout_ready;
  assign cmd = u_seq.readout_cmd;
  assign free_take = u_seq.free_pick != '0;

  // Picked entries of the sequencer, the readout and the free
  always_comb begin
    cmd_index  = '0;
    free_index = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (u_seq.readout_pick[entry]) cmd_index = PTR_W'(entry);
      if (u_seq.free_pick[entry]) free_index = PTR_W'(entry);
    end
  end

  assign cmd_single = u_seq.readout_pick != '0
      && (u_seq.readout_pick & (u_seq.readout_pick - 1'b1)) == '0;
  assign free_single = (u_seq.free_pick & (u_seq.free_pick - 1'b1)) == '0;

  // A free leaves on the port in the cycle after its pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_taken_q <= 1'b0;
    end else begin
      free_taken_q <= free_take;
    end
  end

  // Oldest entry that a collector has not reported yet, per side
  logic [1:0]            xout_any;
  logic [1:0][PTR_W-1:0] xout_oldest;

  always_comb begin
    xout_any    = '0;
    xout_oldest = '0;
    for (int side = 0; side < 2; side++) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (valid_q[entry] && !xout_done_q[entry][side]
            && (!xout_any[side] || age_q[entry] > age_q[xout_oldest[side]])) begin
          xout_any[side]    = 1'b1;
          xout_oldest[side] = PTR_W'(entry);
        end
      end
    end
  end

  assign unused_outputs = ^{late_entries, busy, now, bank_acquire, bank_release, bank_release_bank,
      alloc, queue_free, ev_tag, xin_tag, fe_start, fe_be_bank, fe_cfg_bank, be_cfg_bank, dec_req,
      meb_free_slot, meb_readout_valid, meb_readout, event_count, cmd};

  function automatic logic [LINKS-1:0] enabled_links(logic bank);
    return evcfg_i[bank].link_enable[LINKS-1:0];
  endfunction

  // Close rule: every enabled link and every awaited exchange input has closed the event
  function automatic logic closed_input(int unsigned entry);
    return valid_q[entry] && (closed_q[entry] | ~enabled_links(bank_q[entry])) == '1
        && (xin_closed_q[entry] | ~xin_wait_q[entry]) == 2'b11;
  endfunction

  // Strobe rules of the specification, both levels against the states at the start of the cycle
  logic [DEPTH-1:0] l1_match;
  logic [DEPTH-1:0] l2_match;
  logic [DEPTH-1:0] l1_hit;
  logic [DEPTH-1:0] l2_hit;
  logic [DEPTH-1:0] l1_lost;
  logic [DEPTH-1:0] l2_lost;

  always_comb begin
    l1_hit  = '0;
    l2_hit  = '0;
    l1_lost = '0;
    l2_lost = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      l1_match[entry] = l1_q[1] && !l1_both_q[1] && valid_q[entry] && trigger_q[entry] == WAIT_L1
          && evnum_q[entry] == l1_evnum_q[1];
      l2_match[entry] = l2_q[1] && !l2_both_q[1] && valid_q[entry] && trigger_q[entry] == WAIT_L2
          && evnum_q[entry] == l2_evnum_q[1];
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      l1_hit[entry] = l1_match[entry];
      l2_hit[entry] = l2_match[entry];
      for (int other = 0; other < DEPTH; other++) begin
        if (l1_match[other] && age_q[other] > age_q[entry]) l1_hit[entry] = 1'b0;
        if (l2_match[other] && age_q[other] > age_q[entry]) l2_hit[entry] = 1'b0;
      end
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int other = 0; other < DEPTH; other++) begin
        if (l1_hit[other] && valid_q[entry] && trigger_q[entry] == WAIT_L1
            && age_q[entry] > age_q[other]) begin
          l1_lost[entry] = 1'b1;
        end
        if (l2_hit[other] && valid_q[entry] && trigger_q[entry] == WAIT_L2
            && age_q[entry] > age_q[other]) begin
          l2_lost[entry] = 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_model
    logic opening;
    logic retiring;

    assign opening  = open && tail == PTR_W'(entry);
    assign retiring = retire && head == PTR_W'(entry);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]      <= 1'b0;
        age_q[entry]        <= '0;
        trigger_q[entry]    <= WAIT_L1;
        closed_q[entry]     <= '0;
        requested_q[entry]  <= 1'b0;
        decided_q[entry]    <= 1'b0;
        commanded_q[entry]  <= 1'b0;
        evnum_q[entry]      <= '0;
        bank_q[entry]       <= 1'b0;
        slot_valid_q[entry] <= 1'b0;
        xin_wait_q[entry]   <= '0;
        xout_used_q[entry]  <= '0;
        xin_closed_q[entry] <= '0;
        xout_done_q[entry]  <= '0;
      end else if (opening) begin
        valid_q[entry]      <= 1'b1;
        age_q[entry]        <= '0;
        trigger_q[entry]    <= WAIT_L1;
        closed_q[entry]     <= '0;
        requested_q[entry]  <= 1'b0;
        decided_q[entry]    <= 1'b0;
        commanded_q[entry]  <= 1'b0;
        evnum_q[entry]      <= pre_evnum_q;
        bank_q[entry]       <= active_bank_i;
        slot_valid_q[entry] <= slot_avail_i;
        xin_wait_q[entry]   <= ev_tag.processed ? xchg_enable_i[active_bank_i][1:0] : 2'b00;
        xout_used_q[entry]  <= ev_tag.processed ? xchg_enable_i[active_bank_i][3:2] : 2'b00;
        xin_closed_q[entry] <= '0;
        xout_done_q[entry]  <= '0;
      end else if (retiring) begin
        valid_q[entry] <= 1'b0;
      end else if (valid_q[entry]) begin
        if (open) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
        if (l1_hit[entry]) begin
          trigger_q[entry] <= l1_accept_q[1] ? WAIT_L2 : REJECTED;
        end else if (l1_lost[entry]) begin
          trigger_q[entry] <= REJECTED;
        end else if (l2_hit[entry]) begin
          trigger_q[entry] <= l2_accept_q[1] ? ACCEPTED : REJECTED;
        end else if (l2_lost[entry]) begin
          trigger_q[entry] <= REJECTED;
        end
        for (int link = 0; link < LINKS; link++) begin
          if (close_valid_i[link] && close_i[link].qidx == QIDX_W'(entry)) begin
            closed_q[entry][link] <= 1'b1;
          end
        end
        if (dec_take && dec_index == PTR_W'(entry)) begin
          requested_q[entry] <= 1'b1;
        end
        if (dec_done_i && dec_done_qidx_i == QIDX_W'(entry)) begin
          decided_q[entry] <= 1'b1;
        end
        if (cmd_push && cmd_index == PTR_W'(entry) || free_take && free_index == PTR_W'(entry)) begin
          commanded_q[entry] <= 1'b1;
        end
        for (int side = 0; side < 2; side++) begin
          if (xin_close_valid_i[side] && xin_close_i[side].qidx == QIDX_W'(entry)) begin
            xin_closed_q[entry][side] <= 1'b1;
          end
          if (xout_done_i[side] && xout_oldest[side] == PTR_W'(entry)) begin
            xout_done_q[entry][side] <= 1'b1;
          end
        end
      end
    end
  end

  // Front end: the input of its event has closed, in this cycle or since its open
  logic             fe_valid_q;
  logic [PTR_W-1:0] fe_entry_q;
  logic             fe_closed_q;
  logic             fe_ready_q;
  logic             fe_closed;

  assign fe_closed = fe_closed_q || closed_input(int'(fe_entry_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_valid_q  <= 1'b0;
      fe_entry_q  <= '0;
      fe_closed_q <= 1'b0;
      fe_ready_q  <= 1'b0;
    end else begin
      fe_ready_q <= fe_valid_q && fe_closed && import_idle_i == '1;
      if (open && ev_tag.processed) begin
        fe_valid_q  <= 1'b1;
        fe_entry_q  <= tail;
        fe_closed_q <= 1'b0;
      end else begin
        fe_closed_q <= fe_closed;
      end
    end
  end

  // ENVIRONMENT
  /* verilator lint_off PROCASSINIT */  // the initial value marks the first cycle of the proof
  logic                         past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Inputs of the previous cycle
  logic                         was_running_q;
  logic [       1:0][LINKS-1:0] enables_q;
  logic                         dec_take_q;
  logic [QIDX_W-1:0]            dec_qidx_q;

  always_ff @(posedge clk_i) begin
    past_valid_q  <= 1'b1;
    was_running_q <= rst_ni;
    enables_q     <= {enabled_links(1'b1), enabled_links(1'b0)};
    dec_take_q    <= dec_take;
    dec_qidx_q    <= dec_req.qidx;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    assume (pretrigger_evnum_i < (1 << TAG_W));
    assume (l1_evnum_i < (1 << TAG_W));
    assume (l2_evnum_i < (1 << TAG_W));
    if (rst_ni) begin
      if (slot_avail_i) begin
        assume (int'(slot_next_i) < EVENTS);
      end

      // A link closes an open event once
      for (int link = 0; link < LINKS; link++) begin
        if (close_valid_i[link]) begin
          assume (int'(close_i[link].qidx) < DEPTH);
          assume (valid_q[close_i[link].qidx[PTR_W-1:0]]);
          assume (!closed_q[close_i[link].qidx[PTR_W-1:0]][link]);
        end
      end

      // A receiver closes each awaited event once, and a collector reports every opened event
      // once, in event order
      for (int side = 0; side < 2; side++) begin
        if (xin_close_valid_i[side]) begin
          assume (int'(xin_close_i[side].qidx) < DEPTH);
          assume (valid_q[xin_close_i[side].qidx[PTR_W-1:0]]);
          assume (xin_wait_q[xin_close_i[side].qidx[PTR_W-1:0]][side]);
          assume (!xin_closed_q[xin_close_i[side].qidx[PTR_W-1:0]][side]);
        end
        if (xout_done_i[side]) begin
          assume (xout_any[side]);
        end
      end

      // The decision unit answers each request once, a finder ends only a pending walk and the back
      // end releases only a busy bank
      if (dec_done_i) begin
        assume (int'(dec_done_qidx_i) < DEPTH);
        assume (requested_q[dec_done_qidx_i[PTR_W-1:0]] && !decided_q[dec_done_qidx_i[PTR_W-1:0]]);
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (walk_done_i[channel]) begin
          assume (u_seq.walk_pending_q[channel]);
        end
      end
      if (be_release_i) begin
        assume (u_seq.bank_busy_q[be_release_bank_i]);
      end

      // The link enables of a bank stay put while an event holds it
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (past_valid_q && was_running_q && valid_q[entry]) begin
          assume (enabled_links(bank_q[entry]) == enables_q[bank_q[entry]]);
        end
      end

      if (PROGRESS) begin
        assume (dec_req_ready_i && meb_readout_ready_i);
        assume (dec_done_i == (past_valid_q && dec_take_q));
        assume (dec_done_qidx_i == dec_qidx_q);
      end
    end
  end

  // PROPERTIES
  logic request_due;
  logic older_requested;
  logic older_commanded;
  logic oldest;

  always_comb begin
    request_due     = closed_input(int'(dec_index)) && xout_done_q[dec_index] == 2'b11;
    older_requested = 1'b1;
    older_commanded = 1'b1;
    oldest          = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (valid_q[entry] && age_q[entry] > age_q[dec_index] && !requested_q[entry]) begin
        older_requested = 1'b0;
      end
      if (valid_q[entry] && age_q[entry] > age_q[cmd_index] && trigger_q[entry] == ACCEPTED
          && !commanded_q[entry]) begin
        older_commanded = 1'b0;
      end
      if (valid_q[entry] && age_q[entry] > age_q[head]) begin
        oldest = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Queue positions and ages
      for (int entry = 0; entry < DEPTH; entry++) begin
        assert (u_seq.valid_q[entry] == valid_q[entry]);
        if (valid_q[entry]) begin
          assert (int'(age_q[entry]) < int'(count));
          for (int other = 0; other < DEPTH; other++) begin
            if (other != entry && valid_q[other]) begin
              assert (age_q[other] != age_q[entry]);
            end
          end
        end
      end
      if (open) begin
        assert (ev_open && !valid_q[tail]);
      end
      assert (ev_open == open);

      // Each receiver's open follows the event open
      for (int side = 0; side < 2; side++) begin
        assert (xin_open[side] == open);
        if (open) begin
          assert (xin_tag[side].qidx == QIDX_W'(tail));
          assert (xin_tag[side].processed == ev_tag.processed);
          assert (xin_tag[side].be_bank == ev_tag.be_bank);
          assert (xin_evnum[side] == EVNUM_W'(pre_evnum_q));
        end
      end

      // Strobes apply to the event the rules name
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (valid_q[entry]) begin
          assert (2'(u_seq.trig_q[entry]) == 2'(trigger_q[entry]));
          assert (u_seq.evnum_q[entry] == EVNUM_W'(evnum_q[entry]));
          assert (u_seq.slot_valid_q[entry] == slot_valid_q[entry]);
          assert (u_seq.cfg_bank_q[entry] == bank_q[entry]);
          assert (u_seq.enabled_q[entry] == enabled_links(bank_q[entry]));
        end
      end

      // Decision requests in event order, once per event, after the input has closed and both
      // collectors have reported, with the status of disabled sides cleared
      if (dec_take) begin
        assert (valid_q[dec_index] && !requested_q[dec_index]);
        assert (request_due && older_requested);
        assert (dec_req.evnum == EVNUM_W'(evnum_q[dec_index]));
        for (int side = 0; side < 2; side++) begin
          assert (xin_wait_q[dec_index][side] || dec_req.xstatus[side].in == '0);
          assert (xout_used_q[dec_index][side] || dec_req.xstatus[side].out == '0);
        end
      end

      // Exchange state of the entries
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (valid_q[entry]) begin
          assert (u_seq.xin_closed_q[entry] == xin_closed_q[entry]);
          assert (u_seq.xout_done_q[entry] == xout_done_q[entry]);
        end
      end

      // The front end starts after the input close, with the import queues idle
      if (fe_start) begin
        assert (fe_ready_q);
      end

      // Buffer commands: a readout for an L2 accept in event order, a free for a rejected event
      // with a slot, sent in the next cycle, and one command at most per event
      if (cmd_push) begin
        assert (cmd_single);
        assert (valid_q[cmd_index] && !commanded_q[cmd_index]);
        assert (cmd.op == MEB_READOUT);
        assert (trigger_q[cmd_index] == ACCEPTED && older_commanded);
        assert (cmd.evnum == EVNUM_W'(evnum_q[cmd_index]));
        assert (cmd.slot_valid == slot_valid_q[cmd_index]);
      end
      assert (free_single);
      if (free_take) begin
        assert (valid_q[free_index] && !commanded_q[free_index]);
        assert (trigger_q[free_index] == REJECTED && slot_valid_q[free_index]);
        assert (!cmd_push || cmd_index != free_index);
      end
      assert (meb_free_valid == free_taken_q);

      // Entries retire oldest first, once every duty of the event is done
      if (retire) begin
        assert (valid_q[head] && oldest);
        assert (requested_q[head] && decided_q[head] && closed_q[head] == '1);
        assert (xout_done_q[head] == 2'b11);
        assert (trigger_q[head] == ACCEPTED || trigger_q[head] == REJECTED);
        assert (commanded_q[head] == (trigger_q[head] == ACCEPTED
            || trigger_q[head] == REJECTED && slot_valid_q[head]));
      end
    end
  end

  // RETIRE BOUND
  // With a decision unit that answers in the next cycle and a buffer that never stalls, the oldest
  // event retires within RETIRE_BOUND cycles of its last close or strobe.
  logic                              head_ready;
  logic [$clog2(RETIRE_BOUND+2)-1:0] wait_q;

  always_comb begin
    head_ready = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (valid_q[entry] && int'(age_q[entry]) == int'(count) - 1) begin
        head_ready   = closed_q[entry] == '1 && closed_input(entry) && xout_done_q[entry] == 2'b11
            && (trigger_q[entry] == ACCEPTED || trigger_q[entry] == REJECTED);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (head_ready && !retire && int'(wait_q) <= RETIRE_BOUND) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && PROGRESS) begin
      assert (int'(wait_q) <= RETIRE_BOUND);
    end
  end

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (u_seq.valid_q == valid_q)
  else $error("queue entries differ from the event model");

  assert property (open |-> ev_open && !valid_q[tail])
  else $error("event opened over a live entry");

  assert property (ev_open == open)
  else $error("event open differs from the event model");

  for (genvar side = 0; side < 2; side++) begin : g_receiver_open
    assert property (xin_open[side] == open)
    else $error("open of receiver %0d differs from the event model", side);

    assert property (open |-> xin_tag[side].qidx == QIDX_W'(tail)
        && xin_tag[side].processed == ev_tag.processed && xin_tag[side].be_bank == ev_tag.be_bank
        && xin_evnum[side] == EVNUM_W'(pre_evnum_q))
    else $error("tag or event number of receiver %0d differs from the event open", side);
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_check
    assert property (valid_q[entry] |-> 2'(u_seq.trig_q[entry]) == 2'(trigger_q[entry]))
    else $error("entry %0d: strobe state differs from the strobe rules", entry);

    assert property (valid_q[entry] |-> int'(age_q[entry]) < int'(count))
    else $error("entry %0d: age past the queue count", entry);

    for (genvar other = 0; other < DEPTH; other++) begin : g_pair
      if (other != entry) begin : g_distinct
        assert property (valid_q[entry] && valid_q[other] |-> age_q[entry] != age_q[other])
        else $error("entries %0d and %0d have one age", entry, other);
      end
    end

    assert property (valid_q[entry] |-> u_seq.evnum_q[entry] == EVNUM_W'(evnum_q[entry])
        && u_seq.slot_valid_q[entry] == slot_valid_q[entry]
        && u_seq.cfg_bank_q[entry] == bank_q[entry]
        && u_seq.enabled_q[entry] == enabled_links(bank_q[entry]))
    else $error("entry %0d: event number, slot, bank or link enables differ from the event model",
                entry);
  end

  assert property (dec_take |-> dec_req.evnum == EVNUM_W'(evnum_q[dec_index]))
  else $error("decision request carries another event number");

  for (genvar side = 0; side < 2; side++) begin : g_side_check
    assert property (dec_take |-> (xin_wait_q[dec_index][side] || dec_req.xstatus[side].in == '0)
        && (xout_used_q[dec_index][side] || dec_req.xstatus[side].out == '0))
    else $error("decision request with a status on disabled side %0d", side);
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_xchg_check
    assert property (valid_q[entry] |-> u_seq.xin_closed_q[entry] == xin_closed_q[entry]
        && u_seq.xout_done_q[entry] == xout_done_q[entry])
    else $error("entry %0d: receiver closes or collector reports differ from the model", entry);
  end

  assert property (fe_start |-> fe_ready_q)
  else $error("front end started before the input close or with imports queued");

  assert property (cmd_push |-> cmd_single)
  else $error("buffer command picked from no entry or from several");

  assert property (cmd_push |-> cmd.evnum == EVNUM_W'(evnum_q[cmd_index])
      && cmd.slot_valid == slot_valid_q[cmd_index])
  else $error("buffer command carries another event number or slot");

  assert property (retire |-> commanded_q[head] == (trigger_q[head] == ACCEPTED
      || trigger_q[head] == REJECTED && slot_valid_q[head]))
  else $error("entry retired without the command its outcome calls for");

  assert property (dec_take |-> valid_q[dec_index] && !requested_q[dec_index] && request_due
      && older_requested)
  else $error("decision request out of order, repeated, or before the close and both reports");

  assert property (cmd_push |-> cmd.op == MEB_READOUT && trigger_q[cmd_index] == ACCEPTED
      && !commanded_q[cmd_index] && older_commanded)
  else $error("readout command without an L2 accept or out of event order");

  assert property (free_single)
  else $error("buffer free picked from several entries");

  assert property (free_take |-> valid_q[free_index] && trigger_q[free_index] == REJECTED
      && slot_valid_q[free_index] && !commanded_q[free_index]
      && !(cmd_push && cmd_index == free_index))
  else $error("free for an event that is not rejected, has no slot or has a command");

  assert property (meb_free_valid == free_taken_q)
  else $error("free not sent in the cycle after its pick");

  assert property (retire |-> valid_q[head] && oldest && requested_q[head] && decided_q[head]
      && closed_q[head] == '1 && xout_done_q[head] == 2'b11
      && (trigger_q[head] == ACCEPTED || trigger_q[head] == REJECTED))
  else $error("entry retired out of order or before its duties were done");

  assert property (PROGRESS |-> int'(wait_q) <= RETIRE_BOUND)
  else $error("oldest event not retired within %0d cycles", RETIRE_BOUND);
`endif

endmodule
