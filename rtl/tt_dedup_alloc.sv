// Candidate slot allocator of the duplicate remover, with per-port reservation queues.
module tt_dedup_alloc #(
    parameter int unsigned PORTS = 9,
    parameter int unsigned SLOTS = 237,
    parameter int unsigned GROUP_SLOTS = 16,  // a power of two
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

  localparam int unsigned GROUPS = (SLOTS + GROUP_SLOTS - 1) / GROUP_SLOTS;
  localparam int unsigned SPAN = GROUPS * GROUP_SLOTS;
  localparam int unsigned GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam int unsigned RANK_W = $clog2(GROUP_SLOTS);
  localparam int unsigned COUNT_W = $clog2(GROUP_SLOTS + 1);
  localparam int unsigned ORDER_W = $clog2(PORTS + 1);
  localparam int unsigned LEVELS = $clog2(GROUPS);
  localparam int unsigned POSITION_LEVELS = $clog2(GROUP_SLOTS);
  localparam int unsigned DEPTH = 3;  // reservation queue entries

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ORDER_W-1:0] order_t;
  typedef logic [1:0] fill_t;

  function automatic int unsigned group_size(int unsigned group);
    return SLOTS - group * GROUP_SLOTS < GROUP_SLOTS ? SLOTS - group * GROUP_SLOTS : GROUP_SLOTS;
  endfunction

  // Prefix sums only need to tell apart the first PORTS requests, so they saturate at PORTS.
  function automatic order_t saturate(logic [ORDER_W:0] sum);
    return sum > (ORDER_W + 1)'(PORTS) ? order_t'(PORTS) : sum[ORDER_W-1:0];
  endfunction

  function automatic order_t lower(order_t left, order_t right);
    return left < right ? left : right;
  endfunction

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [SLOTS-1:0] free_q;
    count_t count_q[GROUPS];
    logic [PORTS-1:0] pending_q;
    group_t pick_group_q[PORTS];
    rank_t pick_rank_q[PORTS];
    fill_t fill_q[PORTS];
    slot_t queue_q[PORTS][DEPTH];
    logic cleared_q;

    logic [SPAN-1:0] free_span;
    logic [SPAN-1:0] release_span;
    logic [PORTS-1:0] request;
    order_t order[PORTS];  // number among the requesters
    order_t requests;
    order_t prefix[GROUPS];
    order_t prefix_before[GROUPS];
    logic [PORTS-1:0][GROUPS-1:0] below;
    logic [PORTS-1:0][GROUPS-1:0] in_group;
    logic [PORTS-1:0] pick;
    logic [PORTS-1:0] short;
    group_t pick_group[PORTS];
    rank_t pick_rank[PORTS];
    count_t handed[GROUPS];
    count_t released[GROUPS];
    count_t free_count[GROUPS];
    rank_t free_below[GROUPS][GROUP_SLOTS];
    logic [PORTS-1:0][SPAN-1:0] hit;
    logic [SPAN-1:0] take;
    slot_t picked[PORTS];
    logic [SLOTS-1:0] queued;

    always_comb begin
      free_span = '0;
      release_span = '0;
      free_span[SLOTS-1:0] = free_q;
      release_span[SLOTS-1:0] = release_i[bank];
    end

    // GROUP STAGE
    // Requests come from registered state only, and none are taken in a clear cycle or the next.
    always_comb begin
      logic [ORDER_W:0] total;
      total = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        request[port] = !clear_i[bank] && !cleared_q &&
            (3'(fill_q[port]) + 3'(pending_q[port])) < 3'(DEPTH);
        order[port] = order_t'(total);
        total += (ORDER_W + 1)'(request[port]);
      end
      requests = order_t'(total);
    end

    always_comb begin
      order_t level[LEVELS+1][GROUPS];
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (int'(count_q[group]) < int'(PORTS)) begin
          level[0][group] = order_t'(count_q[group]);
        end else begin
          level[0][group] = order_t'(PORTS);
        end
      end
      for (int unsigned step = 0; step < LEVELS; step++) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (group >= (1 << step)) begin
            level[step+1][group] =
                saturate({1'b0, level[step][group]} + {1'b0, level[step][group-(1<<step)]});
          end else begin
            level[step+1][group] = level[step][group];
          end
        end
      end
      for (int unsigned group = 0; group < GROUPS; group++) begin
        prefix[group] = level[LEVELS][group];
        prefix_before[group] = group == 0 ? '0 : level[LEVELS][group-1];
      end
    end

    // The k-th requester takes rank k - prefix_before[g] of the first group g whose prefix sum is
    // above k.
    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        order_t base;
        for (int unsigned group = 0; group < GROUPS; group++) begin
          below[port][group] = order[port] < prefix[group];
          in_group[port][group] = below[port][group] && (group == 0 || !below[port][group-1]);
        end
        base = '0;
        pick_group[port] = '0;
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (in_group[port][group]) begin
            base |= prefix_before[group];
            pick_group[port] |= group_t'(group);
          end
        end
        pick_rank[port] = rank_t'(order[port]) - rank_t'(base);
      end
    end

    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        pick[port]  = request[port] && below[port][GROUPS-1];
        short[port] = request[port] && !below[port][GROUPS-1];
      end
    end

    // COUNT UPDATE
    always_comb begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        handed[group] = count_t'(lower(requests, prefix[group])) -
            count_t'(lower(requests, prefix_before[group]));
        released[group] = count_t'($countones(release_span[group*GROUP_SLOTS+:GROUP_SLOTS]));
        free_count[group] = count_t'($countones(free_span[group*GROUP_SLOTS+:GROUP_SLOTS]));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          count_q[group] <= count_t'(group_size(group));
        end
      end else begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (cleared_q) begin
            count_q[group] <= free_count[group] + released[group];
          end else begin
            count_q[group] <= count_q[group] - handed[group] + released[group];
          end
        end
      end
    end

    // A request that finds no counted slot sets no pick, and the port requests again in the next
    // cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
        cleared_q <= 1'b0;
      end else begin
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (!request[port]) begin
            pending_q[port] <= 1'b0;
          end else if (below[port][GROUPS-1]) begin
            pending_q[port] <= 1'b1;
          end else begin
            pending_q[port] <= 1'b0;
          end
        end
        cleared_q <= clear_i[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (pick[port]) begin
          pick_group_q[port] <= pick_group[port];
          pick_rank_q[port]  <= pick_rank[port];
        end
      end
    end

    // SLOT STAGE
    // Each pending pick takes the free slot of its rank within its group.
    always_comb begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        rank_t level[POSITION_LEVELS+1][GROUP_SLOTS];
        for (int unsigned position = 0; position < GROUP_SLOTS; position++) begin
          level[0][position] = position == 0 ? '0 :
              rank_t'(free_span[group*GROUP_SLOTS+position-1]);
        end
        for (int unsigned step = 0; step < POSITION_LEVELS; step++) begin
          for (int unsigned position = 0; position < GROUP_SLOTS; position++) begin
            if (position >= (1 << step)) begin
              level[step+1][position] = level[step][position] + level[step][position-(1<<step)];
            end else begin
              level[step+1][position] = level[step][position];
            end
          end
        end
        for (int unsigned position = 0; position < GROUP_SLOTS; position++) begin
          free_below[group][position] = level[POSITION_LEVELS][position];
        end
      end
    end

    always_comb begin
      take = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        picked[port] = '0;
        for (int unsigned group = 0; group < GROUPS; group++) begin
          for (int unsigned position = 0; position < GROUP_SLOTS; position++) begin
            hit[port][group*GROUP_SLOTS+position] = pending_q[port] &&
                pick_group_q[port] == group_t'(group) && free_span[group*GROUP_SLOTS+position] &&
                free_below[group][position] == pick_rank_q[port];
            if (hit[port][group*GROUP_SLOTS+position]) begin
              picked[port] |= slot_t'(group * GROUP_SLOTS + position);
            end
          end
        end
        take |= hit[port];
      end
    end

    // RESERVATION QUEUES
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned port = 0; port < PORTS; port++) fill_q[port] <= '0;
      end else begin
        for (int unsigned port = 0; port < PORTS; port++) begin
          fill_q[port] <= fill_q[port] - fill_t'(consume_i[bank][port]) + fill_t'(pending_q[port]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        fill_t tail;
        tail = fill_q[port] - fill_t'(consume_i[bank][port]);
        if (consume_i[bank][port]) begin
          for (int unsigned entry = 0; entry + 1 < DEPTH; entry++) begin
            queue_q[port][entry] <= queue_q[port][entry+1];
          end
        end
        if (pending_q[port]) begin
          queue_q[port][tail] <= picked[port];
        end
      end
    end

    // FREE VECTOR
    // A clear returns every slot of the bank except the reserved ones and the picks of the cycle,
    // so reservations stay valid across events.
    always_comb begin
      queued = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned entry = 0; entry < DEPTH; entry++) begin
          if (2'(entry) < fill_q[port]) queued[queue_q[port][entry]] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_q <= '1;
      end else if (clear_i[bank]) begin
        free_q <= ~(queued | take[SLOTS-1:0]);
      end else begin
        free_q <= (free_q & ~take[SLOTS-1:0]) | release_i[bank];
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
    logic [SLOTS-1:0] owned;
    logic owned_twice;
    logic counts_match;
    int unsigned picks_of[GROUPS];

    always_comb begin
      owned = '0;
      owned_twice = 1'b0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned entry = 0; entry < 3; entry++) begin
          if (2'(entry) < g_bank[bank].fill_q[port]) begin
            if (owned[g_bank[bank].queue_q[port][entry]]) owned_twice = 1'b1;
            owned[g_bank[bank].queue_q[port][entry]] = 1'b1;
          end
        end
        if (g_bank[bank].pending_q[port]) begin
          if (owned[g_bank[bank].picked[port]]) owned_twice = 1'b1;
          owned[g_bank[bank].picked[port]] = 1'b1;
        end
      end
      counts_match = 1'b1;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        picks_of[group] = 0;
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (g_bank[bank].pending_q[port] && g_bank[bank].pick_group_q[port] == group_t'(group))
          begin
            picks_of[group]++;
          end
        end
        if (int'(g_bank[bank].free_count[group]) != int'(g_bank[bank].count_q[group]) +
            int'(picks_of[group])) begin
          counts_match = 1'b0;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) !owned_twice)
    else $error("bank %0d: one slot reserved or picked for two ports", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (g_bank[bank].queued & avail_o[bank]) == '0)
    else $error("bank %0d: reserved slot in the free vector", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        g_bank[bank].take
    ) == $countones(
        g_bank[bank].pending_q
    ))
    else $error("bank %0d: a pick found no free slot of its rank", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !g_bank[bank].cleared_q |-> counts_match)
    else $error("bank %0d: group counts differ from the free vector less the picks", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) short_o[bank] == '0)
    else $error("bank %0d: requests beyond the group counts", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (release_i[bank] & (avail_o[bank] | g_bank[bank].queued | g_bank[bank].take[SLOTS-1:0]))
        == '0)
    else $error("bank %0d: released slot that is free, reserved or picked", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (consume_i[bank] & ~rsv_valid_o[bank]) == '0)
    else $error("bank %0d: reservation taken from an empty queue", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_i[bank] |-> consume_i[bank] == '0 && release_i[bank] == '0)
    else $error("bank %0d: cleared while a slot is taken or released", bank);

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          3'(g_bank[bank].fill_q[port]) + 3'(g_bank[bank].pending_q[port]) <= 3'(3))
      else $error("bank %0d: queue of port %0d over three", bank, port);
    end
  end
`endif

endmodule
