// Exchange collector of one side, which sends the edge words of every layer to the neighbour.
module tt_xchg_out
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD    = TT_BUILD_DEFAULT,
    parameter  logic        SIDE     = 1'b0,              // 0 lower, 1 upper neighbour
    localparam int unsigned LAYERS   = BUILD.layers,
    localparam int unsigned LINKS    = 2 * BUILD.layers,
    localparam int unsigned NUMBER_W = 4,                 // forwarding number
    localparam int unsigned INCR_W   = $clog2(LINKS + 1)  // counter increment per cycle
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Opened events from the sequencer, in event order, the cycle after the pretrigger
    input  logic                             ev_open_i,
    input  logic [EVNUM_W-1:0]               ev_evnum_i,
    input  logic                             ev_processed_i,
    input  logic                             ev_cfg_bank_i,
    // Settings of both configuration banks, of which the open takes those of the event's bank
    input  logic [        1:0]               ev_enable_i,        // this side's output enabled
    input  logic [        1:0][ CFGID_W-1:0] ev_cfg_id_i,
    input  logic [        1:0][   LINKS-1:0] ev_link_enable_i,
    // Edge words from the link inputs, three cycles after the port
    input  logic [  LINKS-1:0]               edge_valid_i,
    input  logic [  LINKS-1:0][        31:0] edge_word_i,
    input  logic [  LINKS-1:0]               edge_band_i,        // in this side's band
    input  logic [  LINKS-1:0]               edge_late_i,        // after the deadline
    input  logic [  LINKS-1:0]               edge_deadline_i,    // deadline, three cycles late
    // Closes of every event by every link in event order, three cycles after the closing cycle
    input  logic [  LINKS-1:0]               close_valid_i,
    input  logic [  LINKS-1:0]               close_ontime_i,     // closed by the deadline
    // Withhold or forwarding number back to the link inputs, one cycle after the edge word
    output logic [  LINKS-1:0]               withhold_o,
    output logic [  LINKS-1:0]               fwd_valid_o,
    output logic [  LINKS-1:0][NUMBER_W-1:0] fwd_number_o,
    // Lanes to the neighbour, one per layer
    output logic [ LAYERS-1:0]               xout_valid_o,
    output logic [ LAYERS-1:0][        31:0] xout_data_o,
    output logic [ LAYERS-1:0]               xout_half_o,
    output logic [ LAYERS-1:0]               xout_parity_o,
    // Output status to the sequencer, one pulse per opened event in event order
    output logic                             xout_done_o,
    output logic [        1:0]               xout_status_o,      // [0] past EDGE_SEGS, [1] deadline
    // Counter increments of this side (data beats sent, left out past EDGE_SEGS, after deadline)
    output logic [ INCR_W-1:0]               count_sent_o,
    output logic [ INCR_W-1:0]               count_truncated_o,
    output logic [ INCR_W-1:0]               count_late_o
);

  localparam int unsigned EDGE_SEGS = tt_edge_segs(BUILD);
  localparam int unsigned DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned BANK_DEPTH = EDGE_SEGS + 1;  // two banks hold 2 * EDGE_SEGS + 2 beats
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam logic [NUMBER_W-1:0] CAPACITY = NUMBER_W'(EDGE_SEGS);

  typedef logic [PTR_W:0] ptr_t;  // list index with a wrap bit

  typedef enum logic [1:0] {
    LANE_HEADER = 2'd0,  // between exchange events
    LANE_DATA   = 2'd1,  // data and marker of a processed event from the lane FIFO
    LANE_MARKER = 2'd2   // marker of an event without data
  } lane_state_e;

  function automatic ptr_t next_ptr(ptr_t ptr);
    if (ptr[PTR_W-1:0] == PTR_W'(DEPTH - 1)) begin
      return {~ptr[PTR_W], {PTR_W{1'b0}}};
    end
    return ptr + 1'b1;
  endfunction

  function automatic logic [PTR_W-1:0] next_index(logic [PTR_W-1:0] index);
    return index == PTR_W'(DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  function automatic tt_xchg_beat_t make_beat(logic [31:0] word, logic half);
    tt_xchg_beat_t beat;
    beat.word   = word;
    beat.half   = half;
    beat.parity = ~^{half, word};
    return beat;
  endfunction

  function automatic logic [31:0] header_word(logic [EVNUM_W-1:0] evnum);
    tt_xchg_header_t header;
    header          = '0;
    header.evnum_hi = evnum[23:12];
    header.control  = 1'b1;
    header.evnum_lo = evnum[11:0];
    return header;
  endfunction

  function automatic logic [31:0] marker_word(logic not_processed, logic disabled, logic truncated,
                                              logic deadline, logic [CFGID_W-1:0] cfg_id,
                                              logic [NUMBER_W-1:0] count);
    tt_xchg_marker_t marker;
    marker               = '0;
    marker.kind          = 1'b1;
    marker.not_processed = not_processed;
    marker.disabled      = disabled;
    marker.truncated     = truncated;
    marker.deadline      = deadline;
    marker.cfg_id        = cfg_id;
    marker.control       = 1'b1;
    marker.count         = 8'(count);
    return marker;
  endfunction

  // SETTINGS OF THE OPENED EVENT
  logic               ev_enable;
  logic [CFGID_W-1:0] ev_cfg_id;
  logic [  LINKS-1:0] ev_link_enable;

  assign ev_enable      = ev_enable_i[ev_cfg_bank_i];
  assign ev_cfg_id      = ev_cfg_id_i[ev_cfg_bank_i];
  assign ev_link_enable = ev_link_enable_i[ev_cfg_bank_i];

  // EVENT LIST
  ptr_t               tail_q;
  ptr_t               head_q;
  logic [  PTR_W-1:0] tail_index;
  logic [  PTR_W-1:0] head_index;
  logic [EVNUM_W-1:0] evnum_q         [DEPTH];
  logic [CFGID_W-1:0] cfg_id_q        [DEPTH];
  logic [  DEPTH-1:0] header_parity_q;
  logic [  DEPTH-1:0] processed_q;
  logic [  DEPTH-1:0] enable_q;
  logic [  LINKS-1:0] closed_q        [DEPTH];
  logic [        1:0] status_q        [DEPTH];
  logic [  PTR_W-1:0] close_ptr_q     [LINKS];
  logic               list_full;
  logic               retire;

  assign tail_index = tail_q[PTR_W-1:0];
  assign head_index = head_q[PTR_W-1:0];
  assign list_full  = tail_q == {~head_q[PTR_W], head_q[PTR_W-1:0]};

  always_ff @(posedge clk_i) begin
    if (ev_open_i) begin
      evnum_q[tail_index]         <= ev_evnum_i;
      cfg_id_q[tail_index]        <= ev_cfg_id;
      header_parity_q[tail_index] <= ~^header_word(ev_evnum_i);
      processed_q[tail_index]     <= ev_processed_i;
      enable_q[tail_index]        <= ev_enable;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
    end else begin
      if (ev_open_i) begin
        tail_q <= next_ptr(tail_q);
      end
      if (retire) begin
        head_q <= next_ptr(head_q);
      end
    end
  end

  // LINK CLOSES
  // Every link closes every event in order, so one pointer per link finds the entry.
  for (genvar link = 0; link < LINKS; link++) begin : g_close_ptr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        close_ptr_q[link] <= '0;
      end else if (close_valid_i[link]) begin
        close_ptr_q[link] <= next_index(close_ptr_q[link]);
      end
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_closed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q[entry] <= '0;
      end else if (ev_open_i && tail_index == PTR_W'(entry)) begin
        closed_q[entry] <= ~ev_link_enable;
      end else begin
        for (int unsigned link = 0; link < LINKS; link++) begin
          if (close_valid_i[link] && close_ptr_q[link] == PTR_W'(entry)) begin
            closed_q[entry][link] <= 1'b1;
          end
        end
      end
    end
  end

  // COLLECTOR
  // One processed event with the output enabled collects edge words at a time.
  logic                             cur_valid_q;
  logic [  PTR_W-1:0]               cur_index_q;
  logic                             cur_deadline_q;  // deadline pulse seen
  logic [CFGID_W-1:0]               cur_cfg_id_q;
  logic                             cur_closed_at_deadline_q;
  logic [  LINKS-1:0]               cur_enable_q;
  logic [  LINKS-1:0]               cur_closed_q;
  logic                             cur_late_close_q;  // an enabled link closed late
  logic                             cur_marker_q;  // marker queued
  logic [ LAYERS-1:0][NUMBER_W-1:0] cur_count_q;
  logic [ LAYERS-1:0]               cur_truncated_q;

  logic                             cur_open;
  logic [  LINKS-1:0]               close_hit;
  logic                             closed_all;
  logic                             late_close;
  logic                             closed_on_time;
  logic                             marker_now;
  logic                             closed_at_deadline;
  logic                             cur_done;

  assign cur_open = ev_open_i && ev_processed_i && ev_enable;

  // The pointer compare is done a cycle early, to keep it off the path from the close inputs.
  logic [LINKS-1:0] close_match_q;
  logic [PTR_W-1:0] cur_index_next;

  assign cur_index_next = cur_open ? tail_index : cur_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_match_q <= '0;
    end else begin
      for (int unsigned link = 0; link < LINKS; link++) begin
        close_match_q[link] <= (close_valid_i[link] ? next_index(close_ptr_q[link]) :
                                close_ptr_q[link]) == cur_index_next;
      end
    end
  end

  assign close_hit = close_valid_i & close_match_q;

  // The marker is decided a cycle after the closes and the deadline pulse, so that the edge words
  // of a link that closes by its timer, which arrive with the close, still go ahead of it.
  assign closed_all = &cur_closed_q;
  assign late_close = cur_late_close_q || |(close_hit & cur_enable_q & ~close_ontime_i);
  assign closed_on_time = closed_all && !cur_late_close_q;
  assign marker_now = cur_valid_q && !cur_marker_q && (closed_all || cur_deadline_q);
  assign cur_done = cur_valid_q && closed_all;

  // The marker can leave in the cycle of the last close, so the status takes its flag from the
  // marker as well as from the register.
  assign closed_at_deadline = cur_closed_at_deadline_q || (marker_now && !closed_on_time);

  // EDGE WORDS
  // A word that meets the marker in its cycle is after the deadline, because the marker leaves
  // early only once every enabled link has closed.
  logic          [ LINKS-1:0]               candidate;
  logic          [ LINKS-1:0]               late;
  logic          [ LINKS-1:0]               forward;
  logic          [ LINKS-1:0]               cut;
  logic          [ LINKS-1:0][NUMBER_W-1:0] number;
  logic          [LAYERS-1:0][NUMBER_W-1:0] count_next;
  logic          [LAYERS-1:0]               first_valid;
  logic          [LAYERS-1:0]               second_valid;
  tt_xchg_beat_t [LAYERS-1:0]               first_beat;
  tt_xchg_beat_t [LAYERS-1:0]               second_beat;

  always_comb begin
    for (int unsigned link = 0; link < LINKS; link++) begin
      candidate[link] = cur_valid_q && edge_valid_i[link] && edge_band_i[link];
      late[link] = candidate[link] && (edge_late_i[link] || cur_marker_q || marker_now);
    end

    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      number[2*layer] = cur_count_q[layer];
      forward[2*layer] = candidate[2*layer] && !late[2*layer] && cur_count_q[layer] < CAPACITY;
      number[2*layer+1] = cur_count_q[layer] + NUMBER_W'(forward[2*layer]);
      forward[2*layer+1] = candidate[2*layer+1] && !late[2*layer+1] && number[2*layer+1] < CAPACITY;
      count_next[layer] = number[2*layer+1] + NUMBER_W'(forward[2*layer+1]);
    end

    cut = candidate & ~late & ~forward;
  end

  // Beats into the lane FIFO, in port order, the marker alone
  always_comb begin
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      first_valid[layer] = marker_now || forward[2*layer] || forward[2*layer+1];
      second_valid[layer] = forward[2*layer] && forward[2*layer+1];
      second_beat[layer] =
          make_beat({edge_word_i[2*layer+1][31:13], 1'b0, edge_word_i[2*layer+1][11:0]}, 1'b1);
      if (marker_now) begin
        first_beat[layer] = make_beat(
          marker_word(
            1'b0, 1'b0, cur_truncated_q[layer], !closed_on_time, cur_cfg_id_q, cur_count_q[layer]
          ),
          1'b0
        );
      end else if (forward[2*layer]) begin
        first_beat[layer] =
            make_beat({edge_word_i[2*layer][31:13], 1'b0, edge_word_i[2*layer][11:0]}, 1'b0);
      end else begin
        first_beat[layer] = second_beat[layer];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q              <= 1'b0;
      cur_index_q              <= '0;
      cur_deadline_q           <= 1'b0;
      cur_cfg_id_q             <= '0;
      cur_closed_at_deadline_q <= 1'b0;
      cur_enable_q             <= '0;
      cur_closed_q             <= '0;
      cur_late_close_q         <= 1'b0;
      cur_marker_q             <= 1'b0;
      cur_count_q              <= '0;
      cur_truncated_q          <= '0;
    end else if (cur_open) begin
      cur_valid_q              <= 1'b1;
      cur_index_q              <= cur_index_next;
      cur_deadline_q           <= 1'b0;
      cur_cfg_id_q             <= ev_cfg_id;
      cur_closed_at_deadline_q <= 1'b0;
      cur_enable_q             <= ev_link_enable;
      cur_closed_q             <= ~ev_link_enable;
      cur_late_close_q         <= 1'b0;
      cur_marker_q             <= 1'b0;
      cur_count_q              <= '0;
      cur_truncated_q          <= '0;
    end else if (cur_valid_q) begin
      cur_deadline_q           <= cur_deadline_q || |edge_deadline_i;
      cur_closed_at_deadline_q <= closed_at_deadline;
      if (cur_done) begin
        cur_valid_q <= 1'b0;
      end
      cur_closed_q     <= cur_closed_q | close_hit;
      cur_late_close_q <= late_close;
      cur_marker_q     <= cur_marker_q || marker_now;
      cur_count_q      <= count_next;
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        cur_truncated_q[layer] <= cur_truncated_q[layer] || cut[2*layer] || cut[2*layer+1];
      end
    end
  end

  // Output status, final once every enabled link has closed
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_status
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[entry] <= '0;
      end else if (ev_open_i && tail_index == PTR_W'(entry)) begin
        status_q[entry] <= '0;
      end else if (cur_done && cur_index_q == PTR_W'(entry)) begin
        status_q[entry] <= {closed_at_deadline, |cur_truncated_q};
      end
    end
  end

  // LINK REPLY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withhold_o  <= '0;
      fwd_valid_o <= '0;
    end else begin
      withhold_o  <= late | cut;
      fwd_valid_o <= forward;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_number_o <= number;
  end

  // LANE FIFOS
  // Two flop FIFOs per lane take alternate beats, so a lane accepts two words per cycle.
  logic          [LAYERS-1:0]      push_first_q;
  logic          [LAYERS-1:0]      push_second_q;
  tt_xchg_beat_t [LAYERS-1:0]      push_first_beat_q;
  tt_xchg_beat_t [LAYERS-1:0]      push_second_beat_q;
  logic          [LAYERS-1:0]      write_bank_q;
  logic          [LAYERS-1:0]      read_bank_q;
  logic          [LAYERS-1:0][1:0] bank_push_valid;
  logic          [LAYERS-1:0][1:0] bank_push_ready;
  tt_xchg_beat_t [LAYERS-1:0][1:0] bank_push_beat;
  logic          [LAYERS-1:0][1:0] bank_pop_valid;
  logic          [LAYERS-1:0][1:0] bank_pop_ready;
  tt_xchg_beat_t [LAYERS-1:0][1:0] bank_pop_beat;
  logic          [LAYERS-1:0]      fifo_valid;
  tt_xchg_beat_t [LAYERS-1:0]      fifo_beat;
  logic          [LAYERS-1:0]      fifo_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_first_q  <= '0;
      push_second_q <= '0;
    end else begin
      push_first_q  <= first_valid;
      push_second_q <= second_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    push_first_beat_q  <= first_beat;
    push_second_beat_q <= second_beat;
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_lane_fifo
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      /* verilator lint_off UNUSEDSIGNAL */  // the lane uses the handshake only
      logic [BANK_COUNT_W-1:0] bank_count;
      /* verilator lint_on UNUSEDSIGNAL */

      assign bank_push_valid[layer][bank] = write_bank_q[layer] == 1'(bank)
          ? push_first_q[layer] : push_second_q[layer];
      assign bank_push_beat[layer][bank] = write_bank_q[layer] == 1'(bank)
          ? push_first_beat_q[layer] : push_second_beat_q[layer];
      assign bank_pop_ready[layer][bank] = fifo_pop[layer] && read_bank_q[layer] == 1'(bank);

      tt_fifo #(
          .T    (tt_xchg_beat_t),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(bank_push_valid[layer][bank]),
          .push_ready_o(bank_push_ready[layer][bank]),
          .push_data_i (bank_push_beat[layer][bank]),
          .pop_valid_o (bank_pop_valid[layer][bank]),
          .pop_ready_i (bank_pop_ready[layer][bank]),
          .pop_data_o  (bank_pop_beat[layer][bank]),
          .count_o     (bank_count)
      );
    end

    assign fifo_valid[layer] = bank_pop_valid[layer][read_bank_q[layer]];
    assign fifo_beat[layer]  = bank_pop_beat[layer][read_bank_q[layer]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_bank_q[layer] <= 1'b0;
        read_bank_q[layer]  <= 1'b0;
      end else begin
        if (push_first_q[layer] && !push_second_q[layer]) begin
          write_bank_q[layer] <= ~write_bank_q[layer];
        end
        if (fifo_pop[layer]) begin
          read_bank_q[layer] <= ~read_bank_q[layer];
        end
      end
    end
  end

  // LANE SENDERS
  // Each lane walks the list on its own, because processed events hold lanes for different times.
  ptr_t          [LAYERS-1:0] lane_ptr_q;
  lane_state_e   [LAYERS-1:0] lane_state_q;
  logic          [LAYERS-1:0] lane_send;
  tt_xchg_beat_t [LAYERS-1:0] lane_beat;
  logic          [LAYERS-1:0] lane_past;
  logic          [LAYERS-1:0] lane_data_beat;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_lane
    logic                    entry_valid;
    logic        [PTR_W-1:0] entry;
    logic                    active;
    logic                    advance;
    lane_state_e             state_next;

    assign entry            = lane_ptr_q[layer][PTR_W-1:0];
    assign entry_valid      = lane_ptr_q[layer] != tail_q;
    assign active           = processed_q[entry] && enable_q[entry];
    assign lane_past[layer] = lane_ptr_q[layer] != head_q;

    always_comb begin
      lane_send[layer] = 1'b0;
      lane_beat[layer] = '0;
      fifo_pop[layer]  = 1'b0;
      advance          = 1'b0;
      state_next       = lane_state_q[layer];
      unique case (lane_state_q[layer])
        LANE_HEADER: begin
          if (entry_valid) begin
            lane_send[layer]        = 1'b1;
            lane_beat[layer].word   = header_word(evnum_q[entry]);
            lane_beat[layer].parity = header_parity_q[entry];
            state_next              = active ? LANE_DATA : LANE_MARKER;
          end
        end
        LANE_MARKER: begin
          lane_send[layer] = 1'b1;
          lane_beat[layer] = make_beat(
            marker_word(
              !processed_q[entry], !enable_q[entry], 1'b0, 1'b0, cfg_id_q[entry], '0
            ),
            1'b0
          );
          advance = 1'b1;
          state_next = LANE_HEADER;
        end
        LANE_DATA: begin
          if (fifo_valid[layer]) begin
            lane_send[layer] = 1'b1;
            lane_beat[layer] = fifo_beat[layer];
            fifo_pop[layer]  = 1'b1;
            if (fifo_beat[layer].word[XCHG_CONTROL_BIT]) begin
              advance    = 1'b1;
              state_next = LANE_HEADER;
            end
          end
        end
        default: state_next = LANE_HEADER;
      endcase
    end

    assign lane_data_beat[layer] = lane_send[layer] && lane_state_q[layer] == LANE_DATA
        && !fifo_beat[layer].word[XCHG_CONTROL_BIT];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_ptr_q[layer]   <= '0;
        lane_state_q[layer] <= LANE_HEADER;
        xout_valid_o[layer] <= 1'b0;
      end else begin
        if (advance) begin
          lane_ptr_q[layer] <= next_ptr(lane_ptr_q[layer]);
        end
        lane_state_q[layer] <= state_next;
        xout_valid_o[layer] <= lane_send[layer];
      end
    end

    always_ff @(posedge clk_i) begin
      xout_data_o[layer]   <= lane_beat[layer].word;
      xout_half_o[layer]   <= lane_beat[layer].half;
      xout_parity_o[layer] <= lane_beat[layer].parity;
    end
  end

  // DONE
  // An entry retires once every lane has sent its marker and every enabled link has closed it, and
  // a collecting event only after its final status is written.
  assign retire = head_q != tail_q && &lane_past && &closed_q[head_index]
      && !(cur_valid_q && cur_index_q == head_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xout_done_o   <= 1'b0;
      xout_status_o <= '0;
    end else begin
      xout_done_o   <= retire;
      xout_status_o <= retire ? status_q[head_index] : '0;
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_sent_o      <= '0;
      count_truncated_o <= '0;
      count_late_o      <= '0;
    end else begin
      count_sent_o      <= INCR_W'($countones(lane_data_beat));
      count_truncated_o <= INCR_W'($countones(cut));
      count_late_o      <= INCR_W'($countones(late));
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (ev_open_i |-> !list_full)
  else $error("xchg_out %0d: event list overflow", SIDE);

  assert property (cur_open |-> !cur_valid_q || cur_done)
  else $error("xchg_out %0d: processed event opened while another collects", SIDE);

  assert property (cur_done |-> candidate == '0)
  else $error("xchg_out %0d: edge word after every enabled link closed", SIDE);

  assert property (marker_now |-> forward == '0)
  else $error("xchg_out %0d: data beat in the marker cycle", SIDE);

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_fifo_check
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assert property (bank_push_valid[layer][bank] |-> bank_push_ready[layer][bank])
      else $error("xchg_out %0d: lane %0d FIFO overflow", SIDE, layer);
    end

    assert property (lane_state_q[layer] != LANE_MARKER || lane_ptr_q[layer] != tail_q)
    else $error("xchg_out %0d: lane %0d marker without an entry", SIDE, layer);
  end

`ifndef SYNTHESIS
  // Deadline flag of the marker queued for each entry
  logic [DEPTH-1:0] marker_deadline_q;
  logic [PTR_W-1:0] done_index_q;

  always_ff @(posedge clk_i) begin
    if (ev_open_i) begin
      marker_deadline_q[tail_index] <= 1'b0;
    end
    if (marker_now) begin
      marker_deadline_q[cur_index_q] <= !closed_on_time;
    end
    done_index_q <= head_index;
  end

  assert property (xout_done_o |-> xout_status_o[1] == marker_deadline_q[done_index_q])
  else $error("xchg_out %0d: status +6 differs from the deadline flag of the marker", SIDE);

  // Lane order and beat count against a shadow of each lane
  logic [LAYERS-1:0] in_event_q;
  int unsigned data_beats_q[LAYERS];
  int unsigned outstanding_q;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_lane_check
    logic             is_control;
    logic             is_marker;
    logic [PTR_W-1:0] beat_entry_q;  // entry of the beat on the lane

    assign is_control = xout_data_o[layer][XCHG_CONTROL_BIT];
    assign is_marker  = is_control && xout_data_o[layer][31];

    always_ff @(posedge clk_i) begin
      beat_entry_q <= lane_ptr_q[layer][PTR_W-1:0];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_event_q[layer]   <= 1'b0;
        data_beats_q[layer] <= 0;
      end else if (xout_valid_o[layer]) begin
        in_event_q[layer]   <= !is_marker;
        data_beats_q[layer] <= is_control ? 0 : data_beats_q[layer] + 1;
      end
    end

    assert property (xout_valid_o[layer] && is_control && !is_marker |-> !in_event_q[layer])
    else $error("xchg_out %0d: lane %0d header inside an exchange event", SIDE, layer);

    assert property (xout_valid_o[layer] && !is_marker |-> is_control || in_event_q[layer])
    else $error("xchg_out %0d: lane %0d data beat outside an exchange event", SIDE, layer);

    assert property (xout_valid_o[layer] && is_marker |-> in_event_q[layer])
    else $error("xchg_out %0d: lane %0d marker without a header", SIDE, layer);

    assert property (xout_valid_o[layer] && !is_control |-> data_beats_q[layer] < EDGE_SEGS)
    else $error("xchg_out %0d: lane %0d more than EDGE_SEGS data beats", SIDE, layer);

    assert property (xout_valid_o[layer] && is_marker
        |-> int'(xout_data_o[layer][7:0]) == data_beats_q[layer])
    else $error("xchg_out %0d: lane %0d marker count differs from its data", SIDE, layer);

    assert property (xout_valid_o[layer] && is_marker
        |-> xout_data_o[layer][27] == marker_deadline_q[beat_entry_q])
    else $error("xchg_out %0d: lane %0d marker deadline flag differs from the queued one", SIDE,
                layer);

    assert property (xout_valid_o[layer] |-> ^{xout_parity_o[layer], xout_half_o[layer],
                                                xout_data_o[layer]})
    else $error("xchg_out %0d: lane %0d beat with even parity", SIDE, layer);
  end

  // One done per opened event, in event order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + (ev_open_i ? 1 : 0) - (xout_done_o ? 1 : 0);
    end
  end

  assert property (xout_done_o |-> outstanding_q != 0)
  else $error("xchg_out %0d: done without an opened event", SIDE);

  assert property (outstanding_q <= DEPTH + 1)
  else $error("xchg_out %0d: more events outstanding than the list holds", SIDE);
`endif

endmodule
