// Candidate slot pool of the duplicate remover with one reserved slot per port and bank.
module tt_dedup_alloc #(
    parameter int unsigned PORTS = 9,
    parameter int unsigned SLOTS = 228,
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

  localparam int unsigned TALLY_W = $clog2(PORTS + 2);
  localparam int unsigned LEVELS = $clog2(SLOTS);

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [TALLY_W-1:0] count_t;

  function automatic count_t saturate(logic [TALLY_W:0] sum);
    return sum > (TALLY_W + 1)'(PORTS + 1) ? count_t'(PORTS + 1) : sum[TALLY_W-1:0];
  endfunction

  logic [1:0][SLOTS-1:0] avail_q;  // free and not reserved
  logic [1:0][PORTS-1:0] rsv_valid_q;
  slot_t rsv_slot_q[2][PORTS];

  logic [1:0][PORTS-1:0] found;
  slot_t offer[2][PORTS];
  logic [1:0][PORTS-1:0] need;
  logic [1:0][PORTS-1:0] refill;
  slot_t refill_slot[2][PORTS];
  logic [1:0][SLOTS-1:0] take;
  logic [1:0][SLOTS-1:0] reserved;

  // LOWEST FREE SLOTS
  // A parallel prefix count over the free vector marks the k-th lowest free slot for every k below
  // PORTS. It saturates one above PORTS, so the count PORTS still marks a single slot. It reads
  // registers only, which keeps it off the intake path.
  for (genvar bank = 0; bank < 2; bank++) begin : g_offer
    count_t prefix[LEVELS+1][SLOTS];

    always_comb begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        prefix[0][slot] = count_t'(avail_q[bank][slot]);
      end
      for (int unsigned level = 0; level < LEVELS; level++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (slot >= (1 << level)) begin
            prefix[level+1][slot] =
                saturate({1'b0, prefix[level][slot]} + {1'b0, prefix[level][slot-(1<<level)]});
          end else begin
            prefix[level+1][slot] = prefix[level][slot];
          end
        end
      end
    end

    always_comb begin
      for (int unsigned rank = 0; rank < PORTS; rank++) begin
        found[bank][rank] = 1'b0;
        offer[bank][rank] = '0;
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (avail_q[bank][slot] && prefix[LEVELS][slot] == count_t'(rank + 1)) begin
            found[bank][rank] = 1'b1;
            offer[bank][rank] |= slot_t'(slot);
          end
        end
      end
    end
  end

  // REFILL
  // The k-th port that needs a slot in this cycle takes the k-th lowest free slot.
  always_comb begin
    take = '0;
    reserved = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      count_t order;
      order = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        need[bank][port] = !rsv_valid_q[bank][port] || consume_i[bank][port];
        refill[bank][port] = 1'b0;
        refill_slot[bank][port] = '0;
        for (int unsigned rank = 0; rank < PORTS; rank++) begin
          if (order == count_t'(rank)) begin
            refill[bank][port] = need[bank][port] && found[bank][rank] && !clear_i[bank];
            refill_slot[bank][port] = offer[bank][rank];
          end
        end
        if (need[bank][port]) order = order + 1'b1;
        if (refill[bank][port]) take[bank][refill_slot[bank][port]] = 1'b1;
        if (rsv_valid_q[bank][port]) reserved[bank][rsv_slot_q[bank][port]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_valid_q <= '0;
      avail_q     <= '1;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (refill[bank][port]) begin
            rsv_valid_q[bank][port] <= 1'b1;
          end else if (consume_i[bank][port]) begin
            rsv_valid_q[bank][port] <= 1'b0;
          end
        end
        // A clear frees every slot of the bank but the reserved ones, which stay valid.
        if (clear_i[bank]) begin
          avail_q[bank] <= ~reserved[bank];
        end else begin
          avail_q[bank] <= (avail_q[bank] & ~take[bank]) | release_i[bank];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (refill[bank][port]) begin
          rsv_slot_q[bank][port] <= refill_slot[bank][port];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        rsv_slot_o[bank][port] = rsv_slot_q[bank][port];
        short_o[bank][port] = need[bank][port] && !refill[bank][port] && !clear_i[bank];
      end
    end
  end

  assign rsv_valid_o = rsv_valid_q;
  assign avail_o = avail_q;

  // ASSERTIONS
  for (genvar bank = 0; bank < 2; bank++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) (take[bank] & ~avail_q[bank]) == '0)
    else $error("slot of bank %0d taken while not available", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (release_i[bank] & (avail_q[bank] | reserved[bank])) == '0)
    else $error("slot of bank %0d released while free or reserved", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        take[bank]
    ) == $countones(
        refill[bank]
    ))
    else $error("two ports of bank %0d took one slot", bank);
  end

endmodule
