// Formal harness of the event matching and the timeout of tt_xchg_in.
module tt_xchg_in_formal
  import tt_pkg::*;
#(
    parameter int unsigned LAYERS = 2,
    parameter int unsigned EVENTS = 2,
    parameter int unsigned SIDE = 0,
    parameter int unsigned DEADLINE_MAX = 3,
    localparam tt_build_t BUILD = '{
        layers: LAYERS,
        channels: 3,
        segs_per_link: 16,
        events: EVENTS,
        min_layers: LAYERS
    }
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic    [ LAYERS-1:0]              xin_valid_i,
    input logic    [ LAYERS-1:0][       31:0] xin_data_i,
    input logic    [ LAYERS-1:0]              xin_half_i,
    input logic    [ LAYERS-1:0]              xin_parity_i,
    input logic                               ev_open_i,
    input tt_tag_t                            ev_tag_i,
    input logic    [EVNUM_W-1:0]              ev_evnum_i,
    input logic    [        1:0]              enable_i,      // input of this side, per bank
    input logic    [        1:0][TIMER_W-1:0] deadline_i,
    input logic    [        1:0][CFGID_W-1:0] cfg_id_i
);

  localparam int unsigned EDGE_SEGS = LAYERS <= 4 ? 12 : LAYERS == 5 ? 9 : LAYERS == 6 ? 7 : LAYERS == 7 ? 5 : 4;
  localparam int unsigned QUEUE_DEPTH = 2 * EVENTS;
  localparam int unsigned D_FWD = 5 + EDGE_SEGS;
  localparam int unsigned D_MAX = D_FWD + 2 * QUEUE_DEPTH + EDGE_SEGS;
  localparam int unsigned CLOSE_DELAY = 8;  // xin_close after the closing beat or timeout cycle
  // The model handles a beat one cycle after the port, so the due pipelines are one stage short.
  localparam int unsigned CLOSE_STAGES = CLOSE_DELAY - 1;
  localparam int unsigned IMPORT_STAGES = 5;  // imp_valid_o six cycles after the port
  localparam int unsigned STORE_STAGE = 2;  // store write four cycles after the port
  localparam int unsigned AGE_MAX = DEADLINE_MAX + D_MAX + CLOSE_DELAY;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1);
  localparam int unsigned NUMBER_W = $clog2(EDGE_SEGS + 1);
  localparam int unsigned WAIT_W = TIMER_W + 1;
  localparam tt_source_e SOURCE = SIDE == 0 ? SOURCE_LOWER : SOURCE_UPPER;

  typedef enum logic [1:0] {
    EXCHANGE_NONE,
    EXCHANGE_MATCHING,
    EXCHANGE_DROPPED
  } exchange_e;

  // RECEIVER
  tt_evcfg_t         [       1:0]             evcfg;
  tt_xchg_cfg_t      [       1:0]             xcfg;
  logic              [LAYERS-1:0]             imp_valid;
  tt_import_t        [LAYERS-1:0]             imp;
  logic                                       xin_close_valid;
  tt_xin_close_t                              xin_close;
  tt_stored_import_t [       0:0][LAYERS-1:0] imp_rd_data;
  tt_xin_count_t                              count;
  logic                                       unused_outputs;

  assign unused_outputs = ^{imp_rd_data, count};

  always_comb begin
    evcfg = '0;
    xcfg  = '0;
    for (int bank = 0; bank < 2; bank++) begin
      evcfg[bank].cfg_id      = cfg_id_i[bank];
      xcfg[bank].enable[SIDE] = enable_i[bank];
      xcfg[bank].deadline     = deadline_i[bank];
    end
  end

  tt_xchg_in #(
      .BUILD     (BUILD),
      .SIDE      (SIDE),
      .READ_PORTS(1)
  ) u_xchg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .xin_valid_i      (xin_valid_i),
      .xin_data_i       (xin_data_i),
      .xin_half_i       (xin_half_i),
      .xin_parity_i     (xin_parity_i),
      .ev_open_i        (ev_open_i),
      .ev_tag_i         (ev_tag_i),
      .ev_evnum_i       (ev_evnum_i),
      .evcfg_i          (evcfg),
      .xcfg_i           (xcfg),
      .imp_valid_o      (imp_valid),
      .imp_o            (imp),
      .xin_close_valid_o(xin_close_valid),
      .xin_close_o      (xin_close),
      .imp_rd_i         ('0),
      .imp_rd_data_o    (imp_rd_data),
      .count_o          (count)
  );

  // HELD EVENT
  // The sequencer's view of the processed event that the side awaits, from ev_open to xin_close.
  // The age counts cycles from ev_open, which is one cycle after the pretrigger.
  logic               push;
  logic [        1:0] event_id;
  logic               held_q;
  logic               held_bank_q;
  logic               held_be_bank_q;
  logic [ QIDX_W-1:0] held_qidx_q;
  logic [TIMER_W-1:0] held_deadline_q;
  logic [CFGID_W-1:0] held_cfg_id_q;
  logic [  AGE_W-1:0] age_q;
  logic [        1:0] event_id_q;  // counts pushes, to tell one event from the next
  logic               last_valid_q;
  logic [EVNUM_W-1:0] last_evnum_q;

  assign push = ev_open_i && ev_tag_i.processed && enable_i[ev_tag_i.cfg_bank];
  assign event_id = push ? event_id_q + 1'b1 : event_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      age_q        <= '0;
      event_id_q   <= '0;
      last_valid_q <= 1'b0;
    end else begin
      event_id_q <= event_id;
      if (ev_open_i) begin
        last_valid_q <= 1'b1;
      end
      if (push) begin
        held_q <= 1'b1;
        age_q  <= AGE_W'(1);
      end else if (xin_close_valid) begin
        held_q <= 1'b0;
      end else if (held_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_open_i) begin
      last_evnum_q <= ev_evnum_i;
    end
    if (push) begin
      held_bank_q     <= ev_tag_i.cfg_bank;
      held_be_bank_q  <= ev_tag_i.be_bank;
      held_qidx_q     <= ev_tag_i.qidx;
      held_deadline_q <= deadline_i[ev_tag_i.cfg_bank];
      held_cfg_id_q   <= cfg_id_i[ev_tag_i.cfg_bank];
    end
  end

  // ENVIRONMENT
  // Pretrigger numbers increase modulo 2^24. The front end takes a processed event only after the
  // side has reported the previous one, and the bank of the held event does not change. Beats are
  // free.
  /* verilator lint_off PROCASSINIT */  // the initial value marks the first cycle of the proof
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic [EVNUM_W-1:0] evnum_step;

  assign evnum_step = ev_evnum_i - last_evnum_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    assume (deadline_i[0] <= TIMER_W'(DEADLINE_MAX) && deadline_i[1] <= TIMER_W'(DEADLINE_MAX));
    if (ev_open_i) begin
      assume (rst_ni);
      if (ev_tag_i.processed) begin
        assume (!held_q);
      end else begin
        assume (!ev_tag_i.be_bank);
      end
      if (last_valid_q) begin
        assume (evnum_step != '0 && !evnum_step[EVNUM_W-1]);
      end
    end
    if (held_q) begin
      assume (enable_i[held_bank_q]);
      assume (deadline_i[held_bank_q] == held_deadline_q);
      assume (cfg_id_i[held_bank_q] == held_cfg_id_q);
    end
  end

  // LANE MODEL
  // The model handles the beat of each port cycle in the next cycle, the cycle in which ev_open
  // of a pretrigger in that port cycle arrives. The age of the awaited event then equals the
  // port cycle minus the pretrigger cycle.
  logic                    active;
  logic                    active_q;  // the awaited event is open on some lane
  logic [     EVNUM_W-1:0] awaited_evnum;
  logic [     EVNUM_W-1:0] awaited_evnum_q;
  logic [      LAYERS-1:0] closed;
  logic [      LAYERS-1:0] closed_q;
  logic [       AGE_W-1:0] age;
  logic [       AGE_W-1:0] limit;
  logic [      LAYERS-1:0] lane_close;
  logic [      LAYERS-1:0] lane_timeout;
  logic [      LAYERS-1:0] lane_newer;
  logic                    side_close;
  logic                    timeout_seen_q;
  logic                    missing_seen_q;
  logic [CLOSE_STAGES-1:0] close_due_q;

  assign active = push || active_q;
  assign awaited_evnum = push ? ev_evnum_i : awaited_evnum_q;
  assign closed = push ? '0 : closed_q;
  assign age = push ? '0 : age_q;
  assign limit = AGE_W'(push ? deadline_i[ev_tag_i.cfg_bank] : held_deadline_q) + AGE_W'(D_MAX);
  assign side_close = active && &(closed | lane_close);

  for (genvar lane = 0; lane < LAYERS; lane++) begin : g_lane

    // PORT BEAT
    logic        beat_valid_q;
    logic [31:0] beat_data_q;
    logic        beat_good_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_valid_q <= 1'b0;
      end else begin
        beat_valid_q <= xin_valid_i[lane];
      end
    end

    always_ff @(posedge clk_i) begin
      beat_data_q <= xin_data_i[lane];
      beat_good_q <= ^{xin_parity_i[lane], xin_half_i[lane], xin_data_i[lane]};
    end

    // RECEIVING RULES
    exchange_e                open_q;
    exchange_e                open_next;
    logic      [NUMBER_W-1:0] number_q;  // data beats of the matching exchange event
    logic      [NUMBER_W-1:0] number_next;
    logic                     data_beat;
    logic                     header;
    logic                     marker;
    logic                     awaiting;
    logic                     take;
    logic      [ EVNUM_W-1:0] distance;

    assign data_beat = beat_valid_q && !beat_data_q[XCHG_CONTROL_BIT];
    assign header = beat_valid_q && beat_data_q[XCHG_CONTROL_BIT] && !beat_data_q[31];
    assign marker = beat_valid_q && beat_data_q[XCHG_CONTROL_BIT] && beat_data_q[31];
    assign distance = {beat_data_q[24:13], beat_data_q[11:0]} - awaited_evnum;

    always_comb begin
      open_next          = open_q;
      number_next        = number_q;
      awaiting           = active && !closed[lane];
      take               = 1'b0;
      lane_close[lane]   = 1'b0;
      lane_timeout[lane] = 1'b0;
      lane_newer[lane]   = 1'b0;

      if (data_beat) begin
        if (open_q == EXCHANGE_MATCHING) begin
          if (int'(number_q) < EDGE_SEGS) begin
            number_next = number_q + 1'b1;
          end
          if (!beat_good_q) begin
            lane_close[lane] = 1'b1;
            open_next        = EXCHANGE_DROPPED;
          end else begin
            take = awaiting && int'(number_q) < EDGE_SEGS;
          end
        end else if (open_q == EXCHANGE_NONE && awaiting) begin
          lane_close[lane] = 1'b1;
        end
      end

      // A header inside the matching exchange event ends it before it is handled itself.
      if (header) begin
        if (open_q == EXCHANGE_MATCHING) begin
          lane_close[lane] = 1'b1;
          awaiting         = 1'b0;
        end
        open_next = EXCHANGE_DROPPED;
        if (!beat_good_q) begin
          if (awaiting) lane_close[lane] = 1'b1;
        end else if (awaiting) begin
          if (distance == '0) begin
            open_next   = EXCHANGE_MATCHING;
            number_next = '0;
          end else if (!distance[EVNUM_W-1]) begin
            lane_close[lane] = 1'b1;
            lane_newer[lane] = 1'b1;
          end
        end
      end

      if (marker) begin
        if (open_q == EXCHANGE_MATCHING || open_q == EXCHANGE_NONE && awaiting) begin
          lane_close[lane] = 1'b1;
        end
        open_next = EXCHANGE_NONE;
      end

      // The beat of the timeout cycle goes first.
      if (active && !closed[lane] && !lane_close[lane] && age == limit) begin
        lane_close[lane]   = 1'b1;
        lane_timeout[lane] = 1'b1;
        if (open_next == EXCHANGE_MATCHING) open_next = EXCHANGE_DROPPED;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q   <= EXCHANGE_NONE;
        number_q <= '0;
      end else begin
        open_q   <= open_next;
        number_q <= number_next;
      end
    end

    // DUE IMPORTS
    logic [IMPORT_STAGES-1:0]             due_valid_q;
    logic [IMPORT_STAGES-1:0][XIDX_W-1:0] due_index_q;
    logic [IMPORT_STAGES-1:0][       1:0] due_event_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_valid_q <= '0;
      end else begin
        due_valid_q <= {due_valid_q[IMPORT_STAGES-2:0], take};
      end
    end

    always_ff @(posedge clk_i) begin
      due_index_q <= {due_index_q[IMPORT_STAGES-2:0], XIDX_W'(number_q)};
      due_event_q <= {due_event_q[IMPORT_STAGES-2:0], event_id};
    end

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      closed_q       <= '0;
      timeout_seen_q <= 1'b0;
      missing_seen_q <= 1'b0;
      close_due_q    <= '0;
    end else begin
      close_due_q <= {close_due_q[CLOSE_STAGES-2:0], side_close};
      if (active) begin
        active_q       <= !side_close;
        closed_q       <= closed | lane_close;
        timeout_seen_q <= (timeout_seen_q && !push) || |lane_timeout;
        missing_seen_q <= (missing_seen_q && !push) || |lane_newer;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    awaited_evnum_q <= awaited_evnum;
  end

  // PROPERTIES
  logic [AGE_W-1:0] held_limit;

  assign held_limit = AGE_W'(held_deadline_q) + AGE_W'(D_MAX);

  for (genvar lane = 0; lane < LAYERS; lane++) begin : g_check
    always @(posedge clk_i) begin
      if (rst_ni) begin
        // Imports are exactly the accepted beats of matching exchange events, in their own event
        assert (imp_valid[lane] == g_lane[lane].due_valid_q[IMPORT_STAGES-1]);
        if (imp_valid[lane]) begin
          assert (imp[lane].index == g_lane[lane].due_index_q[IMPORT_STAGES-1]);
          assert (imp[lane].source == SOURCE);
          assert (held_q && g_lane[lane].due_event_q[IMPORT_STAGES-1] == event_id_q);
          assert (u_xchg.g_lane[lane].imp_tag.qidx == held_qidx_q);
        end

        // The store is written with the same imports, in the held event's bank
        assert (u_xchg.g_lane[lane].moved_valid_q == g_lane[lane].due_valid_q[STORE_STAGE]);
        if (u_xchg.g_lane[lane].moved_valid_q) begin
          assert (u_xchg.g_lane[lane].moved_index_q == g_lane[lane].due_index_q[STORE_STAGE]);
          assert (u_xchg.g_lane[lane].moved_be_bank_q == held_be_bank_q);
          assert (held_q && g_lane[lane].due_event_q[STORE_STAGE] == event_id_q);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // The side closes the held event no later than 8 cycles after its timeout cycle
      if (held_q && age_q >= held_limit + AGE_W'(CLOSE_STAGES)) begin
        assert (xin_close_valid);
      end

      // Every lane has closed in the cycle after the check stage saw the timeout cycle
      if (held_q && age_q > held_limit) begin
        assert (u_xchg.await_done_q);
      end

      // It closes exactly when the last lane has closed, with the timeout where a lane timed out
      assert (xin_close_valid == close_due_q[CLOSE_STAGES-1]);
      if (xin_close_valid) begin
        assert (held_q);
        assert (xin_close.qidx == held_qidx_q);
        assert (xin_close.status.timeout == timeout_seen_q);
        assert (xin_close.status.missing == missing_seen_q);
      end
    end
  end

  // INDUCTION LEMMAS
  // The receiver's state against the model.
  for (genvar lane = 0; lane < LAYERS; lane++) begin : g_lemma
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assert (u_xchg.g_lane[lane].in_valid_q == g_lane[lane].beat_valid_q);
        if (g_lane[lane].beat_valid_q) begin
          assert (u_xchg.g_lane[lane].in_data_q == g_lane[lane].beat_data_q);
          assert (u_xchg.g_lane[lane].good == g_lane[lane].beat_good_q);
        end
        // The receiver's open_e and the model's states are encoded alike.
        assert (2'(u_xchg.g_lane[lane].open_q) == 2'(g_lane[lane].open_q));
        if (g_lane[lane].open_q == EXCHANGE_MATCHING) begin
          assert (active_q && !closed_q[lane]);
          if (int'(g_lane[lane].number_q) < EDGE_SEGS) begin
            assert (!u_xchg.g_lane[lane].number_wrap_q);
            assert (u_xchg.g_lane[lane].number_q == 8'(g_lane[lane].number_q));
          end else begin
            assert (u_xchg.g_lane[lane].past_capacity);
          end
        end
        if (active_q) begin
          assert (u_xchg.lane_closed_q[lane] == closed_q[lane]);
        end

        assert (u_xchg.g_lane[lane].check_valid_q == g_lane[lane].due_valid_q[0]);
        if (g_lane[lane].due_valid_q[0]) begin
          assert (u_xchg.g_lane[lane].check_index_q == g_lane[lane].due_index_q[0]);
          assert (u_xchg.g_lane[lane].check_be_bank_q == held_be_bank_q);
          assert (u_xchg.g_lane[lane].check_qidx_q == held_qidx_q);
          assert (held_q && g_lane[lane].due_event_q[0] == event_id_q);
        end
        assert (u_xchg.g_lane[lane].product_valid_q == g_lane[lane].due_valid_q[1]);
        if (g_lane[lane].due_valid_q[1]) begin
          assert (u_xchg.g_lane[lane].product_index_q == g_lane[lane].due_index_q[1]);
          assert (u_xchg.g_lane[lane].product_be_bank_q == held_be_bank_q);
          assert (u_xchg.g_lane[lane].product_qidx_q == held_qidx_q);
          assert (held_q && g_lane[lane].due_event_q[1] == event_id_q);
        end
        if (g_lane[lane].due_valid_q[2]) begin
          assert (u_xchg.g_lane[lane].moved_qidx_q == held_qidx_q);
        end
        assert (u_xchg.g_lane[lane].u_projection.sum_valid_q == g_lane[lane].due_valid_q[3]);
        if (g_lane[lane].due_valid_q[3]) begin
          assert (u_xchg.g_lane[lane].u_projection.sum_tag_q.index == g_lane[lane].due_index_q[3]);
          assert (u_xchg.g_lane[lane].u_projection.sum_tag_q.qidx == held_qidx_q);
          assert (held_q && g_lane[lane].due_event_q[3] == event_id_q);
        end

        // A due import was taken no later than the side closed
        for (int stage = 0; stage < IMPORT_STAGES; stage++) begin
          for (int later = stage + 1; later < CLOSE_STAGES; later++) begin
            assert (!(g_lane[lane].due_valid_q[stage] && close_due_q[later]));
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_xchg.await_valid_q == held_q);
      assert (u_xchg.close_pipe_q == close_due_q);
      if (active_q) begin
        assert (held_q);
        assert (age_q <= held_limit);
        assert (close_due_q == '0);
        assert (u_xchg.await_timer_q == WAIT_W'(held_limit) - WAIT_W'(age_q));
      end
      if (held_q) begin
        assert (u_xchg.await_done_q == !active_q);
        assert (u_xchg.await_evnum_q == awaited_evnum_q);
        assert (u_xchg.await_qidx_q == held_qidx_q);
        assert (u_xchg.await_be_bank_q == held_be_bank_q);
        assert (u_xchg.await_cfg_bank_q == held_bank_q);
        assert (u_xchg.await_status_q.timeout == timeout_seen_q);
        assert (u_xchg.await_status_q.missing == missing_seen_q);
      end
      if (held_q && !active_q) begin
        assert (close_due_q != '0 && (close_due_q & (close_due_q - 1'b1)) == '0);
      end
      if (!held_q) begin
        assert (close_due_q == '0);
      end
      for (int stage = 0; stage < CLOSE_STAGES; stage++) begin
        if (close_due_q[stage]) begin
          assert (age_q <= held_limit + AGE_W'(stage + 1));
        end
      end
    end
  end

`ifdef FORMAL
  // COVER
  // Reached by the cover task, to show that the proof's environment does not rule them out
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (imp_valid[0] && imp[0].index == XIDX_W'(EDGE_SEGS - 1));
      cover (imp_valid[0] && event_id_q == 2'd2);
      cover (g_lane[0].take && age == limit);
      cover (xin_close_valid && !xin_close.status.timeout && !xin_close.status.missing);
      cover (xin_close_valid && xin_close.status.missing);
      cover (xin_close_valid && held_q && age_q == held_limit + AGE_W'(CLOSE_STAGES));
    end
  end
`endif

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar lane = 0; lane < LAYERS; lane++) begin : g_sva
    assert property (imp_valid[lane] == g_lane[lane].due_valid_q[IMPORT_STAGES-1])
    else $error("lane %0d: import %s", lane, imp_valid[lane] ? "not due" : "missing");

    assert property (imp_valid[lane] |->
        imp[lane].index == g_lane[lane].due_index_q[IMPORT_STAGES-1] && imp[lane].source == SOURCE)
    else $error("lane %0d: import with another index or source", lane);

    assert property (imp_valid[lane] |-> held_q
        && g_lane[lane].due_event_q[IMPORT_STAGES-1] == event_id_q
        && u_xchg.g_lane[lane].imp_tag.qidx == held_qidx_q)
    else $error("lane %0d: import outside its own event", lane);

    assert property (u_xchg.g_lane[lane].moved_valid_q == g_lane[lane].due_valid_q[STORE_STAGE])
    else $error("lane %0d: store write not due", lane);

    assert property (u_xchg.g_lane[lane].moved_valid_q |->
        u_xchg.g_lane[lane].moved_index_q == g_lane[lane].due_index_q[STORE_STAGE]
        && u_xchg.g_lane[lane].moved_be_bank_q == held_be_bank_q && held_q
        && g_lane[lane].due_event_q[STORE_STAGE] == event_id_q)
    else $error("lane %0d: store write to another entry or event", lane);
  end

  assert property (held_q && age_q >= held_limit + AGE_W'(CLOSE_STAGES) |-> xin_close_valid)
  else $error("held event not closed by its timeout bound");

  assert property (held_q && age_q > held_limit |-> u_xchg.await_done_q)
  else $error("a lane still open after its timeout cycle");

  assert property (xin_close_valid == close_due_q[CLOSE_STAGES-1])
  else $error("close %s", xin_close_valid ? "not due" : "missing");

  assert property (xin_close_valid |-> held_q && xin_close.qidx == held_qidx_q
      && xin_close.status.timeout == timeout_seen_q && xin_close.status.missing == missing_seen_q)
  else $error("close of another event or with another timeout or missing status");
`endif

endmodule
