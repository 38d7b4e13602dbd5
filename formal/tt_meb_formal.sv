// Formal harness of the slot bookkeeping of tt_meb at four slots and four layers.
module tt_meb_formal
  import tt_pkg::*;
#(
    parameter bit ORDER = 1'b0,  // readout order and its induction lemmas instead of the slots
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: 3,
        segs_per_link: 16,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned LINKS = tt_links(BUILD)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      alloc_valid_i,
    input tt_meb_alloc_t             alloc_i,
    input logic          [LINKS-1:0] raw_valid_i,
    input tt_raw_wr_t    [LINKS-1:0] raw_i,
    input logic          [LINKS-1:0] close_valid_i,
    input tt_close_t     [LINKS-1:0] close_i,
    input logic                      trk_wr_valid_i,
    input tt_trk_wr_t                trk_wr_i,
    input logic                      trk_done_valid_i,
    input tt_trk_done_t              trk_done_i,
    input logic                      free_valid_i,
    input logic          [SLOT_W-1:0] free_slot_i,
    input logic                      cmd_valid_i,
    input tt_meb_cmd_t               cmd_i,
    input logic                      daq_tready_i
);

  localparam int unsigned EVENTS = BUILD.events;
  localparam int unsigned SLOT_BITS = $clog2(EVENTS);
  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_READOUT_PENDING = 3'd3;

  logic              slot_avail;
  logic [SLOT_W-1:0] slot_next;
  logic [  SLOT_W:0] slots_free;
  logic              cmd_ready;
  logic              daq_tvalid;
  logic [WORD_W-1:0] daq_tdata;
  logic              daq_tlast;
  logic              readout;
  logic              unused_outputs;

  assign unused_outputs = ^{daq_tvalid, daq_tdata, daq_tlast, readout};

  tt_meb #(
      .BUILD(BUILD)
  ) u_meb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slot_avail_o       (slot_avail),
      .slot_next_o        (slot_next),
      .slots_free_o       (slots_free),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_i            (alloc_i),
      .raw_valid_i        (raw_valid_i),
      .raw_i              (raw_i),
      .close_valid_i      (close_valid_i),
      .close_i            (close_i),
      .trk_wr_valid_i     (trk_wr_valid_i),
      .trk_wr_i           (trk_wr_i),
      .trk_done_valid_i   (trk_done_valid_i),
      .trk_done_i         (trk_done_i),
      .free_valid_i       (free_valid_i),
      .free_slot_i        (free_slot_i),
      .readout_cmd_valid_i(cmd_valid_i),
      .readout_cmd_i      (cmd_i),
      .readout_cmd_ready_o(cmd_ready),
      .daq_tvalid_o       (daq_tvalid),
      .daq_tready_i       (daq_tready_i),
      .daq_tdata_o        (daq_tdata),
      .daq_tlast_o        (daq_tlast),
      .readout_o          (readout)
  );

  // GHOST STATE
  // The sequencer's view of each slot: allocated, closed per link, tracks done, free or readout
  // given.
  logic [EVENTS-1:0]            owned_q;
  logic [EVENTS-1:0][LINKS-1:0] closed_q;
  logic [EVENTS-1:0]            done_q;
  logic [EVENTS-1:0]            commanded_q;
  logic [EVENTS-1:0]            readout_q;
  logic [EVENTS-1:0]            was_free_q;
  logic [EVENTS-1:0]            is_free;
  logic [EVENTS-1:0]            released;
  logic                         cmd_accepted;

  assign cmd_accepted = cmd_valid_i && cmd_ready;

  // Readout commands are numbered as they are taken, and readouts as they leave the queue. A slot
  // keeps the number of its own command.
  localparam int unsigned ORDER_W = 4;

  logic [ORDER_W-1:0]              read_command_number_q;
  logic [ORDER_W-1:0]              read_done_number_q;
  logic [ EVENTS-1:0][ORDER_W-1:0] read_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_command_number_q <= '0;
      read_done_number_q    <= '0;
    end else begin
      if (cmd_accepted) begin
        read_command_number_q <= read_command_number_q + 1'b1;
      end
      if (u_meb.readout_pop) begin
        read_done_number_q <= read_done_number_q + 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < EVENTS; slot++) begin : g_ghost
    assign is_free[slot]  = u_meb.state_q[slot] == STATE_FREE;
    assign released[slot] = is_free[slot] && !was_free_q[slot];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owned_q[slot]       <= 1'b0;
        closed_q[slot]      <= '0;
        done_q[slot]        <= 1'b0;
        commanded_q[slot]   <= 1'b0;
        readout_q[slot]     <= 1'b0;
        read_number_q[slot] <= '0;
        was_free_q[slot]    <= 1'b1;
      end else begin
        was_free_q[slot] <= is_free[slot];
        if (alloc_valid_i && slot_avail && slot_next == SLOT_W'(slot)) begin
          owned_q[slot]     <= 1'b1;
          closed_q[slot]    <= '0;
          done_q[slot]      <= 1'b0;
          commanded_q[slot] <= 1'b0;
          readout_q[slot]   <= 1'b0;
        end else if (released[slot]) begin
          owned_q[slot] <= 1'b0;
        end else begin
          for (int link = 0; link < LINKS; link++) begin
            if (close_valid_i[link] && close_i[link].slot_valid
                && close_i[link].slot == SLOT_W'(slot)) begin
              closed_q[slot][link] <= 1'b1;
            end
          end
          if (trk_done_valid_i && trk_done_i.slot == SLOT_W'(slot)) begin
            done_q[slot] <= 1'b1;
          end
          if (cmd_accepted && cmd_i.slot_valid && cmd_i.slot == SLOT_W'(slot)) begin
            commanded_q[slot]   <= 1'b1;
            readout_q[slot]     <= 1'b1;
            read_number_q[slot] <= read_command_number_q;
          end
          if (free_valid_i && free_slot_i == SLOT_W'(slot)) begin
            commanded_q[slot] <= 1'b1;
            readout_q[slot]   <= 1'b0;
          end
        end
      end
    end
  end

  // ENVIRONMENT
  // Events open in any cycle and take the offered slot, and the links, the formatter and the
  // sequencer send one close per link, one track done and one free or readout per allocated slot.
  // A readout waits for ready, a free does not.
  /* verilator lint_off PROCASSINIT */  // the initial value marks the first cycle of the proof
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int link = 0; link < LINKS; link++) begin
        if (close_valid_i[link] && close_i[link].slot_valid) begin
          assume (int'(close_i[link].slot) < EVENTS);
          assume (owned_q[close_i[link].slot[SLOT_BITS-1:0]]);
          assume (!closed_q[close_i[link].slot[SLOT_BITS-1:0]][link]);
        end
      end
      if (trk_done_valid_i) begin
        assume (int'(trk_done_i.slot) < EVENTS);
        assume (owned_q[trk_done_i.slot[SLOT_BITS-1:0]] && !done_q[trk_done_i.slot[SLOT_BITS-1:0]]);
      end
      if (cmd_valid_i) begin
        assume (cmd_i.op == MEB_READOUT);
      end
      if (cmd_valid_i && cmd_i.slot_valid) begin
        assume (int'(cmd_i.slot) < EVENTS);
        assume (owned_q[cmd_i.slot[SLOT_BITS-1:0]] && !commanded_q[cmd_i.slot[SLOT_BITS-1:0]]);
      end
      if (free_valid_i) begin
        assume (int'(free_slot_i) < EVENTS);
        assume (owned_q[free_slot_i[SLOT_BITS-1:0]] && !commanded_q[free_slot_i[SLOT_BITS-1:0]]);
        assume (!(cmd_valid_i && cmd_i.slot_valid && cmd_i.slot == free_slot_i));
      end
    end
    if (past_valid_q && rst_ni && $past(rst_ni) && $past(cmd_valid_i && !cmd_ready)) begin
      assume (cmd_valid_i && cmd_i == $past(cmd_i));
    end
  end

  // PROPERTIES
  logic [SLOT_W:0] free_total;

  always_comb begin
    free_total = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      free_total += (SLOT_W + 1)'(is_free[slot]);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !ORDER) begin
      // The offered slot is free, so no slot is allocated twice
      if (slot_avail) begin
        assert (int'(slot_next) < EVENTS && is_free[slot_next[SLOT_BITS-1:0]]);
      end
      assert (slot_avail == (free_total != '0));
      assert (slots_free == free_total);

      for (int slot = 0; slot < EVENTS; slot++) begin
        // A slot returns to the pool once per allocation, after its command and its writes
        if (released[slot]) begin
          assert (owned_q[slot] && commanded_q[slot]);
          assert (&closed_q[slot] && done_q[slot]);
        end
        assert (is_free[slot] || owned_q[slot]);

        // A readout starts only on a complete slot that was accepted
        if (u_meb.read_start && u_meb.readout_head.slot_valid && u_meb.readout_head.slot == SLOT_W'(slot)) begin
          assert (u_meb.state_q[slot] == STATE_READOUT_PENDING);
          assert (readout_q[slot] && &closed_q[slot] && done_q[slot]);
        end
      end
    end
  end

  // READOUT ORDER
  // The induction reads the readout queue of the buffer entry by entry, oldest first.
  localparam int unsigned READOUT_DEPTH = EVENTS;
  localparam logic [2:0] STATE_FILLING = 3'd1;
  localparam logic [2:0] STATE_READING = 3'd4;

`ifdef FORMAL
  localparam bit CHECK_ORDER = ORDER;
`else
  localparam bit CHECK_ORDER = 1'b1;
`endif

  tt_meb_cmd_t [READOUT_DEPTH-1:0]                readout_entry;
  logic        [READOUT_DEPTH-1:0][SLOT_BITS-1:0] readout_slot;
  logic        [      ORDER_W-1:0]                queued_number;
  logic                                           reading;

  always_comb begin
    for (int entry = 0; entry < READOUT_DEPTH; entry++) begin
      readout_entry[entry] =
          u_meb.u_readout_fifo.storage_q[2'(u_meb.u_readout_fifo.read_ptr_q + 2'(entry))];
      readout_slot[entry] = readout_entry[entry].slot[SLOT_BITS-1:0];
    end
    queued_number = read_done_number_q + ORDER_W'(u_meb.u_readout_fifo.count_q);
    reading = u_meb.out_state_q != '0;
  end

`ifdef FORMAL
  always_comb begin
`else
  always @(posedge clk_i) begin
`endif
    if (rst_ni && CHECK_ORDER) begin
      // Queue pointers follow the counts
      assert (int'(u_meb.u_readout_fifo.count_q) <= READOUT_DEPTH);
      assert (u_meb.u_readout_fifo.write_ptr_q
              == 2'(u_meb.u_readout_fifo.read_ptr_q + u_meb.u_readout_fifo.count_q));
      assert (read_command_number_q == queued_number);

      for (int entry = 0; entry < READOUT_DEPTH; entry++) begin
        if (entry < int'(u_meb.u_readout_fifo.count_q)) begin
          assert (readout_entry[entry].op == MEB_READOUT);
          if (readout_entry[entry].slot_valid) begin
            assert (int'(readout_entry[entry].slot) < EVENTS);
            assert (owned_q[readout_slot[entry]]);
            assert (commanded_q[readout_slot[entry]]);
            assert (readout_q[readout_slot[entry]]);
            assert (read_number_q[readout_slot[entry]] == read_done_number_q + ORDER_W'(entry));
            if (entry == 0 && reading) begin
              assert (u_meb.state_q[readout_slot[entry]] == STATE_READING);
            end else begin
              assert (u_meb.state_q[readout_slot[entry]] == STATE_READOUT_PENDING);
            end
          end
        end
      end

      // The packet being sent belongs to the head of the readout queue
      if (reading) begin
        assert (u_meb.u_readout_fifo.count_q != '0);
        assert (readout_entry[0].slot_valid && readout_entry[0].slot == u_meb.read_slot_q);
      end
      assert (int'(u_meb.out_state_q) <= 6);

      // Slot states and the sequencer's view
      for (int slot = 0; slot < EVENTS; slot++) begin
        assert (int'(u_meb.state_q[slot]) <= int'(STATE_READING));
        if (u_meb.state_q[slot] == STATE_READING) begin
          assert (reading && u_meb.read_slot_q == SLOT_W'(slot));
        end
        if (u_meb.state_q[slot] inside {STATE_READOUT_PENDING, STATE_READING}) begin
          assert (owned_q[slot] && commanded_q[slot] && readout_q[slot]);
        end
        if (u_meb.release_q[slot]) begin
          assert (u_meb.state_q[slot] inside {STATE_FREE, STATE_FILLING});
          if (u_meb.state_q[slot] == STATE_FILLING) begin
            assert (commanded_q[slot] && !readout_q[slot]);
          end
        end
        if (is_free[slot] && owned_q[slot]) begin
          assert (commanded_q[slot]);
        end
      end

      // Readouts start in the order of their commands
      for (int slot = 0; slot < EVENTS; slot++) begin
        if (u_meb.read_start && u_meb.readout_head.slot == SLOT_W'(slot)) begin
          assert (read_number_q[slot] == read_done_number_q);
        end
      end
    end
  end

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (slot_avail |-> is_free[slot_next[SLOT_BITS-1:0]])
  else $error("offered slot is not free");

  assert property (slots_free == free_total)
  else $error("free slot count differs from the slot states");

  for (genvar slot = 0; slot < EVENTS; slot++) begin : g_check
    assert property (released[slot] |-> owned_q[slot] && commanded_q[slot] && &closed_q[slot] && done_q[slot])
    else $error("slot %0d freed without its command or writes", slot);

    assert property (!is_free[slot] |-> owned_q[slot])
    else $error("slot %0d in use without an allocation", slot);

    assert property (u_meb.read_start && u_meb.readout_head.slot_valid
        && u_meb.readout_head.slot == SLOT_W'(slot) |-> read_number_q[slot] == read_done_number_q)
    else $error("slot %0d read out ahead of an earlier readout command", slot);

    assert property (int'(u_meb.state_q[slot]) <= int'(STATE_READING))
    else $error("slot %0d in an unknown state", slot);

    assert property (u_meb.state_q[slot] == STATE_READING |->
        reading && u_meb.read_slot_q == SLOT_W'(slot))
    else $error("slot %0d reading while the packet is another slot's", slot);

    assert property (u_meb.state_q[slot] inside {STATE_READOUT_PENDING, STATE_READING} |->
        owned_q[slot] && commanded_q[slot] && readout_q[slot])
    else $error("slot %0d waits for readout without a readout command", slot);

    assert property (u_meb.release_q[slot] |-> u_meb.state_q[slot] == STATE_FREE
        || u_meb.state_q[slot] == STATE_FILLING && commanded_q[slot] && !readout_q[slot])
    else $error("slot %0d marked for release without a free command", slot);

    assert property (is_free[slot] && owned_q[slot] |-> commanded_q[slot])
    else $error("slot %0d free while its allocation waits for a command", slot);
  end

  // Induction lemmas of the readout order
  assert property (int'(u_meb.u_readout_fifo.count_q) <= READOUT_DEPTH
      && u_meb.u_readout_fifo.write_ptr_q
      == 2'(u_meb.u_readout_fifo.read_ptr_q + u_meb.u_readout_fifo.count_q))
  else $error("queue pointers differ from the counts");

  assert property (read_command_number_q == queued_number)
  else $error("readout commands taken differ from those queued and done");

  assert property (reading |-> u_meb.u_readout_fifo.count_q != '0
      && readout_entry[0].slot_valid && readout_entry[0].slot == u_meb.read_slot_q)
  else $error("packet sent for a slot that is not the head of the readout queue");

  assert property (int'(u_meb.out_state_q) <= 6)
  else $error("output sequence in an unknown state");

  for (genvar entry = 0; entry < READOUT_DEPTH; entry++) begin : g_readout_entry
    logic [SLOT_BITS-1:0] slot;

    assign slot = readout_slot[entry];

    assert property (entry < int'(u_meb.u_readout_fifo.count_q) |->
        readout_entry[entry].op == MEB_READOUT)
    else $error("readout queue entry %0d is not a readout command", entry);

    assert property (entry < int'(u_meb.u_readout_fifo.count_q) && readout_entry[entry].slot_valid
        |-> int'(readout_entry[entry].slot) < EVENTS && owned_q[slot] && commanded_q[slot]
        && readout_q[slot] && read_number_q[slot] == read_done_number_q + ORDER_W'(entry)
        && u_meb.state_q[slot] == (entry == 0 && reading ? STATE_READING : STATE_READOUT_PENDING))
    else $error("readout queue entry %0d out of command order or state", entry);
  end
`endif

endmodule
