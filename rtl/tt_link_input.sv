// Input stage of one front-end link.
module tt_link_input
  import tt_pkg::*;
#(
    parameter tt_build_t   BUILD      = TT_BUILD_DEFAULT,
    parameter int unsigned LINK       = 0,
    parameter int unsigned READ_PORTS = MAX_CHANNELS
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Front-end link
    input  logic                                        link_valid_i,
    input  logic           [          31:0]             link_data_i,
    input  logic                                        link_parity_i,
    // Events
    input  logic                                        ev_open_i,
    input  tt_tag_t                                     ev_tag_i,
    input  tt_evcfg_t      [           1:0]             evcfg_i,
    input  tt_xchg_cfg_t   [           1:0]             xcfg_i,
    input  tt_time_t                                    now_i,
    output logic                                        close_valid_o,
    output tt_close_t                                   close_o,
    // Raw words to the multievent buffer
    output logic                                        raw_valid_o,
    output tt_raw_wr_t                                  raw_o,
    // Projected segments to the z-channel selector
    output logic                                        proj_valid_o,
    output tt_proj_t                                    proj_o,
    // Edge words with their band marks ([0] lower, [1] upper) and deadline flag, the deadline
    // pulse and the closes, to the exchange collectors three cycles after the port
    output logic                                        edge_valid_o,
    output logic           [          31:0]             edge_word_o,
    output logic           [           1:0]             edge_band_o,
    output logic                                        edge_late_o,
    output logic                                        edge_deadline_o,
    output logic                                        edge_close_valid_o,
    output logic                                        edge_close_ontime_o,
    // Collector replies per side, one cycle after the edge word
    input  logic           [           1:0]             withhold_i,
    input  logic           [           1:0]             fwd_valid_i,
    input  logic           [           1:0][XIDX_W-1:0] fwd_number_i,
    // Segment store read ports, one per fit pipeline, data one cycle after the address
    input  tt_store_rd_t   [READ_PORTS-1:0]             store_rd_i,
    output tt_stored_seg_t [READ_PORTS-1:0]             store_rd_data_o,
    // Counters
    output tt_link_count_t                              count_o
);

  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned LAYER = LINK / 2;
  localparam logic HALF = LINK % 2 == 1;
  localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned RECEIVED_W = 16;  // width of the marker count field
  localparam logic [COUNT_W-1:0] CAPACITY = COUNT_W'(SEGS);
  // Words are attributed two cycles after the port. The tag of a pretrigger sampled with the word
  // is broadcast one cycle later, so it is in the open-event queue by then.
  localparam tt_time_t INPUT_DELAY = 2;

  // INPUT REGISTER
  logic        in_valid_q;
  logic [31:0] in_data_q;
  logic        in_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= link_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q   <= link_data_i;
    in_parity_q <= link_parity_i;
  end

  // PARITY AND MARKER
  logic        check_valid_q;
  logic [31:0] check_data_q;
  logic        check_parity_error_q;
  logic        check_marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    check_data_q         <= in_data_q;
    check_parity_error_q <= ~^{in_parity_q, in_data_q};
    check_marker_q       <= in_data_q[Y_W-1:0] == MARKER_Y;
  end

  // OPEN EVENTS
  // Tags wait here in pretrigger order. The head is the oldest event this link has not closed.
  logic                                  queue_ready;
  logic                                  head_valid;
  tt_tag_t                               head;
  logic                                  close_now;
  logic      [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_off UNUSEDSIGNAL */  // a link reads few fields of the configuration
  tt_evcfg_t                             head_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  tt_fifo #(
      .T    (tt_tag_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_open_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ev_open_i),
      .push_ready_o(queue_ready),
      .push_data_i (ev_tag_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (close_now),
      .pop_data_o  (head),
      .count_o     (queue_count)
  );

  assign head_cfg = evcfg_i[head.cfg_bank];

  // ATTRIBUTION
  logic     [RECEIVED_W-1:0] received_q;  // words of the head event, saturating
  logic     [   COUNT_W-1:0] accepted_q;  // next segment index
  logic                      parity_seen_q;
  logic                      capacity_seen_q;
  logic     [   TIMER_W-1:0] idle_q;
  logic     [   TIMER_W-1:0] age_q;

  logic                      enabled;
  logic                      word;
  logic                      marker;
  logic                      take_word;
  logic                      accept;
  logic                      over_capacity;
  logic                      idle_expired;
  logic                      age_expired;
  logic                      framing_error;
  tt_time_t                  stamp;
  logic     [   COUNT_W-1:0] accepted_next;
  logic                      parity_next;
  logic                      capacity_next;

  assign enabled = head_cfg.link_enable[LINK];
  assign word = check_valid_q && !check_marker_q;
  assign marker = check_valid_q && check_marker_q;
  assign take_word = head_valid && word;
  assign over_capacity = accepted_q == CAPACITY;
  assign accept = take_word && enabled && !over_capacity;
  assign stamp = now_i - INPUT_DELAY;

  // A marker in an expiry cycle wins and closes without the timeout flag. A word in the cycle the
  // event limit expires is still taken by the event.
  assign idle_expired = head_cfg.timeout != '0 && idle_q == head_cfg.timeout && !word;
  assign age_expired = head_cfg.event_limit != '0 && age_q == head_cfg.event_limit;
  assign close_now = head_valid && (marker || idle_expired || age_expired);
  assign framing_error = marker && check_data_q[31:16] != received_q;

  assign accepted_next = accept ? accepted_q + 1'b1 : accepted_q;
  assign parity_next = parity_seen_q || (take_word && check_parity_error_q);
  assign capacity_next = capacity_seen_q || (take_word && enabled && over_capacity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q      <= '0;
      accepted_q      <= '0;
      parity_seen_q   <= 1'b0;
      capacity_seen_q <= 1'b0;
      idle_q          <= '0;
      age_q           <= '0;
    end else if (!head_valid || close_now) begin
      received_q      <= '0;
      accepted_q      <= '0;
      parity_seen_q   <= 1'b0;
      capacity_seen_q <= 1'b0;
      idle_q          <= '0;
      age_q           <= '0;
    end else begin
      if (take_word && received_q != '1) begin
        received_q <= received_q + 1'b1;
      end
      accepted_q      <= accepted_next;
      parity_seen_q   <= parity_next;
      capacity_seen_q <= capacity_next;
      if (take_word) begin
        idle_q <= TIMER_W'(1);
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // DEADLINE
  // The counter is loaded at the processed ev_open, one cycle after the pretrigger, so it reaches
  // zero in the check-stage cycle of the word that was at the port in the deadline cycle. One
  // counter serves the link, because the next processed event opens only after every enabled link
  // has closed the previous one.
  /* verilator lint_off UNUSEDSIGNAL */  // a link reads the band limits of its layer
  tt_xchg_cfg_t               head_xcfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       xchg_open;
  logic         [TIMER_W-1:0] deadline_count_q;
  logic                       deadline_past_q;  // the deadline cycle is behind the check stage
  logic                       deadline_wait_q;  // enabled here and not closed yet
  logic         [ QIDX_W-1:0] deadline_qidx_q;
  logic                       deadline_reached;
  logic                       deadline_pulse;
  logic                       close_ontime;

  assign head_xcfg = xcfg_i[head.cfg_bank];
  assign xchg_open = ev_open_i && ev_tag_i.processed;
  assign deadline_reached = deadline_past_q || deadline_count_q == '0;
  assign deadline_pulse = deadline_wait_q && !deadline_past_q && deadline_count_q == '0;

  // A marker in the deadline cycle closes in time, a timer that expires in it does not.
  assign close_ontime = marker ? !deadline_past_q : !deadline_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_count_q <= '0;
      deadline_past_q  <= 1'b1;
      deadline_wait_q  <= 1'b0;
      deadline_qidx_q  <= '0;
    end else if (xchg_open) begin
      deadline_count_q <= xcfg_i[ev_tag_i.cfg_bank].deadline;
      deadline_past_q  <= 1'b0;
      deadline_wait_q  <= evcfg_i[ev_tag_i.cfg_bank].link_enable[LINK];
      deadline_qidx_q  <= ev_tag_i.qidx;
    end else begin
      if (deadline_count_q == '0) begin
        deadline_past_q <= 1'b1;
      end else begin
        deadline_count_q <= deadline_count_q - 1'b1;
      end
      if (close_now && head.qidx == deadline_qidx_q) begin
        deadline_wait_q <= 1'b0;
      end
    end
  end

  // RAW WORDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_o <= 1'b0;
    end else begin
      raw_valid_o <= accept && head.slot_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    raw_o.slot  <= head.slot;
    raw_o.index <= accepted_q[INDEX_W-1:0];
    raw_o.word  <= check_data_q;
  end

  // SEGMENT STORE
  tt_seg_t                                segment;
  logic                                   store_write_q;
  logic                                   store_bank_q;
  logic           [INDEX_W-1:0]           store_index_q;
  tt_stored_seg_t                         store_data_q;
  tt_stored_seg_t [        1:0][SEGS-1:0] store_q;

  assign segment = tt_seg_t'(check_data_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_write_q <= 1'b0;
    end else begin
      store_write_q <= accept && head.processed;
    end
  end

  always_ff @(posedge clk_i) begin
    store_bank_q        <= head.be_bank;
    store_index_q       <= accepted_q[INDEX_W-1:0];
    store_data_q.y      <= segment.y;
    store_data_q.padrow <= segment.padrow;
    store_data_q.pid    <= segment.pid;
  end

  always_ff @(posedge clk_i) begin
    if (store_write_q) begin
      store_q[store_bank_q][store_index_q] <= store_data_q;
    end
  end

  // An AND-OR select keeps reads of unused indices at zero when SEGS is not a power of two.
  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    tt_stored_seg_t read_data;

    always_comb begin
      read_data = '0;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned index = 0; index < SEGS; index++) begin
          if (store_rd_i[port].be_bank == bank[0]
              && store_rd_i[port].index == INDEX_W'(index)) begin
            read_data |= store_q[bank][index];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      store_rd_data_o[port] <= read_data;
    end
  end

  // PROJECTION
  // Parity-error words keep their index but are left out of tracking.
  logic                       mult_valid_q;
  logic signed [     Y_W-1:0] mult_y_q;
  logic signed [  DEFL_W-1:0] mult_defl_q;
  logic        [PADROW_W-1:0] mult_padrow_q;
  logic        [ INDEX_W-1:0] mult_index_q;
  logic        [   PID_W-1:0] mult_pid_q;
  logic signed [ CONST_W-1:0] mult_yproj_c_q;
  logic signed [ CONST_W-1:0] mult_alpha_c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mult_valid_q <= 1'b0;
    end else begin
      mult_valid_q <= accept && head.processed && !check_parity_error_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mult_y_q       <= segment.y;
    mult_defl_q    <= segment.defl;
    mult_padrow_q  <= segment.padrow;
    mult_pid_q     <= segment.pid;
    mult_index_q   <= accepted_q[INDEX_W-1:0];
    mult_yproj_c_q <= head_cfg.yproj_c[LAYER];
    mult_alpha_c_q <= head_cfg.alpha_c[LAYER];
  end

  typedef struct packed {
    logic [PADROW_W-1:0] padrow;
    logic [INDEX_W-1:0]  index;
  } proj_tag_t;

  proj_tag_t                     mult_tag;
  logic signed [   PROJ_Y_W-1:0] local_y;
  logic signed [PROJ_DEFL_W-1:0] local_defl;
  logic                          projection_valid;
  proj_tag_t                     proj_tag;

  assign mult_tag.padrow = mult_padrow_q;
  assign mult_tag.index = mult_index_q;

  // Sign-extended to the width of an import
  assign local_y = PROJ_Y_W'(mult_y_q);
  assign local_defl = PROJ_DEFL_W'(mult_defl_q);

  tt_projection #(
      .T(proj_tag_t)
  ) u_projection (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seg_valid_i (mult_valid_q),
      .seg_y_i     (local_y),
      .seg_defl_i  (local_defl),
      .seg_tag_i   (mult_tag),
      .yproj_c_i   (mult_yproj_c_q),
      .alpha_c_i   (mult_alpha_c_q),
      .proj_valid_o(projection_valid),
      .proj_yproj_o(proj_o.yproj),
      .proj_alpha_o(proj_o.alpha),
      .proj_tag_o  (proj_tag)
  );

  assign proj_o.source = HALF ? SOURCE_HALF1 : SOURCE_HALF0;
  assign proj_o.index  = proj_tag.index;
  assign proj_o.padrow = proj_tag.padrow;

  // EDGE WORDS
  logic signed [Y_W:0] edge_y;  // at the width of the band limits
  logic                edge_lower;
  logic                edge_upper;

  assign edge_y = (Y_W + 1)'($signed(segment.y));
  assign edge_lower = edge_y[Y_W] && edge_y <= $signed(head_xcfg.edge_lo[LAYER]);
  assign edge_upper = !edge_y[Y_W] && edge_y >= $signed(head_xcfg.edge_hi[LAYER]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_deadline_o <= 1'b0;
    end else begin
      edge_deadline_o <= deadline_pulse;
    end
  end

  always_ff @(posedge clk_i) begin
    edge_band_o <= {edge_upper, edge_lower};
    edge_late_o <= deadline_reached;
  end

  assign edge_valid_o = mult_valid_q;
  assign edge_word_o  = {mult_pid_q, mult_padrow_q, mult_defl_q, mult_y_q};

  // COLLECTOR REPLY
  // The link keeps its own valid beside the second projection stage, so a withheld word is
  // cleared before the output register.
  logic                      track_valid_q;
  tt_fwd_side_e              fwd_side;
  logic         [XIDX_W-1:0] fwd_number;

  always_comb begin
    fwd_side   = FWD_NONE;
    fwd_number = '0;
    if (fwd_valid_i[0]) begin
      fwd_side   = FWD_LOWER;
      fwd_number = fwd_number_i[0];
    end else if (fwd_valid_i[1]) begin
      fwd_side   = FWD_UPPER;
      fwd_number = fwd_number_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= 1'b0;
      proj_valid_o  <= 1'b0;
    end else begin
      track_valid_q <= mult_valid_q;
      proj_valid_o  <= track_valid_q && withhold_i == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    proj_o.fwd.side   <= fwd_side;
    proj_o.fwd.number <= fwd_number;
  end

  // CLOSE
  // The close travels with the projection pipeline so that it never overtakes the last word.
  tt_close_t       close;
  logic      [2:0] close_valid_q;
  tt_close_t [1:0] close_q;

  always_comb begin
    close              = '0;
    close.qidx         = head.qidx;
    close.slot_valid   = head.slot_valid;
    close.slot         = head.slot;
    close.count        = accepted_next;
    close.err.timeout  = !marker;
    close.err.framing  = framing_error;
    close.err.parity   = parity_next;
    close.err.capacity = capacity_next;
    close.last_time    = stamp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= '0;
    end else begin
      close_valid_q <= {close_valid_q[1:0], close_now};
    end
  end

  always_ff @(posedge clk_i) begin
    close_q             <= {close_q[0], close};
    close_o             <= close_q[1];
    edge_close_ontime_o <= close_ontime;
  end

  assign close_valid_o      = close_valid_q[2];
  assign edge_close_valid_o = close_valid_q[0];

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else begin
      count_o.words    <= word;
      count_o.parity   <= check_valid_q && check_parity_error_q;
      count_o.framing  <= close_now && framing_error;
      count_o.stray    <= check_valid_q && !head_valid;
      count_o.capacity <= take_word && enabled && over_capacity;
      count_o.timeout  <= close_now && !marker;
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (ev_open_i |-> queue_ready)
  else $error("link %0d: open-event queue overflow", LINK);

  assert property (head_valid == (queue_count != '0))
  else $error("link %0d: head valid disagrees with the queue count", LINK);

  assert property (accepted_q <= CAPACITY)
  else $error("link %0d: segment index past capacity", LINK);

  assert property (raw_valid_o |-> int'(raw_o.index) < SEGS)
  else $error("link %0d: raw word index out of range", LINK);

  assert property (proj_valid_o |-> int'(proj_o.index) < SEGS)
  else $error("link %0d: projected index out of range", LINK);

  assert property (close_valid_o |-> int'(close_o.count) <= SEGS)
  else $error("link %0d: close count above capacity", LINK);

  assert property (!$isunknown({close_valid_o, raw_valid_o, proj_valid_o}))
  else $error("link %0d: unknown valid", LINK);

  assert property (proj_valid_o |-> projection_valid)
  else $error("link %0d: projected segment without its projection", LINK);

  assert property ($onehot0({withhold_i, fwd_valid_i}))
  else $error("link %0d: more than one collector reply for a word", LINK);

  assert property (withhold_i != '0 || fwd_valid_i != '0 |-> track_valid_q)
  else $error("link %0d: collector reply without an edge word", LINK);

  assert property (!$isunknown({edge_valid_o, edge_deadline_o, edge_close_valid_o}))
  else $error("link %0d: unknown edge valid", LINK);

endmodule
