// Formal harness of the slot bookkeeping, claim rule and survivor set of tt_dedup at four layers.
module tt_dedup_formal
  import tt_pkg::*;
#(
    parameter int unsigned SEGS = 2,
    // 0 every property, 1 shared segments, 2 final flag, 3 survivor set, 4 slots and claims with
    // every induction lemma, 5 slot bookkeeping with its own lemmas, 6 shared segments with the
    // slot and store lemmas, 7 survivor set with every induction lemma and the claim lemmas
    parameter int unsigned CHECK = 0,
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: 3,
        segs_per_link: SEGS,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned PORTS = tt_ports(BUILD),
    localparam int unsigned LAYERS = BUILD.layers
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     ev_open_i,
    input tt_tag_t                                  ev_tag_i,
    input logic      [       PORTS-1:0]             cand_valid_i,
    input logic      [       PORTS-1:0]             cand_bank_i,
    input tt_segid_t [       PORTS-1:0][LAYERS-1:0] cand_segid_i,
    input logic      [MAX_CHANNELS-1:0]             event_done_i,
    input logic      [MAX_CHANNELS-1:0]             event_done_bank_i
);

  // One import per layer and side keeps the import claims and the pool small.
  localparam int unsigned EDGE_SEGS = 1;
  localparam int unsigned SLOTS = tt_slot_pool(BUILD, EDGE_SEGS);
  localparam int unsigned LIVE_BOUND = (tt_links(BUILD) * SEGS + 2 * LAYERS * EDGE_SEGS) / 4;
  localparam int unsigned LOCALS = 2 * SEGS;  // local references of one port and event
  localparam int unsigned IMPORTS = 2 * EDGE_SEGS;  // import references of one port and event
  localparam int unsigned DEPTH = LOCALS + IMPORTS;  // candidates of one port and event
  localparam int unsigned LANES = tt_lanes(BUILD);
  localparam int unsigned REF_LAYER = tt_ref_layer(BUILD, 0);
  localparam int unsigned ENTRIES = PORTS * DEPTH;
  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned ARRIVAL_W = $clog2(DEPTH + 1);
  localparam int unsigned LOCAL_W = $clog2(LOCALS + 1);
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned AGE_W = 3;
  // The last candidate leaves S2 three cycles after its intake, and final rises in the next cycle.
  localparam int unsigned SETTLE = 3;
  localparam int unsigned FINAL_BOUND = 4;
  // The flag reads the channel ends from a register, one cycle after their pulses.
  localparam int unsigned DONE_BOUND = 2;

  // Rank position of the interface specification, without forwarded words
  localparam int unsigned POS_W = $clog2(2 * SEGS + 4 * EDGE_SEGS);
  localparam int unsigned LOCAL_BASE = 2 * EDGE_SEGS;
  localparam int unsigned UPPER_BASE = 3 * EDGE_SEGS + 2 * SEGS;
  localparam int unsigned RANK_W = 4 + CHANNEL_W + LANE_W + POS_W;

  typedef logic [POS_W-1:0] position_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [SEG_W+1:0] value_t;  // source and index of a segment
  typedef value_t [LAYERS-1:0] segs_t;

  // Imports are indexed below EDGE_SEGS and local words below SEGS
  function automatic logic segid_ok(tt_segid_t segid);
    return segid.source[1] ? int'(segid.index) < EDGE_SEGS : int'(segid.index) < SEGS;
  endfunction

  function automatic rank_t rank_of(int unsigned port, position_t position);
    return {4'(LAYERS), ~CHANNEL_W'(port / LANES), ~LANE_W'(port % LANES), ~position};
  endfunction

  function automatic logic shares(segs_t left, segs_t right);
    logic found;
    found = 1'b0;
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      if (left[layer] == right[layer]) found = 1'b1;
    end
    return found;
  endfunction

  function automatic segs_t segs_of(tt_segid_t [LAYERS-1:0] segid);
    segs_t segs;
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      segs[layer] = {segid[layer].source, segid[layer].index[SEG_W-1:0]};
    end
    return segs;
  endfunction

  // REMOVER
  logic        [PORTS-1:0]                       cand_valid;
  tt_cand_t    [PORTS-1:0]                       cand;
  logic        [PORTS-1:0][      1:0]            cand_ready;
  logic        [PORTS-1:0]                       fit_valid;
  tt_fit_req_t [PORTS-1:0]                       fit_req;
  logic        [PORTS-1:0]                       fit_valid_s2;
  tt_fit_req_t [PORTS-1:0]                       fit_req_s2;
  logic        [      1:0][SLOTS-1:0]            live;
  logic        [      1:0][SLOTS-1:0][GEN_W-1:0] gen;
  logic        [      1:0]                       final_flag;

  tt_dedup #(
      .BUILD    (BUILD),
      .EDGE_SEGS(EDGE_SEGS)
  ) u_dedup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ev_open_i        (ev_open_i),
      .ev_tag_i         (ev_tag_i),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_ready_o     (cand_ready),
      .event_done_i     (event_done_i),
      .event_done_bank_i(event_done_bank_i),
      .fit_valid_o      (fit_valid_s2),
      .fit_req_o        (fit_req_s2),
      .live_o           (live),
      .gen_o            (gen),
      .final_o          (final_flag)
  );

  // The remover sends the fit request from S2 without a register. The properties below take it
  // one cycle later, where the fit pipeline registers it, with the live set it made.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_valid <= '0;
    end else begin
      fit_valid <= fit_valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    fit_req <= fit_req_s2;
  end

  // EVENT GHOST STATE
  // Per bank: an event is open, the channels that have ended it, the arrivals of every port, the
  // local references and the import references it has taken, and the cycles since the last intake
  // and since the last channel end.
  logic [      1:0]                                  open_q;
  logic [      1:0][MAX_CHANNELS-1:0]                ended_q;
  logic [      1:0][       PORTS-1:0][ARRIVAL_W-1:0] arrivals_q;
  logic [      1:0][       PORTS-1:0][  LOCAL_W-1:0] locals_q;
  logic [      1:0][       PORTS-1:0][  IMPORTS-1:0] ref_used_q;
  logic [      1:0][       AGE_W-1:0]                intake_age_q;
  logic [      1:0][       AGE_W-1:0]                ended_age_q;
  logic [      1:0]                                  clear;
  logic [PORTS-1:0]                                  accept;
  logic [      1:0]                                  all_ended;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      clear[bank] = ev_open_i && ev_tag_i.processed && ev_tag_i.be_bank == 1'(bank);
      all_ended[bank] = ended_q[bank] == '1;
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      accept[port] = cand_valid[port] && cand_ready[port][cand_bank_i[port]];
    end
  end

  // A port's reference is on the reference layer of its lane. An import reference takes its place
  // in ring order, and a local one the count of the local references before it, which rise in key
  // order.
  tt_segid_t reference[PORTS];
  logic [PORTS-1:0][$clog2(IMPORTS)-1:0] import_number;
  position_t position_in[PORTS];
  rank_t rank_in[PORTS];

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      reference[port] = cand_segid_i[port][REF_LAYER];
      import_number[port] = $clog2(IMPORTS)'(int'(reference[port].source[0]) * EDGE_SEGS
          + int'(reference[port].index) % EDGE_SEGS);
      if (reference[port].source == SOURCE_LOWER) begin
        position_in[port] = POS_W'(reference[port].index);
      end else if (reference[port].source == SOURCE_UPPER) begin
        position_in[port] = POS_W'(UPPER_BASE + int'(reference[port].index));
      end else begin
        position_in[port] = POS_W'(LOCAL_BASE + int'(locals_q[cand_bank_i[port]][port]));
      end
      rank_in[port] = rank_of(port, position_in[port]);
    end
  end

  // Candidates carry the arrival count as their reference y, so the keys of a port rise.
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      cand_valid[port] = cand_valid_i[port];
      cand[port] = '0;
      cand[port].be_bank = cand_bank_i[port];
      cand[port].channel = CHANNEL_W'(port / LANES);
      cand[port].lane = LANE_W'(port % LANES);
      cand[port].mask = MAX_LAYERS'((1 << LAYERS) - 1);
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        cand[port].segid[layer] = cand_segid_i[port][layer];
      end
      cand[port].ref_yproj = YPROJ_W'(arrivals_q[cand_bank_i[port]][port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      ended_q      <= '0;
      arrivals_q   <= '0;
      locals_q     <= '0;
      ref_used_q   <= '0;
      intake_age_q <= '0;
      ended_age_q  <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear[bank]) begin
          open_q[bank]       <= 1'b1;
          ended_q[bank]      <= '0;
          arrivals_q[bank]   <= '0;
          locals_q[bank]     <= '0;
          ref_used_q[bank]   <= '0;
          intake_age_q[bank] <= AGE_W'(FINAL_BOUND);
          ended_age_q[bank]  <= '0;
        end else begin
          for (int unsigned channel = 0; channel < MAX_CHANNELS; channel++) begin
            if (event_done_i[channel] && event_done_bank_i[channel] == 1'(bank)) begin
              ended_q[bank][channel] <= 1'b1;
            end
          end
          if (all_ended[bank] && ended_age_q[bank] != '1) begin
            ended_age_q[bank] <= ended_age_q[bank] + 1'b1;
          end
          if (intake_age_q[bank] != '1) intake_age_q[bank] <= intake_age_q[bank] + 1'b1;
          for (int unsigned port = 0; port < PORTS; port++) begin
            if (accept[port] && cand_bank_i[port] == 1'(bank)) begin
              arrivals_q[bank][port] <= arrivals_q[bank][port] + 1'b1;
              if (reference[port].source[1]) begin
                ref_used_q[bank][port][import_number[port]] <= 1'b1;
              end else begin
                locals_q[bank][port] <= locals_q[bank][port] + 1'b1;
              end
              intake_age_q[bank] <= '0;
            end
          end
        end
      end
    end
  end

  // SURVIVOR MODEL
  // Every accepted candidate is an entry of its port and arrival. Within an event a lower port
  // (lower channel) ranks higher, and within a port a lower position does. An entry is beaten once
  // any higher-ranked entry shares a segment with it, beaten or not.
  logic      [      1:0][ENTRIES-1:0] present_q;
  logic      [      1:0][ENTRIES-1:0] beaten_q;
  logic      [      1:0][ENTRIES-1:0] issued_q;
  segs_t                              segs_q      [    2] [ENTRIES];
  position_t                          position_q  [    2] [ENTRIES];
  logic  [      1:0][ENTRIES-1:0] beaten_next;
  segs_t                          segs_in     [PORTS];
  logic  [PORTS-1:0][ENTRY_W-1:0] entry_in;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      segs_in[port]  = segs_of(cand_segid_i[port]);
      entry_in[port] = ENTRY_W'(port * DEPTH + int'(arrivals_q[cand_bank_i[port]][port]));
    end
    beaten_next = beaten_q;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (accept[port]) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (present_q[cand_bank_i[port]][entry] && shares(
                  segs_in[port], segs_q[cand_bank_i[port]][entry]
              )) begin
            if (rank_of(entry / DEPTH, position_q[cand_bank_i[port]][entry]) > rank_in[port]) begin
              beaten_next[cand_bank_i[port]][entry_in[port]] = 1'b1;
            end else begin
              beaten_next[cand_bank_i[port]][entry] = 1'b1;
            end
          end
        end
        for (int unsigned other = 0; other < port; other++) begin
          if (accept[other] && cand_bank_i[other] == cand_bank_i[port] && shares(
                  segs_in[port], segs_in[other]
              )) begin
            beaten_next[cand_bank_i[port]][entry_in[port]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      beaten_q  <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear[bank]) begin
          present_q[bank] <= '0;
          beaten_q[bank]  <= '0;
        end else begin
          beaten_q[bank] <= beaten_next[bank];
          for (int unsigned port = 0; port < PORTS; port++) begin
            if (accept[port] && cand_bank_i[port] == 1'(bank)) begin
              present_q[bank][entry_in[port]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (accept[port]) begin
        segs_q[cand_bank_i[port]][entry_in[port]] <= segs_in[port];
        position_q[cand_bank_i[port]][entry_in[port]] <= position_in[port];
      end
    end
  end

  // SLOT GHOST STATE
  // The entry and segments that each slot was last issued for, and the outputs of the previous
  // cycle.
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

  logic [ENTRY_W-1:0] holder_q[2][SLOTS];
  logic [ENTRY_W-1:0] holder[2][SLOTS];
  segs_t slot_segs_q[2][SLOTS];
  segs_t slot_segs[2][SLOTS];
  logic [1:0][SLOTS-1:0] live_q;
  logic [1:0][SLOTS-1:0][GEN_W-1:0] gen_q;
  logic [1:0] final_q;
  logic [1:0] clear_q;
  logic [PORTS-1:0][ENTRY_W-1:0] fit_entry;
  logic [PORTS-1:0] fit_bank;
  logic [PORTS-1:0][SLOT_IDX_W-1:0] fit_slot;
  logic [1:0][ENTRIES-1:0] live_entry;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      fit_bank[port] = fit_req[port].cand.be_bank;
      fit_slot[port] = fit_req[port].cslot[SLOT_IDX_W-1:0];
      fit_entry[port] = ENTRY_W'(int'(fit_req[port].cand.channel) * LANES * DEPTH
          + int'(fit_req[port].cand.lane) * DEPTH + int'(fit_req[port].cand.ref_yproj[INDEX_BITS-1:0]));
    end
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        holder[bank][slot] = holder_q[bank][slot];
        slot_segs[bank][slot] = slot_segs_q[bank][slot];
      end
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (fit_valid[port]) begin
        holder[fit_bank[port]][fit_slot[port]] = fit_entry[port];
        slot_segs[fit_bank[port]][fit_slot[port]] = segs_of(fit_req[port].cand.segid[LAYERS-1:0]);
      end
    end
    live_entry = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (live[bank][slot]) live_entry[bank][holder[bank][slot]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      live_q   <= '0;
      gen_q    <= '0;
      final_q  <= '0;
      clear_q  <= '0;
    end else begin
      live_q  <= live;
      gen_q   <= gen;
      final_q <= final_flag;
      clear_q <= clear;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear[bank]) issued_q[bank] <= '0;
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (fit_valid[port]) issued_q[fit_bank[port]][fit_entry[port]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (fit_valid[port]) begin
        holder_q[fit_bank[port]][fit_slot[port]] <= fit_entry[port];
        slot_segs_q[fit_bank[port]][fit_slot[port]] <=
            segs_of(fit_req[port].cand.segid[LAYERS-1:0]);
      end
    end
  end

  // ENVIRONMENT
  /* verilator lint_off PROCASSINIT */  // the initial value marks the first cycle of the proof
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [PORTS-1:0] waiting_q;
  logic [PORTS-1:0] waiting_bank_q;
  segs_t waiting_segs_q[PORTS];

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    for (int unsigned port = 0; port < PORTS; port++) begin
      waiting_q[port] <= rst_ni && cand_valid[port] && !cand_ready[port][cand_bank_i[port]];
      waiting_bank_q[port] <= cand_bank_i[port];
      waiting_segs_q[port] <= segs_in[port];
    end
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  // A bank takes a new event once the last one is final. A port sends candidates of an open event
  // that its channel has not ended, at most one per reference entry, not in the clear cycle of the
  // bank or the clear mark cycle after it, and holds a waiting one. Any segment may be a local word
  // or an import of either side. A channel ends an event once, after the last intake of its lanes.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear[bank]) assume (!open_q[bank] || final_flag[bank]);
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned layer = 0; layer < LAYERS; layer++) begin
          assume (segid_ok(cand_segid_i[port][layer]));
        end
        if (cand_valid_i[port]) begin
          assume (open_q[cand_bank_i[port]] && !clear[cand_bank_i[port]]);
          assume (!clear_q[cand_bank_i[port]]);
          assume (!ended_q[cand_bank_i[port]][port/LANES]);
          assume (int'(arrivals_q[cand_bank_i[port]][port]) < DEPTH);
          if (reference[port].source[1]) begin
            assume (!ref_used_q[cand_bank_i[port]][port][import_number[port]]);
          end else begin
            assume (int'(locals_q[cand_bank_i[port]][port]) < LOCALS);
          end
        end
        if (waiting_q[port]) begin
          assume (cand_valid_i[port]);
          assume (cand_bank_i[port] == waiting_bank_q[port]);
          assume (segs_in[port] == waiting_segs_q[port]);
        end
      end
      for (int unsigned channel = 0; channel < MAX_CHANNELS; channel++) begin
        if (event_done_i[channel]) begin
          assume (open_q[event_done_bank_i[channel]] && !clear[event_done_bank_i[channel]]);
          assume (!ended_q[event_done_bank_i[channel]][channel]);
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            assume (!cand_valid_i[channel*LANES+lane]
                || cand_bank_i[channel*LANES+lane] != event_done_bank_i[channel]);
          end
        end
      end
    end
  end

  // ALLOCATOR CONTRACT
  // The proofs replace the allocator by a cut point, so its outputs are free. They are held to
  // what the allocator's own proof (dedup_alloc) shows: a reservation names a slot of the pool
  // that no other port of the bank has at its head and that the remover holds neither live nor in
  // S1 or S2. The remover in turn keeps the allocator's contract on the allocator's own inputs,
  // which the slot job asserts. In simulation the allocator is real and the assumptions check its
  // outputs.
  logic [1:0][SLOTS-1:0] held_q;  // taken and not released since the last clear mark
  logic [1:0][SLOTS-1:0] taken;
  logic [1:0][SLOTS-1:0] released;
  logic [1:0] clear_mark;
  logic [1:0][SLOTS-1:0] staged;  // slots in S1 and S2
  logic [1:0] heads_ok;

  always_comb begin
    taken = '0;
    staged = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      released[bank] = u_dedup.u_alloc.release_i[bank];
      clear_mark[bank] = u_dedup.u_alloc.clear_i[bank];
      heads_ok[bank] = 1'b1;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (u_dedup.u_alloc.consume_i[bank][port]
            && int'(u_dedup.rsv_slot[bank][port]) < SLOTS) begin
          taken[bank][u_dedup.rsv_slot[bank][port]] = 1'b1;
        end
        if (u_dedup.rsv_valid[bank][port]) begin
          if (int'(u_dedup.rsv_slot[bank][port]) >= SLOTS
              || held_q[bank][u_dedup.rsv_slot[bank][port]]) begin
            heads_ok[bank] = 1'b0;
          end
          for (int unsigned other = port + 1; other < PORTS; other++) begin
            if (u_dedup.rsv_valid[bank][other]
                && u_dedup.rsv_slot[bank][other] == u_dedup.rsv_slot[bank][port]) begin
              heads_ok[bank] = 1'b0;
            end
          end
        end
      end
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (u_dedup.s1_valid_q[port] && int'(u_dedup.s1_q[port].slot) < SLOTS) begin
        staged[u_dedup.s1_q[port].cand.be_bank][u_dedup.s1_q[port].slot] = 1'b1;
      end
      if (u_dedup.s2_valid_q[port] && int'(u_dedup.s2_q[port].slot) < SLOTS) begin
        staged[u_dedup.s2_q[port].cand.be_bank][u_dedup.s2_q[port].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        held_q[bank] <= clear_mark[bank] ? '0 : (held_q[bank] & ~released[bank]) | taken[bank];
      end
    end
  end

`ifdef FORMAL
  always_comb begin
`else
  always @(posedge clk_i) begin
`endif
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < 2; bank++) assume (heads_ok[bank]);
    end
  end

  // PROPERTIES
  logic check_slots;
  logic check_claims;
  logic check_live_bound;
  logic check_final;
  logic check_survivors;

  assign check_slots = CHECK == 0 || CHECK >= 4;
  assign check_claims = CHECK == 0 || CHECK == 1 || CHECK == 4 || CHECK == 6;
  assign check_live_bound = CHECK == 0 || CHECK == 1 || CHECK == 4;
  assign check_final = CHECK == 0 || CHECK == 2;
  assign check_survivors = CHECK == 0 || CHECK == 3 || CHECK == 7;

  logic [1:0][SLOTS-1:0] rise;
  logic [1:0][SLOTS-1:0] issue;
  logic [PORTS-1:0] issue_twice;
  logic [1:0] final_due;
  logic [1:0] final_allowed;
  logic [1:0][ENTRIES-1:0] survivors;
  logic [1:0] shared_live;

  always_comb begin
    issue = '0;
    issue_twice = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (fit_valid[port]) begin
        if (issue[fit_bank[port]][fit_slot[port]]) issue_twice[port] = 1'b1;
        issue[fit_bank[port]][fit_slot[port]] = 1'b1;
      end
    end
    shared_live = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      rise[bank] = live[bank] & ~live_q[bank];
      survivors[bank] = present_q[bank] & ~beaten_q[bank];
      final_due[bank] = open_q[bank] && all_ended[bank] && int'(ended_age_q[bank]) >= DONE_BOUND - 1
          && int'(intake_age_q[bank]) >= FINAL_BOUND - 1;
      final_allowed[bank] = open_q[bank] && all_ended[bank] && int'(intake_age_q[bank]) >= SETTLE - 1;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned other = slot + 1; other < SLOTS; other++) begin
          if (live[bank][slot] && live[bank][other] && shares(
                  slot_segs[bank][slot], slot_segs[bank][other]
              )) begin
            shared_live[bank] = 1'b1;
          end
        end
      end
    end
  end

  // The proofs check every cycle's own values, which the induction needs.
`ifdef FORMAL
  always_comb begin
`else
  always @(posedge clk_i) begin
`endif
    if (rst_ni) begin
      if (check_slots) begin
        // A slot is made live only while it is not live, and exactly when its candidate is issued
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (fit_valid[port]) begin
            assert (int'(fit_slot[port]) < SLOTS);
            assert (!live_q[fit_bank[port]][fit_slot[port]]);
            assert (live[fit_bank[port]][fit_slot[port]]);
            assert (gen[fit_bank[port]][fit_slot[port]] == fit_req[port].gen);
            assert (!issue_twice[port]);
          end
        end
        for (int unsigned bank = 0; bank < 2; bank++) begin
          assert ((rise[bank] & ~issue[bank]) == '0);
          // A live slot is never handed out again, so its generation holds while it stays live
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            if (live_q[bank][slot] && live[bank][slot]) begin
              assert (gen[bank][slot] == gen_q[bank][slot]);
            end
          end
          // The allocator's contract: only held slots are released, nothing is taken or released
          // in the clear mark cycle, and the remover holds its live slots and S1 and S2 only
          assert ((released[bank] & ~held_q[bank]) == '0);
          if (clear_mark[bank]) begin
            assert (u_dedup.u_alloc.consume_i[bank] == '0 && released[bank] == '0);
          end
          if (clear_mark[bank]) assert ((held_q[bank] & ~live_q[bank]) == '0);
          else assert ((held_q[bank] & ~(live[bank] | staged[bank])) == '0);
          // A slot whose generation steps this cycle was released in the last one, so it is
          // neither live nor in S1 or S2
          assert ((u_dedup.gen_step_q[bank] & (live[bank] | staged[bank])) == '0);
        end
      end

      if (check_claims) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          // Two live candidates of one event share no segment, so no more than the live bound
          // are live
          assert (!shared_live[bank]);
          if (check_live_bound) assert ($countones(live[bank]) <= LIVE_BOUND);
        end
      end

      if (check_final) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (final_flag[bank]) assert (final_allowed[bank]);
          if (final_due[bank]) assert (final_flag[bank]);
          if (final_q[bank] && !clear_q[bank]) begin
            assert (final_flag[bank]);
            assert (live[bank] == live_q[bank] && gen[bank] == gen_q[bank]);
          end
        end
      end

      if (check_survivors) begin
        // Every issue is for an accepted candidate of its own port, with its own segments, once
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (fit_valid[port]) begin
            assert (int'(fit_req[port].cand.channel) * LANES + int'(fit_req[port].cand.lane) == port);
            assert (int'($unsigned(fit_req[port].cand.ref_yproj)) < DEPTH);
            assert (present_q[fit_bank[port]][fit_entry[port]]);
            assert (!issued_q[fit_bank[port]][fit_entry[port]]);
            assert (segs_of(
                fit_req[port].cand.segid[LAYERS-1:0]
            ) == segs_q[fit_bank[port]][fit_entry[port]]);
          end
        end
        // At final the live set is the survivor set
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (final_flag[bank]) assert (live_entry[bank] == survivors[bank]);
        end
      end
    end
  end

  // INDUCTION INVARIANTS
  // An induction needs the remover's state tied to the ghost state. These lemmas name registers of
  // tt_dedup and the reservations that its allocator hands it, so they follow any change of those
  // names. The properties above use ports only.
  logic check_slot_lemmas;
  logic check_lemmas;

  assign check_slot_lemmas = CHECK == 0 || CHECK >= 4;
  assign check_lemmas = CHECK == 0 || CHECK == 4 || CHECK == 7;

  // CLAIM VIEW
  // The remover keeps the claims of local words and of imports in two arrays. The lemmas read both
  // through one view by bank, layer and segment value, in which the values past EDGE_SEGS imports
  // are never valid.
  localparam int unsigned VALUES = 4 * SEGS;  // segment values per layer and bank
  localparam int unsigned EDGE_W = EDGE_SEGS > 1 ? $clog2(EDGE_SEGS) : 1;
  localparam int unsigned HGEN_W = $clog2(PORTS * DEPTH + 1) > GEN_W ? $clog2(PORTS * DEPTH + 1)
                                                                     : GEN_W;

  logic  [           1:0][LAYERS-1:0][VALUES-1:0] view_valid;
  rank_t                                          view_rank  [2][LAYERS][VALUES];
  logic  [SLOT_IDX_W-1:0]                         view_slot  [2][LAYERS][VALUES];
  logic  [    HGEN_W-1:0]                         view_gen   [2][LAYERS][VALUES];

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        for (int unsigned value = 0; value < VALUES; value++) begin
          automatic int unsigned side = (value / SEGS) % 2;
          automatic int unsigned index = value % SEGS;
          view_valid[bank][layer][value] = 1'b0;
          view_rank[bank][layer][value]  = '0;
          view_slot[bank][layer][value]  = '0;
          view_gen[bank][layer][value]   = '0;
          if (value < 2 * SEGS) begin
            automatic int unsigned address = (2 * bank + side) * SEGS + index;
            view_valid[bank][layer][value] = u_dedup.claim_valid[layer][address];
            view_rank[bank][layer][value]  = u_dedup.claim[layer][address].rank;
            view_slot[bank][layer][value]  = u_dedup.claim[layer][address].slot;
            view_gen[bank][layer][value]   = u_dedup.claim[layer][address].gen;
          end else if (index < EDGE_SEGS) begin
            automatic int unsigned address = ((2 * bank + side) << EDGE_W) + index;
            view_valid[bank][layer][value] = u_dedup.import_claim_valid[layer][address];
            view_rank[bank][layer][value]  = u_dedup.import_claim[layer][address].rank;
            view_slot[bank][layer][value]  = u_dedup.import_claim[layer][address].slot;
            view_gen[bank][layer][value]   = u_dedup.import_claim[layer][address].gen;
          end
        end
      end
    end
  end

  // Slots that a candidate holds between its reservation and the end of S2, per bank
  logic [1:0][SLOTS-1:0] busy;
  logic [1:0] busy_twice;
  logic [PORTS-1:0][ENTRY_W-1:0] s1_entry;
  logic [PORTS-1:0][ENTRY_W-1:0] s2_entry;

  always_comb begin
    busy = '0;
    busy_twice = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (u_dedup.rsv_valid[bank][port]) begin
          if (busy[bank][u_dedup.rsv_slot[bank][port]]) busy_twice[bank] = 1'b1;
          busy[bank][u_dedup.rsv_slot[bank][port]] = 1'b1;
        end
      end
      if (u_dedup.s1_valid_q[port]) begin
        if (busy[u_dedup.s1_q[port].cand.be_bank][u_dedup.s1_q[port].slot]) begin
          busy_twice[u_dedup.s1_q[port].cand.be_bank] = 1'b1;
        end
        busy[u_dedup.s1_q[port].cand.be_bank][u_dedup.s1_q[port].slot] = 1'b1;
      end
      if (u_dedup.s2_valid_q[port]) begin
        if (busy[u_dedup.s2_q[port].cand.be_bank][u_dedup.s2_q[port].slot]) begin
          busy_twice[u_dedup.s2_q[port].cand.be_bank] = 1'b1;
        end
        busy[u_dedup.s2_q[port].cand.be_bank][u_dedup.s2_q[port].slot] = 1'b1;
      end
      s1_entry[port] = ENTRY_W'(port * DEPTH + int'(u_dedup.s1_q[port].cand.ref_yproj[INDEX_BITS-1:0]));
      s2_entry[port] = ENTRY_W'(port * DEPTH + int'(u_dedup.s2_q[port].cand.ref_yproj[INDEX_BITS-1:0]));
    end
  end

  // The proofs check every cycle's own values, which the induction needs.
`ifdef FORMAL
  always_comb begin
`else
  always @(posedge clk_i) begin
`endif
    if (rst_ni && check_slot_lemmas) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        // Reserved and in-flight slots are distinct and not live, and every live or in-flight slot
        // is held
        assert (!busy_twice[bank]);
        assert ((busy[bank] & u_dedup.live_q[bank]) == '0);
        assert (((u_dedup.live_q[bank] | staged[bank]) & ~held_q[bank]) == '0);
        // Nothing of a bank is in flight or live in its clear mark cycle, and nothing is in flight
        // while it is final
        assert (clear_mark[bank] == clear_q[bank]);
        if (clear_mark[bank]) assert (staged[bank] == '0 && u_dedup.live_q[bank] == '0);
        if (final_flag[bank]) assert (staged[bank] == '0);
        // The remover's channel ends and final flag follow the events
        assert (u_dedup.done_q[bank] == ended_q[bank]);
        if (final_flag[bank]) assert (open_q[bank] && all_ended[bank]);
        if (!open_q[bank]) assert (u_dedup.live_q[bank] == '0 && ended_q[bank] == '0);
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        // In-flight slots are of the pool, of an open event that is not final, and S2 holds the
        // generation of its slot
        if (u_dedup.s1_valid_q[port]) begin
          assert (int'(u_dedup.s1_q[port].slot) < SLOTS);
          assert (open_q[u_dedup.s1_q[port].cand.be_bank]);
          assert (!u_dedup.final_q[u_dedup.s1_q[port].cand.be_bank]);
        end
        if (u_dedup.s2_valid_q[port]) begin
          assert (int'(u_dedup.s2_q[port].slot) < SLOTS);
          assert (open_q[u_dedup.s2_q[port].cand.be_bank]);
          assert (!u_dedup.final_q[u_dedup.s2_q[port].cand.be_bank]);
          assert (u_dedup.s2_gen_q[port] == u_dedup.gen_q[u_dedup.s2_q[port].cand.be_bank][u_dedup.s2_q[port].slot]);
        end
      end
    end

    if (rst_ni && check_lemmas) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        // The entries of a port are its first arrivals
        assert ((issued_q[bank] & ~present_q[bank]) == '0);
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          assert (present_q[bank][entry] == (entry % DEPTH < int'(arrivals_q[bank][entry/DEPTH])));
        end
        // Every live slot holds the claim of each of its segments with its own generation
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (u_dedup.live_q[bank][slot]) begin
            assert (int'(holder[bank][slot]) < ENTRIES);
            assert (present_q[bank][holder[bank][slot]]);
            for (int unsigned layer = 0; layer < LAYERS; layer++) begin
              automatic value_t value = segs_q[bank][holder[bank][slot]][layer];
              assert (view_valid[bank][layer][value]);
              assert (int'(view_slot[bank][layer][value]) == slot);
              assert (view_gen[bank][layer][value] == u_dedup.gen_q[bank][slot]);
            end
          end
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (u_dedup.rsv_valid[bank][port]) assert (int'(u_dedup.rsv_slot[bank][port]) < SLOTS);
        end
        // Candidates in S1 and S2 are accepted entries of their own port, in arrival order
        if (u_dedup.s1_valid_q[port]) begin
          assert (u_dedup.s1_q[port].cand.channel == CHANNEL_W'(port / LANES));
          assert (u_dedup.s1_q[port].cand.lane == LANE_W'(port % LANES));
          assert (int'($unsigned(u_dedup.s1_q[port].cand.ref_yproj)) < DEPTH);
          assert (present_q[u_dedup.s1_q[port].cand.be_bank][s1_entry[port]]);
          assert (!issued_q[u_dedup.s1_q[port].cand.be_bank][s1_entry[port]]);
          assert (u_dedup.s1_q[port].cand.mask == MAX_LAYERS'((1 << LAYERS) - 1));
          for (int unsigned layer = 0; layer < LAYERS; layer++) begin
            assert (segid_ok(u_dedup.s1_q[port].cand.segid[layer]));
          end
          assert (segs_of(
              u_dedup.s1_q[port].cand.segid[LAYERS-1:0]
          ) == segs_q[u_dedup.s1_q[port].cand.be_bank][s1_entry[port]]);
          assert (!ended_q[u_dedup.s1_q[port].cand.be_bank][port/LANES]);
        end
        if (u_dedup.s2_valid_q[port]) begin
          assert (u_dedup.s2_q[port].cand.channel == CHANNEL_W'(port / LANES));
          assert (u_dedup.s2_q[port].cand.lane == LANE_W'(port % LANES));
          assert (int'($unsigned(u_dedup.s2_q[port].cand.ref_yproj)) < DEPTH);
          assert (present_q[u_dedup.s2_q[port].cand.be_bank][s2_entry[port]]);
          assert (!issued_q[u_dedup.s2_q[port].cand.be_bank][s2_entry[port]]);
          assert (u_dedup.s2_q[port].cand.mask == MAX_LAYERS'((1 << LAYERS) - 1));
          for (int unsigned layer = 0; layer < LAYERS; layer++) begin
            assert (segid_ok(u_dedup.s2_q[port].cand.segid[layer]));
          end
          assert (segs_of(
              u_dedup.s2_q[port].cand.segid[LAYERS-1:0]
          ) == segs_q[u_dedup.s2_q[port].cand.be_bank][s2_entry[port]]);
          if (u_dedup.s1_valid_q[port]
              && u_dedup.s1_q[port].cand.be_bank == u_dedup.s2_q[port].cand.be_bank) begin
            assert (u_dedup.s1_q[port].cand.ref_yproj > u_dedup.s2_q[port].cand.ref_yproj);
          end
        end
        if (fit_valid[port]) begin
          if (u_dedup.s2_valid_q[port] && u_dedup.s2_q[port].cand.be_bank == fit_bank[port]) begin
            assert (u_dedup.s2_q[port].cand.ref_yproj > fit_req[port].cand.ref_yproj);
          end
          if (u_dedup.s1_valid_q[port] && u_dedup.s1_q[port].cand.be_bank == fit_bank[port]) begin
            assert (u_dedup.s1_q[port].cand.ref_yproj > fit_req[port].cand.ref_yproj);
          end
          assert (open_q[fit_bank[port]] && !u_dedup.final_q[fit_bank[port]]);
          assert (fit_req[port].cand.channel == CHANNEL_W'(port / LANES));
          assert (fit_req[port].cand.lane == LANE_W'(port % LANES));
          assert (present_q[fit_bank[port]][fit_entry[port]]);
          assert (!issued_q[fit_bank[port]][fit_entry[port]]);
          assert (int'($unsigned(fit_req[port].cand.ref_yproj)) < DEPTH);
          assert (segs_of(
              fit_req[port].cand.segid[LAYERS-1:0]
          ) == segs_q[fit_bank[port]][fit_entry[port]]);
        end
      end
    end
  end

  // STORE LEMMAS
  // Every live slot holds the claim of each of the segments it was issued with, under its own slot
  // and generation. S2 holds the claims of the store and the pairwise compares of its peers.
  logic check_store_lemmas;

  assign check_store_lemmas = CHECK == 0 || CHECK >= 4;

`ifdef FORMAL
  always_comb begin
`else
  always @(posedge clk_i) begin
`endif
    if (rst_ni && check_store_lemmas) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (u_dedup.live_q[bank][slot]) begin
            for (int unsigned layer = 0; layer < LAYERS; layer++) begin
              automatic value_t value = slot_segs[bank][slot][layer];
              assert (view_valid[bank][layer][value]);
              assert (int'(view_slot[bank][layer][value]) == slot);
              assert (view_gen[bank][layer][value] == u_dedup.gen_q[bank][slot]);
            end
          end
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (u_dedup.s1_valid_q[port]) begin
          assert (u_dedup.s1_q[port].cand.mask == MAX_LAYERS'((1 << LAYERS) - 1));
          for (int unsigned layer = 0; layer < LAYERS; layer++) begin
            assert (segid_ok(u_dedup.s1_q[port].cand.segid[layer]));
          end
        end
        if (u_dedup.s2_valid_q[port]) begin
          assert (u_dedup.s2_q[port].cand.mask == MAX_LAYERS'((1 << LAYERS) - 1));
          for (int unsigned layer = 0; layer < LAYERS; layer++) begin
            assert (segid_ok(u_dedup.s2_q[port].cand.segid[layer]));
          end
        end
        if (u_dedup.s2_valid_q[port]) begin
          for (int unsigned layer = 0; layer < LAYERS; layer++) begin
            automatic logic bank = u_dedup.s2_q[port].cand.be_bank;
            automatic value_t value = {
              u_dedup.s2_q[port].cand.segid[layer].source,
              u_dedup.s2_q[port].cand.segid[layer].index[SEG_W-1:0]
            };
            assert (u_dedup.s2_claim_valid_q[port][layer] == view_valid[bank][layer][value]);
            if (u_dedup.s2_claim_valid_q[port][layer]) begin
              assert (u_dedup.s2_claim_q[port][layer].rank == view_rank[bank][layer][value]);
              assert (u_dedup.s2_claim_q[port][layer].slot == view_slot[bank][layer][value]);
              assert (u_dedup.s2_claim_q[port][layer].gen == view_gen[bank][layer][value]);
            end
          end
          for (int unsigned other = 0; other < PORTS; other++) begin
            if (u_dedup.s2_valid_q[other]) begin
              assert (u_dedup.s2_above_q[port][other] == (u_dedup.s2_q[port].rank > u_dedup.s2_q[other].rank));
            end
            for (int unsigned layer = 0; layer < LAYERS; layer++) begin
              assert (u_dedup.s2_share_q[port][other][layer] == (port != other
                  && u_dedup.s2_valid_q[other]
                  && u_dedup.s2_q[port].cand.be_bank == u_dedup.s2_q[other].cand.be_bank
                  && u_dedup.s2_q[port].cand.segid[layer] == u_dedup.s2_q[other].cand.segid[layer]));
            end
          end
        end
      end
    end
  end

  // CLAIM LEMMAS
  // A settled entry has left S2. Every claim holds the highest-ranked settled entry of its segment,
  // and a settled entry is live exactly when it holds every claim of its segments. A claim that
  // still names a live slot with its generation names that entry's slot.
  logic check_claim_lemmas;

  assign check_claim_lemmas = CHECK == 0 || CHECK == 7;

  rank_t entry_rank[2][ENTRIES];

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        entry_rank[bank][entry] = rank_of(entry / DEPTH, position_q[bank][entry]);
      end
    end
  end

  logic [1:0][ENTRIES-1:0] in_flight_entry;
  logic [1:0][ENTRIES-1:0] settled;
  logic [1:0][LAYERS-1:0][VALUES-1:0] used;
  logic [ENTRY_W-1:0] top[2][LAYERS][VALUES];
  logic [1:0][ENTRIES-1:0] on_top;  // holds every claim of its segments
  logic [1:0][ENTRIES-1:0] beaten_rule;
  logic [1:0][ENTRIES-1:0] issued_now;

  always_comb begin
    issued_now = issued_q;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (fit_valid[port]) issued_now[fit_bank[port]][fit_entry[port]] = 1'b1;
    end
    in_flight_entry = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (u_dedup.s1_valid_q[port]) begin
        in_flight_entry[u_dedup.s1_q[port].cand.be_bank][s1_entry[port]] = 1'b1;
      end
      if (u_dedup.s2_valid_q[port]) begin
        in_flight_entry[u_dedup.s2_q[port].cand.be_bank][s2_entry[port]] = 1'b1;
      end
    end
    settled = present_q & ~in_flight_entry;
  end

  // The blocks are split to stay within the loop unrolling limit of the proof front end.
  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        for (int unsigned value = 0; value < VALUES; value++) begin
          used[bank][layer][value] = 1'b0;
          top[bank][layer][value] = '0;
          for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
            if (settled[bank][entry] && int'(segs_q[bank][entry][layer]) == value
                && (!used[bank][layer][value]
                || entry_rank[bank][entry] > entry_rank[bank][top[bank][layer][value]])) begin
              used[bank][layer][value] = 1'b1;
              top[bank][layer][value] = ENTRY_W'(entry);
            end
          end
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        on_top[bank][entry] = 1'b1;
        for (int unsigned layer = 0; layer < LAYERS; layer++) begin
          if (int'(top[bank][layer][segs_q[bank][entry][layer]]) != entry) begin
            on_top[bank][entry] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        beaten_rule[bank][entry] = 1'b0;
        for (int unsigned other = 0; other < ENTRIES; other++) begin
          if (present_q[bank][other] && entry_rank[bank][other] > entry_rank[bank][entry]
              && shares(segs_q[bank][other], segs_q[bank][entry])) begin
            beaten_rule[bank][entry] = 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
`else
  always @(posedge clk_i) begin
`endif
    if (rst_ni && check_claim_lemmas) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        // The model's beaten flags follow the rule, and live slots hold issued entries
        assert (((beaten_q[bank] ^ beaten_rule[bank]) & present_q[bank]) == '0);
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (u_dedup.live_q[bank][slot]) assert (issued_now[bank][holder[bank][slot]]);
        end
        for (int unsigned port = 0; port < PORTS; port++) begin
          assert (int'(u_dedup.seq_q[bank][port]) == int'(locals_q[bank][port]) % LOCALS);
          assert (int'(arrivals_q[bank][port]) == int'(locals_q[bank][port])
              + $countones(ref_used_q[bank][port]));
        end
        for (int unsigned layer = 0; layer < LAYERS; layer++) begin
          for (int unsigned value = 0; value < VALUES; value++) begin
            automatic int unsigned slot = int'(view_slot[bank][layer][value]);
            assert (view_valid[bank][layer][value] == used[bank][layer][value]);
            if (used[bank][layer][value]) begin
              assert (view_rank[bank][layer][value] == entry_rank[bank][top[bank][layer][value]]);
              if (slot < SLOTS && u_dedup.live_q[bank][slot]
                  && u_dedup.gen_q[bank][slot] == view_gen[bank][layer][value]) begin
                assert (holder[bank][slot] == top[bank][layer][value]);
              end
            end
          end
        end
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (settled[bank][entry]) assert (live_entry[bank][entry] == on_top[bank][entry]);
          else assert (!live_entry[bank][entry]);
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (u_dedup.s1_valid_q[port]) begin
          assert (u_dedup.s1_q[port].rank == entry_rank[u_dedup.s1_q[port].cand.be_bank][s1_entry[port]]);
        end
        if (u_dedup.s2_valid_q[port]) begin
          assert (u_dedup.s2_q[port].rank == entry_rank[u_dedup.s2_q[port].cand.be_bank][s2_entry[port]]);
        end
      end
    end
  end

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assert property (fit_valid[port] |-> int'(fit_slot[port]) < SLOTS
        && !live_q[fit_bank[port]][fit_slot[port]]
        && live[fit_bank[port]][fit_slot[port]] && !issue_twice[port])
    else $error("port %0d made a live slot live again", port);

    assert property (fit_valid[port] |-> gen[fit_bank[port]][fit_slot[port]] == fit_req[port].gen)
    else $error("port %0d issued a slot with another generation", port);

    assert property (fit_valid[port] |->
        int'(fit_req[port].cand.channel) * LANES + int'(fit_req[port].cand.lane) == port
        && int'($unsigned(
        fit_req[port].cand.ref_yproj
    )) < DEPTH && present_q[fit_bank[port]][fit_entry[port]] &&
        !issued_q[fit_bank[port]][fit_entry[port]] && segs_of(
        fit_req[port].cand.segid[LAYERS-1:0]
    ) == segs_q[fit_bank[port]][fit_entry[port]])
    else $error("port %0d issued a candidate that was not accepted there, or twice", port);
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assert property ((rise[bank] & ~issue[bank]) == '0)
    else $error("bank %0d: slot made live without an issue", bank);

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assert property (live_q[bank][slot] && live[bank][slot] |->
          gen[bank][slot] == gen_q[bank][slot])
      else $error("bank %0d: live slot %0d handed out again", bank, slot);
    end

    assert property (!shared_live[bank])
    else $error("bank %0d: two live candidates share a segment", bank);

    assert property (final_flag[bank] |-> final_allowed[bank])
    else $error("bank %0d: final before every channel ended and every candidate settled", bank);

    assert property (final_due[bank] |-> final_flag[bank])
    else $error("bank %0d: final later than %0d cycles after the last intake", bank, FINAL_BOUND);

    assert property (final_flag[bank] && !clear[bank] |=> final_flag[bank] && $stable(
        live[bank]
    ) && $stable(
        gen[bank]
    ))
    else $error("bank %0d: live set or final flag changed while final", bank);

    assert property (final_flag[bank] |-> live_entry[bank] == survivors[bank])
    else $error("bank %0d: live set at final differs from the survivor set", bank);

    assert property ((released[bank] & ~held_q[bank]) == '0)
    else $error("bank %0d: released a slot that the remover does not hold", bank);

    assert property (clear_mark[bank] |->
        u_dedup.u_alloc.consume_i[bank] == '0 && released[bank] == '0)
    else $error("bank %0d: slot taken or released in the clear mark cycle", bank);

    assert property (clear_mark[bank] ? (held_q[bank] & ~live_q[bank]) == '0
                                      : (held_q[bank] & ~(live[bank] | staged[bank])) == '0)
    else $error("bank %0d: a held slot is neither live nor in S1 or S2", bank);

    assert property ($countones(live[bank]) <= LIVE_BOUND)
    else $error("bank %0d: more than %0d live candidates", bank, LIVE_BOUND);
  end
`endif

endmodule
