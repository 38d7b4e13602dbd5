// Formal harness of the inactivity timer and the event limit of tt_link_input.
module tt_link_input_formal
  import tt_pkg::*;
#(
    parameter int unsigned EVENTS = 2,
    localparam tt_build_t BUILD = '{
        layers: 1,
        channels: 3,
        segs_per_link: 16,
        events: EVENTS,
        min_layers: 1
    }
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            link_valid_i,
    input logic         [            31:0] link_data_i,
    input logic                            link_parity_i,
    input logic                            ev_open_i,
    input tt_tag_t                         ev_tag_i,
    input tt_evcfg_t    [             1:0] evcfg_i,
    input tt_time_t                        now_i,
    input tt_store_rd_t [MAX_CHANNELS-1:0] store_rd_i
);

  localparam int unsigned LINK = 0;
  localparam int unsigned CLOSE_DELAY = 3;  // close report behind the attribution stage
  localparam int unsigned DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned OPEN_W = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_W = $clog2(DEPTH);  // the open-event queue's own pointers

  logic                              close_valid;
  tt_close_t                         close;
  logic                              raw_valid;
  tt_raw_wr_t                        raw;
  logic                              proj_valid;
  tt_proj_t                          proj;
  tt_stored_seg_t [MAX_CHANNELS-1:0] store_rd_data;
  tt_link_count_t                    count;
  logic                              edge_valid;
  logic           [            31:0] edge_word;
  logic           [             1:0] edge_band;
  logic                              edge_late;
  logic                              edge_deadline;
  logic                              edge_close_valid;
  logic                              edge_close_ontime;
  tt_xchg_cfg_t   [             1:0] xcfg;
  logic                              unused_outputs;

  // The exchange settings and the collector replies do not reach the timers.
  assign xcfg = '0;
  assign unused_outputs = ^{close, raw_valid, raw, proj_valid, proj, store_rd_data, count,
                            edge_valid, edge_word, edge_band, edge_late, edge_deadline,
                            edge_close_valid, edge_close_ontime};

  tt_link_input #(
      .BUILD(BUILD),
      .LINK (LINK)
  ) u_link (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .link_valid_i       (link_valid_i),
      .link_data_i        (link_data_i),
      .link_parity_i      (link_parity_i),
      .ev_open_i          (ev_open_i),
      .ev_tag_i           (ev_tag_i),
      .evcfg_i            (evcfg_i),
      .xcfg_i             (xcfg),
      .now_i              (now_i),
      .close_valid_o      (close_valid),
      .close_o            (close),
      .raw_valid_o        (raw_valid),
      .raw_o              (raw),
      .proj_valid_o       (proj_valid),
      .proj_o             (proj),
      .edge_valid_o       (edge_valid),
      .edge_word_o        (edge_word),
      .edge_band_o        (edge_band),
      .edge_late_o        (edge_late),
      .edge_deadline_o    (edge_deadline),
      .edge_close_valid_o (edge_close_valid),
      .edge_close_ontime_o(edge_close_ontime),
      .withhold_i         (2'b00),
      .fwd_valid_i        (2'b00),
      .fwd_number_i       ('0),
      .store_rd_i         (store_rd_i),
      .store_rd_data_o    (store_rd_data),
      .count_o            (count)
  );

  // LINK TIMELINE
  // Words and markers reach the attribution stage two cycles after the port. Both timers are
  // counted there, from the cycle an event becomes the oldest open event and from its last word.
  logic [1:0] valid_q;
  logic [1:0] marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], link_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    marker_q <= {marker_q[0], link_data_i[Y_W-1:0] == MARKER_Y};
  end

  // Open events of this link, and the cycles since the oldest became the oldest and since its
  // last word
  logic               word;
  logic               marker;
  logic               head_valid;
  logic [TIMER_W-1:0] timeout;
  logic [TIMER_W-1:0] limit;
  logic [ OPEN_W-1:0] open_q;
  logic [TIMER_W-1:0] age_q;
  logic [TIMER_W-1:0] idle_q;
  logic               idle_word_q;  // the event has had a word

  assign word       = valid_q[1] && !marker_q[1];
  assign marker     = valid_q[1] && marker_q[1];
  assign head_valid = open_q != '0;
  assign timeout    = evcfg_i[u_link.head.cfg_bank].timeout;
  assign limit      = evcfg_i[u_link.head.cfg_bank].event_limit;

  logic [CLOSE_DELAY-1:0] close_valid_q;
  logic                   close_now;

  assign close_now = u_link.close_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= '0;
      age_q         <= '0;
      idle_q        <= '0;
      idle_word_q   <= 1'b0;
      close_valid_q <= '0;
    end else begin
      close_valid_q <= {close_valid_q[CLOSE_DELAY-2:0], close_now};
      open_q        <= open_q + OPEN_W'(ev_open_i) - OPEN_W'(close_now);
      if (!head_valid || close_now) begin
        age_q       <= '0;
        idle_q      <= '0;
        idle_word_q <= 1'b0;
      end else begin
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        if (word) begin
          idle_q      <= '0;
          idle_word_q <= 1'b1;
        end else if (idle_q != '1) begin
          idle_q <= idle_q + 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  // The sequencer opens no more events than the queue holds, and the timer settings of a bank
  // stay put for the run.
  /* verilator lint_off PROCASSINIT */  // the initial value marks the first cycle of the proof
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic [3:0][TIMER_W-1:0] timers;
  logic [3:0][TIMER_W-1:0] timers_q;

  assign timers = {
    evcfg_i[1].timeout, evcfg_i[1].event_limit, evcfg_i[0].timeout, evcfg_i[0].event_limit
  };

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    timers_q     <= timers;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && ev_open_i) begin
      assume (int'(open_q) < DEPTH);
    end
    if (past_valid_q) begin
      assume (timers == timers_q);
    end
  end

  // PROPERTIES
  // The idle count is zero in the event's first cycle as the oldest and in the cycle after a word,
  // so the expiry falls TIMEOUT cycles after the start or after the last word.
  logic [TIMER_W-1:0] idle_bound;
  logic               expired;

  assign idle_bound = idle_word_q ? timeout - 1'b1 : timeout;
  assign expired = limit != '0 && age_q == limit || timeout != '0 && idle_q == idle_bound && !word;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_link.head_valid == head_valid);
      assert (u_link.queue_count == open_q);
      assert (u_link.u_open_events.write_ptr_q - u_link.u_open_events.read_ptr_q
          == POINTER_W'(open_q));

      // The link's own counters against the model, which keeps the proof inductive
      if (head_valid) begin
        assert (u_link.age_q == age_q);
        assert (u_link.idle_q == (idle_q == '1 ? idle_q : idle_q + TIMER_W'(idle_word_q)));
      end

      // An event never outlives either timer
      if (head_valid && limit != '0) begin
        assert (age_q <= limit);
      end
      if (head_valid && timeout != '0) begin
        assert (idle_q <= idle_bound);
      end

      // It closes at its marker or at the expiry, and not before
      if (head_valid) begin
        assert (close_now == (marker || expired));
        if (close_now && !marker) begin
          assert (expired);
        end
      end else begin
        assert (!close_now);
      end

      // The close report follows the close and is flagged as a timeout without a marker
      assert (close_valid == close_valid_q[CLOSE_DELAY-1]);
    end
  end

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (u_link.head_valid == head_valid)
  else $error("open events differ from the link model");

  assert property (u_link.queue_count == open_q && u_link.u_open_events.write_ptr_q
      - u_link.u_open_events.read_ptr_q == POINTER_W'(open_q))
  else $error("open-event queue differs from the link model");

  assert property (head_valid |-> u_link.age_q == age_q
      && u_link.idle_q == (idle_q == '1 ? idle_q : idle_q + TIMER_W'(idle_word_q)))
  else $error("link timers differ from the link model");

  assert property (head_valid && limit != '0 |-> age_q <= limit)
  else $error("event open past its event limit");

  assert property (head_valid && timeout != '0 |-> idle_q <= idle_bound)
  else $error("event open past its inactivity timeout");

  assert property (head_valid |-> close_now == (marker || expired))
  else $error("event closed before its marker or expiry, or not at it");

  assert property (!head_valid |-> !close_now)
  else $error("close with no open event");

  assert property (close_valid == close_valid_q[CLOSE_DELAY-1])
  else $error("close report out of step with the close");
`endif

endmodule
