// Formal harness of the remover's slot allocator at three ports and three slot groups per bank.
module tt_dedup_alloc_formal #(
    parameter int unsigned PORTS = 3,
    parameter int unsigned SLOTS = 20,
    parameter int unsigned GROUP_SLOTS = 8,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [1:0]            clear_i,
    input logic [1:0][PORTS-1:0] consume_i,
    input logic [1:0][SLOTS-1:0] release_i
);

  localparam int unsigned GROUPS = (SLOTS + GROUP_SLOTS - 1) / GROUP_SLOTS;
  // Slots that the remover holds outside the allocator: live ones and those in S1 and S2
  localparam int unsigned HELD_BOUND = SLOTS - 3 * PORTS;
  // Clears of one bank are this many cycles apart at least, and a queue is never empty for longer.
  localparam int unsigned CLEAR_GAP = 4;
  localparam int unsigned EMPTY_BOUND = 4;
  localparam int unsigned AGE_W = 3;

  typedef logic [SLOT_IDX_W-1:0] slot_t;

  logic [1:0][PORTS-1:0]                 rsv_valid;
  logic [1:0][PORTS-1:0][SLOT_IDX_W-1:0] rsv_slot;
  logic [1:0][SLOTS-1:0]                 avail;
  logic [1:0][PORTS-1:0]                 short;

  tt_dedup_alloc #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .GROUP_SLOTS(GROUP_SLOTS)
  ) u_alloc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .consume_i  (consume_i),
      .release_i  (release_i),
      .rsv_valid_o(rsv_valid),
      .rsv_slot_o (rsv_slot),
      .avail_o    (avail),
      .short_o    (short)
  );

  // GHOST STATE
  // Per bank: the slots that the remover took and has not released, the cycles since the last
  // clear and, per port, the cycles for which the queue has been empty.
  logic [1:0][SLOTS-1:0] held_q;
  logic [1:0][SLOTS-1:0] taken;
  logic [1:0][AGE_W-1:0] clear_age_q;
  logic [1:0][PORTS-1:0][AGE_W-1:0] empty_age_q;

  always_comb begin
    taken = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (consume_i[bank][port] && int'(rsv_slot[bank][port]) < SLOTS) begin
          taken[bank][rsv_slot[bank][port]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      clear_age_q <= '1;
      empty_age_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear_i[bank]) begin
          held_q[bank]      <= '0;
          clear_age_q[bank] <= '0;
        end else begin
          held_q[bank] <= (held_q[bank] & ~release_i[bank]) | taken[bank];
          if (clear_age_q[bank] != '1) clear_age_q[bank] <= clear_age_q[bank] + 1'b1;
        end
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (rsv_valid[bank][port]) begin
            empty_age_q[bank][port] <= '0;
          end else if (empty_age_q[bank][port] != '1) begin
            empty_age_q[bank][port] <= empty_age_q[bank][port] + 1'b1;
          end
        end
      end
    end
  end

  // ALLOCATOR STATE
  // Slots in the queues and picks of the slot stage, with any slot named twice
  logic [1:0][SLOTS-1:0] queued;
  logic [1:0][SLOTS-1:0] picked;
  logic [1:0] named_twice;
  logic [1:0] index_range;
  logic [1:0] counts_match;
  logic [1:0] ranks_ok;
  logic [1:0] fill_ok;
  logic [1:0] refill_ok;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_comb begin
      int unsigned picks_of[GROUPS];
      logic [GROUPS-1:0][GROUP_SLOTS-1:0] rank_seen;
      queued[bank] = '0;
      picked[bank] = '0;
      named_twice[bank] = 1'b0;
      index_range[bank] = 1'b1;
      fill_ok[bank] = 1'b1;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned entry = 0; entry < 3; entry++) begin
          if (2'(entry) < u_alloc.g_bank[bank].fill_q[port]) begin
            automatic slot_t slot = u_alloc.g_bank[bank].queue_q[port][entry];
            if (int'(slot) >= SLOTS) index_range[bank] = 1'b0;
            else if (queued[bank][slot]) named_twice[bank] = 1'b1;
            else queued[bank][slot] = 1'b1;
          end
        end
        if (3'(u_alloc.g_bank[bank].fill_q[port]) + 3'(u_alloc.g_bank[bank].pending_q[port]) > 3)
        begin
          fill_ok[bank] = 1'b0;
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (u_alloc.g_bank[bank].pending_q[port]) begin
          automatic slot_t slot = u_alloc.g_bank[bank].picked[port];
          if (int'(slot) >= SLOTS) index_range[bank] = 1'b0;
          else if (queued[bank][slot] || picked[bank][slot]) named_twice[bank] = 1'b1;
          else picked[bank][slot] = 1'b1;
        end
      end

      // The picks of a group hold the ranks from 0 up, each once, and the free bits of the group
      // number its count plus its picks.
      ranks_ok[bank] = 1'b1;
      counts_match[bank] = 1'b1;
      rank_seen = '0;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        picks_of[group] = 0;
        if (int'(u_alloc.g_bank[bank].count_q[group]) > GROUP_SLOTS) counts_match[bank] = 1'b0;
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (u_alloc.g_bank[bank].pending_q[port]) begin
          automatic int unsigned group = int'(u_alloc.g_bank[bank].pick_group_q[port]);
          automatic logic [$clog2(GROUP_SLOTS)-1:0] rank = u_alloc.g_bank[bank].pick_rank_q[port];
          if (group >= GROUPS) begin
            ranks_ok[bank] = 1'b0;
          end else begin
            if (rank_seen[group][rank]) ranks_ok[bank] = 1'b0;
            rank_seen[group][rank] = 1'b1;
            picks_of[group] = picks_of[group] + 1;
          end
        end
      end
      for (int unsigned group = 0; group < GROUPS; group++) begin
        for (int unsigned rank = 0; rank < GROUP_SLOTS; rank++) begin
          if (rank_seen[group][rank] && rank >= picks_of[group]) ranks_ok[bank] = 1'b0;
        end
        if (!u_alloc.g_bank[bank].cleared_q && int'(u_alloc.g_bank[bank].free_count[group]) !=
            int'(u_alloc.g_bank[bank].count_q[group]) + int'(picks_of[group])) begin
          counts_match[bank] = 1'b0;
        end
      end
      if (u_alloc.g_bank[bank].cleared_q && u_alloc.g_bank[bank].pending_q != '0) begin
        counts_match[bank] = 1'b0;
      end

      // An empty queue without a pick was emptied in this cycle or had its requests held off by
      // a clear, and the cycles it has been empty follow from the cycles since that clear.
      refill_ok[bank] = u_alloc.g_bank[bank].cleared_q == (clear_age_q[bank] == '0);
      for (int unsigned port = 0; port < PORTS; port++) begin
        automatic int unsigned empty_age = int'(empty_age_q[bank][port]);
        automatic int unsigned clear_age = int'(clear_age_q[bank]);
        if (!rsv_valid[bank][port]) begin
          if (!u_alloc.g_bank[bank].pending_q[port]) begin
            if (empty_age != 0 && (clear_age > 1 || empty_age > clear_age + 1)) begin
              refill_ok[bank] = 1'b0;
            end
          end else if (empty_age > 1 && (clear_age > 2 || empty_age > clear_age + 1)) begin
            refill_ok[bank] = 1'b0;
          end
        end
      end
    end
  end

  // ENVIRONMENT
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

  // A port takes the head of a non-empty queue and one candidate per cycle. The remover releases
  // only slots it holds, holds at most the live bound and S1 and S2, and neither takes nor
  // releases a slot of a bank in its clear cycle. Clears of one bank are spaced.
  logic environment_ok;

  always_comb begin
    environment_ok = (consume_i[0] & consume_i[1]) == '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if ((consume_i[bank] & ~rsv_valid[bank]) != '0) environment_ok = 1'b0;
      if ((release_i[bank] & ~held_q[bank]) != '0) environment_ok = 1'b0;
      if ($countones(held_q[bank]) > HELD_BOUND) environment_ok = 1'b0;
      if (clear_i[bank] && (consume_i[bank] != '0 || release_i[bank] != '0 ||
                            int'(clear_age_q[bank]) < CLEAR_GAP - 1)) begin
        environment_ok = 1'b0;
      end
    end
  end

  // The simulators check the assumption at the clock edge, before the registers change.
`ifdef FORMAL
  always_comb begin
    if (rst_ni) assume (environment_ok);
  end
`else
  always @(posedge clk_i) begin
    if (rst_ni) assume (environment_ok);
  end
`endif

  // PROPERTIES
  // Each bank's slots are split between the free vector, the queues and the remover, with the
  // picks of the slot stage inside the free vector.
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        // No slot offered twice
        assert (index_range[bank] && !named_twice[bank]);
        assert ((queued[bank] & avail[bank]) == '0);
        assert ((held_q[bank] & (avail[bank] | queued[bank])) == '0);
        assert ((picked[bank] & ~avail[bank]) == '0);
        assert ((avail[bank] | queued[bank] | held_q[bank]) == '1);
        // No reserved slot released
        assert ((release_i[bank] & (queued[bank] | picked[bank] | avail[bank])) == '0);
        // Group counts
        assert (counts_match[bank] && ranks_ok[bank]);
        // Requests served, and a queue is refilled within the bound
        assert (short[bank] == '0);
        assert (fill_ok[bank]);
        assert (refill_ok[bank]);
        for (int unsigned port = 0; port < PORTS; port++) begin
          assert (rsv_valid[bank][port] || int'(empty_age_q[bank][port]) < EMPTY_BOUND);
        end
      end
    end
  end
`else
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar bank = 0; bank < 2; bank++) begin : g_check
    assert property (index_range[bank] && !named_twice[bank])
    else $error("bank %0d: a slot is queued or picked twice", bank);

    assert property ((queued[bank] & avail[bank]) == '0 &&
                     (held_q[bank] & (avail[bank] | queued[bank])) == '0)
    else $error("bank %0d: a queued or held slot is free", bank);

    assert property ((picked[bank] & ~avail[bank]) == '0)
    else $error("bank %0d: a pick took a slot that is not free", bank);

    assert property ((avail[bank] | queued[bank] | held_q[bank]) == '1)
    else $error("bank %0d: a slot is neither free, queued nor held", bank);

    assert property ((release_i[bank] & (queued[bank] | picked[bank] | avail[bank])) == '0)
    else $error("bank %0d: a reserved or free slot was released", bank);

    assert property (counts_match[bank] && ranks_ok[bank])
    else $error("bank %0d: group counts or pick ranks differ from the free vector", bank);

    assert property (short[bank] == '0 && fill_ok[bank])
    else $error("bank %0d: a request was not served", bank);

    assert property (refill_ok[bank])
    else $error("bank %0d: an empty queue waits longer than its last clear explains", bank);

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assert property (!rsv_valid[bank][port] |-> int'(empty_age_q[bank][port]) < EMPTY_BOUND)
      else $error("bank %0d: queue of port %0d empty for %0d cycles", bank, port, EMPTY_BOUND);
    end
  end
`endif

endmodule
