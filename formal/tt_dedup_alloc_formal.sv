// Formal harness of the remover's slot allocator at a reduced port count and pool.
module tt_dedup_alloc_formal #(
    parameter int unsigned PORTS = 3,
    parameter int unsigned SLOTS = 19,
    // Banks driven and checked. At 1 the inputs of bank 1 stay low, and the proof leaves out its
    // copy of the logic.
    parameter int unsigned BANKS = 2,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [1:0]            clear_i,
    input logic [1:0][PORTS-1:0] consume_i,
    input logic [1:0][SLOTS-1:0] release_i
);

  localparam int unsigned GROUP_SLOTS = 4;
  localparam int unsigned GROUPS = (SLOTS + GROUP_SLOTS - 1) / GROUP_SLOTS;
  localparam int unsigned DEPTH = 2;  // queue entries per port and bank
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  // The remover holds its live slots and those of S1 and S2. The pool rule leaves 5P slots of
  // the pool for the release pipeline and the queues, so that is the most it may hold.
  localparam int unsigned HELD_LIMIT = SLOTS - 5 * PORTS;
  // Every port holds a reservation from the third cycle after reset.
  localparam int unsigned START = 2;
  localparam int unsigned AGE_W = 2;

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [$clog2(PORTS+1)-1:0] order_t;

  logic [1:0][PORTS-1:0]                 rsv_valid;
  logic [1:0][PORTS-1:0][SLOT_IDX_W-1:0] rsv_slot;
  logic [1:0][SLOTS-1:0]                 avail;
  logic [1:0][PORTS-1:0]                 short;

  tt_dedup_alloc #(
      .PORTS(PORTS),
      .SLOTS(SLOTS)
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

  // ALLOCATOR STATE
  // Every register of the allocator that a property or lemma reads is copied here, so a change of
  // the allocator's names touches this section only.
  logic   [1:0][ PORTS-1:0][      1:0] fill;
  slot_t  [1:0][ PORTS-1:0][DEPTH-1:0] entry;
  logic   [1:0][ PORTS-1:0]            request_q;
  order_t [1:0][ PORTS-1:0]            order_q;
  order_t [1:0]                        requests_q;
  count_t [1:0][GROUPS-1:0]            prefix;
  logic   [1:0][ SLOTS-1:0]            r1;
  count_t [1:0][GROUPS-1:0]            r2_sum;
  count_t [1:0][GROUPS-1:0]            r3_sum;
  logic   [1:0][ PORTS-1:0]            serve;
  localparam int unsigned R2_SPAN = 1 << ($clog2(GROUPS) / 2);  // groups summed in R2

  for (genvar bank = 0; bank < 2; bank++) begin : g_tap
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign fill[bank][port] = u_alloc.g_bank[bank].fill_q[port];
      assign entry[bank][port][0] = u_alloc.g_bank[bank].queue_q[port][0];
      assign entry[bank][port][1] = u_alloc.g_bank[bank].queue_q[port][1];
      assign order_q[bank][port] = order_t'(u_alloc.g_bank[bank].order_q[port]);
    end
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      assign prefix[bank][group] = u_alloc.g_bank[bank].sum_q[group];
      assign r2_sum[bank][group] = count_t'(u_alloc.g_bank[bank].r2_q[group]);
      assign r3_sum[bank][group] = u_alloc.g_bank[bank].r3_q[group];
    end
    assign request_q[bank] = u_alloc.g_bank[bank].request_q;
    assign requests_q[bank] = order_t'(u_alloc.g_bank[bank].requests_q);
    assign r1[bank] = u_alloc.g_bank[bank].r1_q;
    assign serve[bank] = u_alloc.g_bank[bank].served;
  end

  // GHOST STATE
  // Per bank: the slots that the remover took and has not released and their number, the slots it
  // took in each of the last three cycles, and the cycles since reset. The number is counted
  // rather than read off the set, which keeps the pool counts below free of wide popcounts.
  typedef logic [COUNT_W:0] total_t;

  logic [1:0][SLOTS-1:0] held_q;
  logic [1:0][SLOTS-1:0] taken;
  logic [1:0][SLOTS-1:0] held_next;
  total_t [1:0] held_count_q;
  total_t [1:0] held_count_next;
  order_t [1:0][2:0] consumed_q;  // takes of cycles t-1, t-2 and t-3
  logic [AGE_W-1:0] reset_age_q;

  always_comb begin
    taken = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (consume_i[bank][port] && int'(rsv_slot[bank][port]) < SLOTS) begin
          taken[bank][rsv_slot[bank][port]] = 1'b1;
        end
      end
      held_next[bank] = clear_i[bank] ? '0 : (held_q[bank] & ~release_i[bank]) | taken[bank];
      held_count_next[bank] = clear_i[bank] ? '0 : held_count_q[bank] +
          total_t'($countones(consume_i[bank])) - total_t'($countones(release_i[bank]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= '0;
      consumed_q   <= '0;
      reset_age_q  <= '0;
    end else begin
      held_q <= held_next;
      held_count_q <= held_count_next;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        consumed_q[bank][0] <= order_t'($countones(consume_i[bank]));
        consumed_q[bank][1] <= consumed_q[bank][0];
        consumed_q[bank][2] <= consumed_q[bank][1];
      end
      if (reset_age_q != '1) reset_age_q <= reset_age_q + 1'b1;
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

  // A port takes the head of a non-empty queue, one candidate per cycle. The remover releases
  // only slots it holds, holds at most HELD_LIMIT, and neither takes nor releases a slot of a bank
  // in the cycle of its clear mark.
  logic environment_ok;

  always_comb begin
    environment_ok = (consume_i[0] & consume_i[1]) == '0;
    for (int unsigned bank = BANKS; bank < 2; bank++) begin
      if (clear_i[bank] || consume_i[bank] != '0 || release_i[bank] != '0) environment_ok = 1'b0;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if ((consume_i[bank] & ~rsv_valid[bank]) != '0) environment_ok = 1'b0;
      if ((release_i[bank] & ~held_q[bank]) != '0) environment_ok = 1'b0;
      if (held_count_next[bank] > total_t'(HELD_LIMIT)) environment_ok = 1'b0;
      if (clear_i[bank] && (consume_i[bank] != '0 || release_i[bank] != '0)) begin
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

  // POOL
  // Queued slots with any slot named twice, the counts of every group, and the slots outside the
  // counts (held, in R1, R2 or R3) against the takes of the last three cycles.
  logic [1:0][SLOTS-1:0] queued;
  logic [1:0] named_twice;
  logic [1:0] split_ok;
  logic [1:0] counts_ok;
  logic [1:0] pipeline_ok;
  logic [1:0] conserved;
  logic [1:0] requests_ok;
  logic [1:0][PORTS-1:0] room;

  function automatic int unsigned group_size(int unsigned group);
    return SLOTS - group * GROUP_SLOTS < GROUP_SLOTS ? SLOTS - group * GROUP_SLOTS : GROUP_SLOTS;
  endfunction

  for (genvar bank = 0; bank < 2; bank++) begin : g_pool
    always_comb begin
      total_t r2_total;
      total_t r3_total;
      total_t outside;
      total_t allowed;
      order_t requesters;
      queued[bank] = '0;
      named_twice[bank] = 1'b0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned index = 0; index < DEPTH; index++) begin
          if (2'(index) < fill[bank][port]) begin
            if (int'(entry[bank][port][index]) >= SLOTS || queued[bank][entry[bank][port][index]])
            begin
              named_twice[bank] = 1'b1;
            end else begin
              queued[bank][entry[bank][port][index]] = 1'b1;
            end
          end
        end
      end

      // Free, queued, held and R1 split the pool
      split_ok[bank] = (avail[bank] & (queued[bank] | held_q[bank] | r1[bank])) == '0
          && (queued[bank] & (held_q[bank] | r1[bank])) == '0 && (held_q[bank] & r1[bank]) == '0
          && (avail[bank] | queued[bank] | held_q[bank] | r1[bank]) == '1;

      // The free bits of a group number its counted slots and its slots in R2 and R3. R2 holds
      // sums over R2_SPAN groups, so its count of a group is found from the groups below.
      counts_ok[bank] = 1'b1;
      r2_total = '0;
      r3_total = '0;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        count_t counted;
        count_t r2_count;
        count_t r3_count;
        count_t free_bits;
        counted  = prefix[bank][group] - (group == 0 ? '0 : prefix[bank][group-1]);
        r3_count = r3_sum[bank][group] - (group == 0 ? '0 : r3_sum[bank][group-1]);
        r2_count = '0;
        for (int lower = int'(group); lower >= 0; lower -= R2_SPAN) begin
          r2_count += r2_sum[bank][lower] - (lower == 0 ? '0 : r2_sum[bank][lower-1]);
        end
        free_bits = '0;
        for (int unsigned slot = 0; slot < GROUP_SLOTS; slot++) begin
          if (group * GROUP_SLOTS + slot < SLOTS)
            free_bits += count_t'(avail[bank][group*GROUP_SLOTS+slot]);
        end
        if (counted > count_t'(GROUP_SLOTS) || r2_count > count_t'(GROUP_SLOTS)
            || r3_count > count_t'(GROUP_SLOTS) || free_bits != counted + r2_count + r3_count)
        begin
          counts_ok[bank] = 1'b0;
        end
        r2_total += total_t'(r2_count);
        r3_total += total_t'(r3_count);
      end

      // Held slots and releases in flight stay within the limit and the takes since
      allowed = total_t'(HELD_LIMIT);
      outside = held_count_q[bank];
      pipeline_ok[bank] = outside <= allowed &&
          held_count_q[bank] == total_t'($countones(held_q[bank]));
      for (int unsigned cycle = 0; cycle < 3; cycle++) begin
        if (int'(consumed_q[bank][cycle]) > PORTS) pipeline_ok[bank] = 1'b0;
      end
      allowed += total_t'(consumed_q[bank][0]);
      outside += total_t'($countones(r1[bank]));
      if (outside > allowed) pipeline_ok[bank] = 1'b0;
      allowed += total_t'(consumed_q[bank][1]);
      outside += r2_total;
      if (outside > allowed) pipeline_ok[bank] = 1'b0;
      allowed += total_t'(consumed_q[bank][2]);
      outside += r3_total;
      if (outside > allowed) pipeline_ok[bank] = 1'b0;

      // Counted, queued, held and released slots add up to the pool
      outside += total_t'(prefix[bank][GROUPS-1]);
      for (int unsigned port = 0; port < PORTS; port++) outside += total_t'(fill[bank][port]);
      conserved[bank] = outside == total_t'(SLOTS);

      // The request registers, their numbers and their count agree, and a port holds two slots in
      // its queue and request together from the third cycle after reset
      requests_ok[bank] = requests_q[bank] == order_t'($countones(request_q[bank]));
      requesters = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (request_q[bank][port] && order_q[bank][port] != requesters) requests_ok[bank] = 1'b0;
        requesters += order_t'(request_q[bank][port]);
        if (reset_age_q >= AGE_W'(START)) begin
          if (3'(fill[bank][port]) + 3'(request_q[bank][port]) != 3'(DEPTH))
            requests_ok[bank] = 1'b0;
        end else if (fill[bank][port] != '0 || request_q[bank][port] != (reset_age_q != '0)) begin
          requests_ok[bank] = 1'b0;
        end
        room[bank][port] = fill[bank][port] < 2'(DEPTH);
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        // No slot offered twice
        assert (!named_twice[bank]);
        assert ((queued[bank] & avail[bank]) == '0);
        // The pool is split exactly, and the group counts follow the free vector
        assert (split_ok[bank]);
        assert (counts_ok[bank]);
        // Every request is served, and a queue with room gets a slot in the same cycle
        assert (short[bank] == '0);
        if (reset_age_q >= AGE_W'(START)) begin
          assert (rsv_valid[bank] == '1);
          assert ((room[bank] & ~serve[bank]) == '0);
        end
        // Lemmas
        assert (pipeline_ok[bank]);
        assert (conserved[bank]);
        assert (requests_ok[bank]);
      end
    end
  end
`else
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar bank = 0; bank < 2; bank++) begin : g_check
    assert property (!named_twice[bank] && (queued[bank] & avail[bank]) == '0)
    else $error("bank %0d: a slot is queued twice or queued and free", bank);

    assert property (split_ok[bank])
    else $error("bank %0d: free, queued, held and R1 do not split the pool", bank);

    assert property (counts_ok[bank])
    else $error("bank %0d: group counts differ from the free vector less R2 and R3", bank);

    assert property (short[bank] == '0)
    else $error("bank %0d: a request found no counted slot", bank);

    assert property (reset_age_q >= AGE_W'(START) |-> rsv_valid[bank] == '1)
    else $error("bank %0d: a reservation queue is empty", bank);

    assert property (reset_age_q >= AGE_W'(START) |-> (room[bank] & ~serve[bank]) == '0)
    else $error("bank %0d: a queue with room got no slot", bank);

    assert property (pipeline_ok[bank])
    else $error("bank %0d: more slots held or in flight than the takes allow", bank);

    assert property (conserved[bank])
    else $error("bank %0d: counted, queued, held and released slots do not add up", bank);

    assert property (requests_ok[bank])
    else $error("bank %0d: requests, their numbers and the queues disagree", bank);
  end
`endif

endmodule
