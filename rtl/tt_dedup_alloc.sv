// Candidate slot allocator of the duplicate remover, with per-port reservation queues.
module tt_dedup_alloc #(
    parameter int unsigned PORTS = 9,
    parameter int unsigned SLOTS = 255,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [1:0]                            clear_i,
    input  logic [1:0][PORTS-1:0]                 consume_i,
    input  logic [1:0][SLOTS-1:0]                 release_i,
    output logic [1:0][PORTS-1:0]                 rsv_valid_o,
    output logic [1:0][PORTS-1:0][SLOT_IDX_W-1:0] rsv_slot_o,
    output logic [1:0][SLOTS-1:0]                 avail_o,
    output logic [1:0][PORTS-1:0]                 short_o
);

  localparam int unsigned GROUP_SLOTS = 4;
  localparam int unsigned GROUPS = (SLOTS + GROUP_SLOTS - 1) / GROUP_SLOTS;
  localparam int unsigned SPAN = GROUPS * GROUP_SLOTS;
  localparam int unsigned GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam int unsigned SUM_W = $clog2(SLOTS + 1);
  localparam int unsigned ORDER_W = PORTS > 1 ? $clog2(PORTS) : 1;
  localparam int unsigned REQUESTS_W = $clog2(PORTS + 1);
  localparam int unsigned DEPTH = 2;  // reservation queue entries
  // Prefix tree over the groups, its first levels in R2 and the rest in R3
  localparam int unsigned LEVELS = $clog2(GROUPS);
  localparam int unsigned EARLY_LEVELS = LEVELS / 2;
  localparam int unsigned LATE_LEVELS = LEVELS - EARLY_LEVELS;
  localparam int unsigned PART_MAX = GROUP_SLOTS << EARLY_LEVELS;
  localparam int unsigned PART_W = $clog2((PART_MAX < SLOTS ? PART_MAX : SLOTS) + 1);

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [ORDER_W-1:0] order_t;
  typedef logic [REQUESTS_W-1:0] requests_t;
  typedef logic [GROUP_SLOTS-1:0] quad_t;
  typedef logic [1:0] rank_t;
  typedef logic [1:0] fill_t;

  function automatic sum_t initial_sum(int unsigned group);
    return (group + 1) * GROUP_SLOTS < SLOTS ? sum_t'((group + 1) * GROUP_SLOTS) : sum_t'(SLOTS);
  endfunction

  // One-hot position of the free bit of the given rank
  function automatic quad_t rank_select(quad_t free, rank_t rank);
    quad_t position;
    rank_t below;
    below = '0;
    for (int unsigned bit_index = 0; bit_index < GROUP_SLOTS; bit_index++) begin
      position[bit_index] = free[bit_index] && below == rank;
      below += rank_t'(free[bit_index]);
    end
    return position;
  endfunction

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [SLOTS-1:0] free_q;
    sum_t sum_q[GROUPS];  // C[g]
    logic [PORTS-1:0] request_q;
    order_t order_q[PORTS];
    requests_t requests_q;
    fill_t fill_q[PORTS];
    slot_t queue_q[PORTS][DEPTH];
    logic [SLOTS-1:0] r1_q;
    part_t r2_q[GROUPS];
    sum_t r3_q[GROUPS];  // Q[g]

    logic [SPAN-1:0] free_span;
    logic [SPAN-1:0] r1_span;
    logic [PORTS-1:0] request;
    order_t order[PORTS];
    requests_t requests;
    logic [PORTS-1:0][GROUPS-1:0] below;
    logic [PORTS-1:0][GROUPS-1:0] first;
    logic [PORTS-1:0] served;
    logic [PORTS-1:0] short;
    quad_t group_free[PORTS];
    rank_t rank[PORTS];
    quad_t position[PORTS];
    slot_t picked[PORTS];
    logic [SPAN-1:0] take;
    logic [SLOTS-1:0] queued;
    part_t r2_next[GROUPS];
    sum_t r3_next[GROUPS];

    always_comb begin
      free_span = '0;
      r1_span = '0;
      free_span[SLOTS-1:0] = free_q;
      r1_span[SLOTS-1:0] = r1_q;
    end

    // REQUEST STAGE
    // The request register counts as a queue entry, because its slot arrives in the next cycle.
    always_comb begin
      requests = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        request[port] = 3'(fill_q[port]) - 3'(consume_i[bank][port]) + 3'(request_q[port]) <
            3'(DEPTH);
        order[port] = order_t'(requests);
        requests += requests_t'(request[port]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_q  <= '0;
        requests_q <= '0;
      end else begin
        request_q  <= request;
        requests_q <= requests;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        order_q[port] <= order[port];
      end
    end

    // PICK STAGE
    // Requester k takes the free slot of rank k - C[g-1] in the first group g with C[g] above k.
    // Every group works out the low two bits of the rank beside its compare.
    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        rank_t  group_rank  [GROUPS];
        group_t group_index;
        for (int unsigned group = 0; group < GROUPS; group++) begin
          below[port][group] = sum_t'(order_q[port]) < sum_q[group];
          group_rank[group]  = rank_t'(order_q[port]) - (group == 0 ? '0 : rank_t'(sum_q[group-1]));
        end
        for (int unsigned group = 0; group < GROUPS; group++) begin
          first[port][group] = below[port][group] && (group == 0 || !below[port][group-1]);
        end
        rank[port] = '0;
        group_index = '0;
        group_free[port] = '0;
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (first[port][group]) begin
            rank[port] |= group_rank[group];
            group_index |= group_t'(group);
            group_free[port] |= free_span[group*GROUP_SLOTS+:GROUP_SLOTS];
          end
        end
        position[port] = rank_select(group_free[port], rank[port]);
        picked[port]   = slot_t'({group_index, rank_t'(0)});
        for (int unsigned bit_index = 0; bit_index < GROUP_SLOTS; bit_index++) begin
          if (position[port][bit_index]) picked[port] |= slot_t'(bit_index);
        end
      end
    end

    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        served[port] = request_q[port] && below[port][GROUPS-1];
        short[port]  = request_q[port] && !below[port][GROUPS-1];
      end
    end

    always_comb begin
      take = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          for (int unsigned bit_index = 0; bit_index < GROUP_SLOTS; bit_index++) begin
            take[group*GROUP_SLOTS+bit_index] |= served[port] && first[port][group] &&
                position[port][bit_index];
          end
        end
      end
    end

    // PREFIX SUMS
    // The first R counted slots in group order were handed out, and the slots leaving R3 are
    // counted from now on. Q[g] - R comes from two registers, so the loop holds a single add.
    sum_t change[GROUPS];  // D[g], modulo the width

    always_comb begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        change[group] = r3_q[group] - sum_t'(requests_q);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          sum_q[group] <= initial_sum(group);
        end
      end else begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (sum_q[group] >= sum_t'(requests_q)) begin
            sum_q[group] <= sum_q[group] + change[group];
          end else begin
            sum_q[group] <= r3_q[group];
          end
        end
      end
    end

    // RESERVATION QUEUES
    // A request that finds no counted slot writes nothing, and the port asks again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned port = 0; port < PORTS; port++) fill_q[port] <= '0;
      end else begin
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (!request_q[port]) begin
            fill_q[port] <= fill_q[port] - fill_t'(consume_i[bank][port]);
          end else if (below[port][GROUPS-1]) begin
            fill_q[port] <= fill_q[port] - fill_t'(consume_i[bank][port]) + 1'b1;
          end else begin
            fill_q[port] <= fill_q[port] - fill_t'(consume_i[bank][port]);
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        logic tail;
        tail = fill_q[port] - fill_t'(consume_i[bank][port]) != '0;
        if (consume_i[bank][port]) begin
          queue_q[port][0] <= queue_q[port][1];
        end
        if (served[port]) begin
          queue_q[port][tail] <= picked[port];
        end
      end
    end

    always_comb begin
      queued = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned entry = 0; entry < DEPTH; entry++) begin
          if (fill_t'(entry) < fill_q[port]) queued[queue_q[port][entry]] = 1'b1;
        end
      end
    end

    // RELEASE PIPELINE
    // The clear mark returns every slot that is neither free, queued nor in R1. A pick of the cycle
    // is still free, so it stays out as well.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        r1_q <= '0;
      end else if (clear_i[bank]) begin
        r1_q <= release_i[bank] | ~(free_q | queued | r1_q);
      end else begin
        r1_q <= release_i[bank];
      end
    end

    always_comb begin
      part_t level[EARLY_LEVELS+1][GROUPS];
      for (int unsigned group = 0; group < GROUPS; group++) begin
        level[0][group] = part_t'($countones(r1_span[group*GROUP_SLOTS+:GROUP_SLOTS]));
      end
      for (int unsigned step = 0; step < EARLY_LEVELS; step++) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (group >= (1 << step)) begin
            level[step+1][group] = level[step][group] + level[step][group-(1<<step)];
          end else begin
            level[step+1][group] = level[step][group];
          end
        end
      end
      for (int unsigned group = 0; group < GROUPS; group++) begin
        r2_next[group] = level[EARLY_LEVELS][group];
      end
    end

    always_comb begin
      sum_t level[LATE_LEVELS+1][GROUPS];
      for (int unsigned group = 0; group < GROUPS; group++) begin
        level[0][group] = sum_t'(r2_q[group]);
      end
      for (int unsigned step = 0; step < LATE_LEVELS; step++) begin
        int unsigned distance;
        distance = 1 << (EARLY_LEVELS + step);
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (group >= distance) begin
            level[step+1][group] = level[step][group] + level[step][group-distance];
          end else begin
            level[step+1][group] = level[step][group];
          end
        end
      end
      for (int unsigned group = 0; group < GROUPS; group++) begin
        r3_next[group] = level[LATE_LEVELS][group];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          r2_q[group] <= '0;
          r3_q[group] <= '0;
        end
      end else begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          r2_q[group] <= r2_next[group];
          r3_q[group] <= r3_next[group];
        end
      end
    end

    // FREE VECTOR
    // Slots of R1 become free at the end of the cycle and are counted two cycles later.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_q <= '1;
      end else begin
        free_q <= (free_q & ~take[SLOTS-1:0]) | r1_q;
      end
    end

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign rsv_valid_o[bank][port] = fill_q[port] != '0;
      assign rsv_slot_o[bank][port]  = queue_q[port][0];
    end

    assign avail_o[bank] = free_q;
    assign short_o[bank] = short;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar bank = 0; bank < 2; bank++) begin : g_check
    logic [SLOTS-1:0] r2_shadow_q;
    logic [SLOTS-1:0] r3_shadow_q;
    logic [SPAN-1:0] uncounted_span;
    logic [SLOTS-1:0] named;
    logic named_twice;
    logic counts_match;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        r2_shadow_q <= '0;
        r3_shadow_q <= '0;
      end else begin
        r2_shadow_q <= g_bank[bank].r1_q;
        r3_shadow_q <= r2_shadow_q;
      end
    end

    always_comb begin
      named = '0;
      named_twice = 1'b0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned entry = 0; entry < DEPTH; entry++) begin
          if (2'(entry) < g_bank[bank].fill_q[port]) begin
            if (named[g_bank[bank].queue_q[port][entry]]) named_twice = 1'b1;
            named[g_bank[bank].queue_q[port][entry]] = 1'b1;
          end
        end
      end

      uncounted_span = '0;
      uncounted_span[SLOTS-1:0] = r2_shadow_q | r3_shadow_q;
      counts_match = 1'b1;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        int free;
        int counted;
        int uncounted;
        free = $countones(g_bank[bank].free_span[group*GROUP_SLOTS+:GROUP_SLOTS]);
        counted = int'(g_bank[bank].sum_q[group]) -
            (group == 0 ? 0 : int'(g_bank[bank].sum_q[group-1]));
        uncounted = $countones(uncounted_span[group*GROUP_SLOTS+:GROUP_SLOTS]);
        if (free != counted + uncounted) counts_match = 1'b0;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) !named_twice)
    else $error("bank %0d: one slot queued twice", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (g_bank[bank].queued & avail_o[bank]) == '0)
    else $error("bank %0d: queued slot in the free vector", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) counts_match)
    else $error("bank %0d: free bits of a group differ from its count and R2 and R3", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        g_bank[bank].take
    ) == $countones(
        g_bank[bank].served
    ))
    else $error("bank %0d: a pick found no free slot of its rank, or two picks took one", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) short_o[bank] == '0)
    else $error("bank %0d: requests beyond the prefix sums", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (release_i[bank] & (avail_o[bank] | g_bank[bank].queued | g_bank[bank].take[SLOTS-1:0] |
        g_bank[bank].r1_q)) == '0)
    else $error("bank %0d: released slot that is free, queued, picked or in R1", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (consume_i[bank] & ~rsv_valid_o[bank]) == '0)
    else $error("bank %0d: reservation taken from an empty queue", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_i[bank] |-> consume_i[bank] == '0 && release_i[bank] == '0)
    else $error("bank %0d: clear mark while a slot is taken or released", bank);

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          3'(g_bank[bank].fill_q[port]) + 3'(g_bank[bank].request_q[port]) <= 3'(DEPTH))
      else $error("bank %0d: queue and request of port %0d over two", bank, port);
    end
  end
`endif

endmodule
