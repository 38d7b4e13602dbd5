// Duplicate remover: one intake port per lane, per-segment claims and candidate slots.
module tt_dedup
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD     = TT_BUILD_DEFAULT,
    parameter  int unsigned EDGE_SEGS = tt_edge_segs(BUILD),  // smaller only in reduced proofs
    localparam int unsigned PORTS     = tt_ports(BUILD),
    localparam int unsigned SLOTS     = tt_slot_pool(BUILD, EDGE_SEGS)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 ev_open_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the processed flag and the bank are needed
    input  tt_tag_t                                              ev_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [       PORTS-1:0]                       cand_valid_i,
    input  tt_cand_t    [       PORTS-1:0]                       cand_i,
    output logic        [       PORTS-1:0][      1:0]            cand_ready_o,
    input  logic        [MAX_CHANNELS-1:0]                       event_done_i,
    input  logic        [MAX_CHANNELS-1:0]                       event_done_bank_i,
    output logic        [       PORTS-1:0]                       fit_valid_o,
    output tt_fit_req_t [       PORTS-1:0]                       fit_req_o,
    output logic        [             1:0][SLOTS-1:0]            live_o,
    output logic        [             1:0][SLOTS-1:0][GEN_W-1:0] gen_o,
    output logic        [             1:0]                       final_o
);

  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam int unsigned LANES = tt_lanes(BUILD);
  localparam logic [MAX_LAYERS-1:0] LAYER_MASK = MAX_LAYERS'((1 << LAYERS) - 1);
  // Claims of local words and of imports are kept apart, so neither address needs an add.
  localparam int unsigned CLAIMS = 2 * SEGS;  // local claims per layer and bank
  localparam int unsigned ENTRIES = 2 * CLAIMS;  // local claims per layer, both banks
  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned ENTRY_W = SEG_W + 2;
  localparam int unsigned EDGE_W = EDGE_SEGS > 1 ? $clog2(EDGE_SEGS) : 1;
  localparam int unsigned IMPORT_W = EDGE_W + 2;
  localparam int unsigned IMPORT_SPAN = 1 << IMPORT_W;  // import claims per layer, padded
  localparam int unsigned KEY_W = SEG_W > EDGE_W ? SEG_W : EDGE_W;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  // A port takes at most one candidate per entry of its reference stream in an event, and seq
  // counts the local words that were not forwarded.
  localparam int unsigned PORT_CANDS = 2 * SEGS + 2 * EDGE_SEGS;
  localparam int unsigned SEQ_W = $clog2(2 * SEGS);
  localparam int unsigned POS_W = $clog2(2 * SEGS + 4 * EDGE_SEGS);
  localparam int unsigned LIVE_BOUND = tt_live_bound(BUILD, EDGE_SEGS);
  // The generation counts past the largest number of candidates of one event, so it never wraps
  // within an event. Only its low GEN_W bits leave the block.
  localparam int unsigned MAX_CANDS = PORTS * PORT_CANDS;
  localparam int unsigned HGEN_W = $clog2(MAX_CANDS + 1) > GEN_W ? $clog2(MAX_CANDS + 1) : GEN_W;

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [HGEN_W-1:0] hgen_t;
  typedef logic [ENTRY_W-1:0] entry_t;  // bank, half and index of a local claim
  typedef logic [IMPORT_W-1:0] import_entry_t;  // bank, side and index of an import claim
  typedef logic [POS_W-1:0] position_t;

  // Compact rank, unique within an event
  typedef struct packed {
    logic [3:0]           hits;
    logic [CHANNEL_W-1:0] channel_n;
    logic [LANE_W-1:0]    lane_n;
    position_t            position_n;
  } rank_t;

  typedef struct packed {
    rank_t rank;
    slot_t slot;
    hgen_t gen;
  } claim_t;

  typedef struct packed {
    tt_cand_t cand;
    rank_t    rank;
    slot_t    slot;
  } stage_t;

  function automatic entry_t claim_entry(logic bank, tt_segid_t segid);
    return {bank, segid.source[0], segid.index[SEG_W-1:0]};
  endfunction

  function automatic import_entry_t import_entry(logic bank, tt_segid_t segid);
    return {bank, segid.source[0], segid.index[EDGE_W-1:0]};
  endfunction

  // Segment of a claim, for the forward compare
  function automatic logic [KEY_W+2:0] claim_key(logic bank, tt_segid_t segid);
    return {bank, segid.source, KEY_W'(segid.index)};
  endfunction

  function automatic logic [CHANNEL_W-1:0] port_channel(int unsigned port);
    return CHANNEL_W'(port / LANES);
  endfunction

  function automatic logic [LANE_W-1:0] port_lane(int unsigned port);
    return LANE_W'(port % LANES);
  endfunction

  // BANK CLEAR
  // The allocator sees the clear one cycle late, from the clear mark, so the open does not reach
  // its free vector in the cycle it arrives.
  logic [1:0] clear;
  logic [1:0] clear_mark_q;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      clear[bank] = ev_open_i && ev_tag_i.processed && ev_tag_i.be_bank == 1'(bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_mark_q <= '0;
    end else begin
      clear_mark_q <= clear;
    end
  end

  // SLOT STATE
  logic [1:0][SLOTS-1:0] live_q;
  hgen_t gen_q[2][SLOTS];
  logic [1:0][SLOTS-1:0] drop;
  logic [1:0][SLOTS-1:0] give_back;
  logic [1:0][SLOTS-1:0] make_live;
  logic [1:0][SLOTS-1:0] gen_step_q;  // released in the last cycle

  // Slot reads go through copies padded to a power of two, so no index passes the end.
  localparam int unsigned SLOT_SPAN = 1 << SLOT_IDX_W;
  logic [1:0][SLOT_SPAN-1:0] live_span;
  hgen_t gen_span[2][SLOT_SPAN];

  always_comb begin
    live_span = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned slot = 0; slot < SLOT_SPAN; slot++) gen_span[bank][slot] = '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        live_span[bank][slot] = live_q[bank][slot];
        gen_span[bank][slot]  = gen_q[bank][slot];
      end
    end
  end

  // SLOT ALLOCATION
  logic [1:0][PORTS-1:0] consume;
  logic [1:0][PORTS-1:0] rsv_valid;
  logic [1:0][PORTS-1:0][SLOT_IDX_W-1:0] rsv_slot;
  logic [1:0][SLOTS-1:0] avail;
  logic [1:0][PORTS-1:0] short;
  logic [PORTS-1:0] accept;

  // A port is ready for a bank while it holds a reservation of that bank. The finder applies the
  // ready of its own candidate's bank, so no path runs from cand_i to the ready.
  for (genvar port = 0; port < PORTS; port++) begin : g_ready
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assign cand_ready_o[port][bank] = rsv_valid[bank][port];
    end
    assign accept[port] = cand_valid_i[port] && rsv_valid[cand_i[port].be_bank][port];
    assign consume[0][port] = accept[port] && !cand_i[port].be_bank;
    assign consume[1][port] = accept[port] && cand_i[port].be_bank;
  end

  tt_dedup_alloc #(
      .PORTS(PORTS),
      .SLOTS(SLOTS)
  ) u_alloc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_mark_q),
      .consume_i  (consume),
      .release_i  (drop | give_back),
      .rsv_valid_o(rsv_valid),
      .rsv_slot_o (rsv_slot),
      .avail_o    (avail),
      .short_o    (short)
  );

  // STAGE 0: INTAKE AND COMPACT RANK
  // The position orders the references of a port in ring order. Local words that were not
  // forwarded arrive in key order, so their arrival count stands in for the key. The other
  // references are placed by the forwarding number or import index, which both sectors share.
  localparam int unsigned FWD_LOWER_BASE = EDGE_SEGS;
  localparam int unsigned LOCAL_BASE = 2 * EDGE_SEGS;
  localparam int unsigned FWD_UPPER_BASE = 2 * EDGE_SEGS + 2 * SEGS;
  localparam int unsigned UPPER_BASE = 3 * EDGE_SEGS + 2 * SEGS;

  logic [1:0][PORTS-1:0][SEQ_W-1:0] seq_q;
  rank_t rank_in[PORTS];
  position_t position_in[PORTS];
  logic [PORTS-1:0] counted;  // the reference is a local word that was not forwarded

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      tt_segid_t reference;
      logic [3:0] hits;
      reference = cand_i[port].segid[tt_ref_layer(BUILD, port % LANES)];
      counted[port] = !reference.source[1] && cand_i[port].ref_fwd.side == FWD_NONE;
      if (reference.source == SOURCE_LOWER) begin
        position_in[port] = POS_W'(reference.index[EDGE_W-1:0]);
      end else if (reference.source == SOURCE_UPPER) begin
        position_in[port] = POS_W'(UPPER_BASE) + POS_W'(reference.index[EDGE_W-1:0]);
      end else if (cand_i[port].ref_fwd.side == FWD_LOWER) begin
        position_in[port] = POS_W'(FWD_LOWER_BASE) + POS_W'(cand_i[port].ref_fwd.number);
      end else if (cand_i[port].ref_fwd.side == FWD_UPPER) begin
        position_in[port] = POS_W'(FWD_UPPER_BASE) + POS_W'(cand_i[port].ref_fwd.number);
      end else begin
        position_in[port] = POS_W'(LOCAL_BASE) + POS_W'(seq_q[cand_i[port].be_bank][port]);
      end
      hits = '0;
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        hits += 4'(cand_i[port].mask[layer]);
      end
      rank_in[port] = '{
          hits: hits,
          channel_n: ~port_channel(port),
          lane_n: ~port_lane(port),
          position_n: ~position_in[port]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (clear[bank]) begin
            seq_q[bank][port] <= '0;
          end else if (consume[bank][port] && counted[port]) begin
            seq_q[bank][port] <= seq_q[bank][port] + 1'b1;
          end
        end
      end
    end
  end

  logic [PORTS-1:0] s1_valid_q;
  stage_t s1_q[PORTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (accept[port]) begin
        s1_q[port].cand <= cand_i[port];
        s1_q[port].rank <= rank_in[port];
        s1_q[port].slot <= rsv_slot[cand_i[port].be_bank][port];
      end
    end
  end

  // CLAIM STORE
  // Each claim is a register of its own with a decoded write enable. Written as one indexed array,
  // the store would be inferred as a memory far above the flop limit.
  logic [LAYERS-1:0][ENTRIES-1:0] claim_valid;
  claim_t [LAYERS-1:0][ENTRIES-1:0] claim;
  logic [LAYERS-1:0][IMPORT_SPAN-1:0] import_claim_valid;  // zero past EDGE_SEGS
  claim_t [LAYERS-1:0][IMPORT_SPAN-1:0] import_claim;
  logic [PORTS-1:0][LAYERS-1:0] write_en;
  claim_t write_data[PORTS];

  // STAGE 1: CLAIM READ AND PEER COMPARE
  // The claims written by stage 2 in this cycle are forwarded into the read. The rank rule lets
  // only one port write a claim, so the forward is a one-hot select.
  logic [PORTS-1:0][LAYERS-1:0] read_valid;
  claim_t read_data[PORTS][LAYERS];
  logic [PORTS-1:0][LAYERS-1:0][PORTS-1:0] forward_match;
  logic [PORTS-1:0][PORTS-1:0][LAYERS-1:0] share;
  logic [PORTS-1:0][PORTS-1:0] above;
  hgen_t s1_gen[PORTS];

  logic [PORTS-1:0] s2_valid_q;
  stage_t s2_q[PORTS];
  hgen_t s2_gen_q[PORTS];

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        tt_segid_t segid;
        entry_t address;
        import_entry_t import_address;
        logic stored_valid;
        claim_t stored;
        claim_t forwarded;
        segid = s1_q[port].cand.segid[layer];
        address = claim_entry(s1_q[port].cand.be_bank, segid);
        import_address = import_entry(s1_q[port].cand.be_bank, segid);
        stored_valid = segid.source[1] ? import_claim_valid[layer][import_address]
                                       : claim_valid[layer][address];
        stored = segid.source[1] ? import_claim[layer][import_address] : claim[layer][address];
        forwarded = '0;
        for (int unsigned other = 0; other < PORTS; other++) begin
          forward_match[port][layer][other] = write_en[other][layer] &&
              claim_key(s2_q[other].cand.be_bank, s2_q[other].cand.segid[layer]) ==
              claim_key(s1_q[port].cand.be_bank, segid);
          forwarded |= write_data[other] & {$bits(claim_t) {forward_match[port][layer][other]}};
        end
        read_valid[port][layer] = stored_valid || |forward_match[port][layer];
        read_data[port][layer]  = |forward_match[port][layer] ? forwarded : stored;
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned other = 0; other < PORTS; other++) begin
        above[port][other] = s1_q[port].rank > s1_q[other].rank;
        for (int unsigned layer = 0; layer < LAYERS; layer++) begin
          share[port][other][layer] = port != other && s1_valid_q[port] && s1_valid_q[other] &&
              s1_q[port].cand.be_bank == s1_q[other].cand.be_bank &&
              s1_q[port].cand.mask[layer] && s1_q[other].cand.mask[layer] &&
              s1_q[port].cand.segid[layer] == s1_q[other].cand.segid[layer];
        end
      end
    end
  end

  // A reserved or in-flight slot is neither dropped nor given back before its candidate leaves S2,
  // so the generation read here is the one the candidate keeps.
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      s1_gen[port] = gen_span[s1_q[port].cand.be_bank][s1_q[port].slot];
    end
  end

  logic [PORTS-1:0][LAYERS-1:0] s2_claim_valid_q;
  claim_t s2_claim_q[PORTS][LAYERS];
  logic [PORTS-1:0][PORTS-1:0][LAYERS-1:0] s2_share_q;
  logic [PORTS-1:0][PORTS-1:0] s2_above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      s2_q[port] <= s1_q[port];
      s2_gen_q[port] <= s1_gen[port];
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        s2_claim_q[port][layer] <= read_data[port][layer];
      end
    end
    s2_claim_valid_q <= read_valid;
    s2_share_q <= share;
    s2_above_q <= above;
  end

  // STAGE 2: COMPARE, CLAIM AND DROP
  // A port wins a segment when it outranks the claim and every peer of this cycle on the segment.
  // It is live on arrival when it wins all of its segments.
  logic [PORTS-1:0][LAYERS-1:0] win;
  logic [PORTS-1:0] live_arrival;
  logic [PORTS-1:0][LAYERS-1:0] drop_request;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        logic beats_claim;
        logic beats_peers;
        beats_claim = !s2_claim_valid_q[port][layer] ||
            s2_q[port].rank > s2_claim_q[port][layer].rank;
        beats_peers = 1'b1;
        for (int unsigned other = 0; other < PORTS; other++) begin
          if (s2_share_q[port][other][layer] && !s2_above_q[port][other]) begin
            beats_peers = 1'b0;
          end
        end
        win[port][layer] = s2_q[port].cand.mask[layer] && beats_claim && beats_peers;
      end
      live_arrival[port] = s2_valid_q[port] && win[port] == s2_q[port].cand.mask[LAYERS-1:0];
      write_data[port]   = '{rank: s2_q[port].rank, slot: s2_q[port].slot, gen: s2_gen_q[port]};
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        write_en[port][layer] = s2_valid_q[port] && win[port][layer];
        drop_request[port][layer] = write_en[port][layer] && s2_claim_valid_q[port][layer];
      end
    end
  end

  // CLAIM WRITE
  logic [LAYERS-1:0][PORTS-1:0][ENTRIES-1:0] write_select;
  logic [LAYERS-1:0][PORTS-1:0][IMPORT_SPAN-1:0] import_write_select;

  always_comb begin
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        tt_segid_t segid;
        segid = s2_q[port].cand.segid[layer];
        write_select[layer][port] = '0;
        import_write_select[layer][port] = '0;
        if (write_en[port][layer] && !segid.source[1]) begin
          write_select[layer][port] = ENTRIES'(1) << claim_entry(s2_q[port].cand.be_bank, segid);
        end
        if (write_en[port][layer] && segid.source[1]) begin
          import_write_select[layer][port] = IMPORT_SPAN'(1) <<
              import_entry(s2_q[port].cand.be_bank, segid);
        end
      end
    end
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_claim_layer
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_claim
      localparam logic BANK = entry >= CLAIMS;
      logic   valid_q;
      claim_t claim_q;
      logic   write;
      claim_t data;

      always_comb begin
        write = 1'b0;
        data  = '0;
        for (int unsigned port = 0; port < PORTS; port++) begin
          write |= write_select[layer][port][entry];
          data |= write_data[port] & {$bits(claim_t) {write_select[layer][port][entry]}};
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else if (write) begin
          valid_q <= 1'b1;
        end else if (clear[BANK]) begin
          valid_q <= 1'b0;
        end
      end

      always_ff @(posedge clk_i) begin
        if (write) begin
          claim_q <= data;
        end
      end

      assign claim_valid[layer][entry] = valid_q;
      assign claim[layer][entry] = claim_q;
    end

    for (genvar entry = 0; entry < IMPORT_SPAN; entry++) begin : g_import
      localparam logic BANK = entry >= IMPORT_SPAN / 2;
      if (entry % (1 << EDGE_W) < EDGE_SEGS) begin : g_claim
        logic   valid_q;
        claim_t claim_q;
        logic   write;
        claim_t data;

        always_comb begin
          write = 1'b0;
          data  = '0;
          for (int unsigned port = 0; port < PORTS; port++) begin
            write |= import_write_select[layer][port][entry];
            data |= write_data[port] & {$bits(claim_t) {import_write_select[layer][port][entry]}};
          end
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            valid_q <= 1'b0;
          end else if (write) begin
            valid_q <= 1'b1;
          end else if (clear[BANK]) begin
            valid_q <= 1'b0;
          end
        end

        always_ff @(posedge clk_i) begin
          if (write) begin
            claim_q <= data;
          end
        end

        assign import_claim_valid[layer][entry] = valid_q;
        assign import_claim[layer][entry] = claim_q;
      end else begin : g_pad
        assign import_claim_valid[layer][entry] = 1'b0;
        assign import_claim[layer][entry] = '0;
      end
    end
  end

  // SLOT UPDATE AND FIT ISSUE
  // Holders are dropped in the same cycle as their taker is made live, so the live set stays
  // disjoint at every clock edge and no slot waits in a third stage. A holder is dropped only while
  // its generation matches, which makes a stale claim harmless. A slot given back raises its
  // generation as well, so a claim of a writer that was not live never matches the slot again.
  logic [PORTS-1:0][LAYERS-1:0] holder_live;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        holder_live[port][layer] =
            live_span[s2_q[port].cand.be_bank][s2_claim_q[port][layer].slot]
            && gen_span[s2_q[port].cand.be_bank][s2_claim_q[port][layer].slot]
            == s2_claim_q[port][layer].gen;
      end
    end
  end

  always_comb begin
    drop = '0;
    give_back = '0;
    make_live = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      logic bank;
      bank = s2_q[port].cand.be_bank;
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        if (drop_request[port][layer] && holder_live[port][layer]) begin
          drop[bank][s2_claim_q[port][layer].slot] = 1'b1;
        end
      end
      if (live_arrival[port]) make_live[bank][s2_q[port].slot] = 1'b1;
      if (s2_valid_q[port] && !live_arrival[port]) give_back[bank][s2_q[port].slot] = 1'b1;
    end
  end

  // A released slot steps its generation one cycle later, which takes the release decode out of
  // the loop through the holder check. The slot is no longer live by then, and it returns to the
  // free vector at the end of that same cycle, so S1 reads the new generation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_step_q <= '0;
    end else begin
      gen_step_q <= drop | give_back;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          gen_q[bank][slot] <= '0;
        end
      end
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear[bank]) begin
          live_q[bank] <= '0;
        end else begin
          live_q[bank] <= (live_q[bank] & ~drop[bank]) | make_live[bank];
        end
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (gen_step_q[bank][slot]) gen_q[bank][slot] <= gen_q[bank][slot] + 1'b1;
        end
      end
    end
  end

  // The fit request leaves from S2 without a register, and each fit pipeline registers it.
  assign fit_valid_o = live_arrival;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      fit_req_o[port].cslot = CSLOT_W'(s2_q[port].slot);
      fit_req_o[port].gen   = s2_gen_q[port][GEN_W-1:0];
      fit_req_o[port].cand  = s2_q[port].cand;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_gen_out
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign gen_o[bank][slot] = gen_q[bank][slot][GEN_W-1:0];
    end
  end

  assign live_o = live_q;

  // SURVIVOR SET COMPLETION
  logic [1:0][CHANNELS-1:0] done_q;
  logic [1:0] final_q;
  logic [1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (s1_valid_q[port]) in_flight[s1_q[port].cand.be_bank] = 1'b1;
      if (s2_valid_q[port]) in_flight[s2_q[port].cand.be_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= '0;
      final_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear[bank]) begin
          done_q[bank]  <= '0;
          final_q[bank] <= 1'b0;
        end else begin
          for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
            if (event_done_i[channel] && event_done_bank_i[channel] == 1'(bank)) begin
              done_q[bank][channel] <= 1'b1;
            end
          end
          if (&done_q[bank] && !in_flight[bank]) begin
            final_q[bank] <= 1'b1;
          end
        end
      end
    end
  end

  assign final_o = final_q;

  // ASSERTIONS
  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_i[port] && !accept[port] |=> cand_valid_i[port] && $stable(
        cand_i[port]
    ))
    else $error("candidate of port %0d changed while waiting", port);

    for (genvar bank = 0; bank < 2; bank++) begin : g_ready_check
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          cand_ready_o[port][bank] && !consume[bank][port] |=> cand_ready_o[port][bank])
      else $error("ready of port %0d for bank %0d fell without a take", port, bank);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_i[port] |-> cand_i[port].channel == port_channel(
        port
    ) && cand_i[port].lane == port_lane(
        port
    ))
    else
      $error(
          "candidate of channel %0d lane %0d on port %0d",
          cand_i[port].channel,
          cand_i[port].lane,
          port
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_i[port] |-> (cand_i[port].mask & ~LAYER_MASK) == '0 && $countones(
        cand_i[port].mask
    ) >= BUILD.min_layers)
    else $error("candidate of port %0d with an impossible mask", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_i[port] |-> !final_q[cand_i[port].be_bank])
    else $error("candidate of port %0d after its bank was final", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fit_valid_o[port] |=> live_q[$past(fit_req_o[port].cand.be_bank)][$past(
        fit_req_o[port].cslot[SLOT_IDX_W-1:0]
    )])
    else $error("fit issued for a slot that is not live");

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assert property (@(posedge clk_i) disable iff (!rst_ni) short[bank][port] |-> $countones(
          live_q[bank]
      ) > LIVE_BOUND)
      else
        $error(
            "slot pool of bank %0d ran dry at port %0d with %0d live",
            bank,
            port,
            $countones(
                live_q[bank]
            )
        );
    end
  end

`ifndef SYNTHESIS
  // Reference keys of one port and event strictly increase, and its positions are distinct.
  tt_key_t last_key_q[2][PORTS];
  logic [1:0][PORTS-1:0] seen_q;
  int unsigned arrivals_q[2][PORTS];
  int unsigned counted_q[2][PORTS];
  logic [(1 << POS_W)-1:0] positions_q[2][PORTS];

  function automatic tt_key_t reference_key(logic [SUB_W-1:0] sub, logic [YPROJ_W-1:0] yproj,
                                            tt_segid_t segid);
    return {sub, ~yproj[YPROJ_W-1], yproj[YPROJ_W-2:0], segid.source, segid.index};
  endfunction

  tt_key_t key_in[PORTS];

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      key_in[port] = reference_key(
        cand_i[port].ref_sub,
        cand_i[port].ref_yproj,
        cand_i[port].segid[tt_ref_layer(
          BUILD, port%LANES)]
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          arrivals_q[bank][port] <= 0;
          counted_q[bank][port] <= 0;
          positions_q[bank][port] <= '0;
        end
      end
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (consume[bank][port]) begin
            // The import claims hold EDGE_SEGS segments per side, and a forwarding number stays
            // below EDGE_SEGS as well.
            for (int unsigned layer = 0; layer < LAYERS; layer++) begin
              assert (!cand_i[port].mask[layer] || (cand_i[port].segid[layer].source[1] ?
                  int'(cand_i[port].segid[layer].index) < EDGE_SEGS :
                  int'(cand_i[port].segid[layer].index) < SEGS))
              else $error("segment index out of range on port %0d layer %0d", port, layer);
            end
            assert (cand_i[port].ref_fwd.side != 2'd3 && (cand_i[port].ref_fwd.side == FWD_NONE ||
                (int'(cand_i[port].ref_fwd.number) < EDGE_SEGS &&
                !cand_i[port].segid[tt_ref_layer(BUILD, port % LANES)].source[1])))
            else $error("reference of port %0d with a bad forwarding", port);
            assert (!seen_q[bank][port] || key_in[port] > last_key_q[bank][port])
            else $error("reference keys of port %0d do not rise", port);
            assert (!positions_q[bank][port][position_in[port]])
            else $error("position %0d taken twice on port %0d", position_in[port], port);
            assert (arrivals_q[bank][port] < PORT_CANDS
                && (!counted[port] || counted_q[bank][port] < 2 * SEGS))
            else $error("arrival count of port %0d wraps", port);
            seen_q[bank][port] <= 1'b1;
            last_key_q[bank][port] <= key_in[port];
            arrivals_q[bank][port] <= arrivals_q[bank][port] + 1;
            if (counted[port]) counted_q[bank][port] <= counted_q[bank][port] + 1;
            positions_q[bank][port][position_in[port]] <= 1'b1;
          end else if (clear[bank]) begin
            seen_q[bank][port] <= 1'b0;
            arrivals_q[bank][port] <= 0;
            counted_q[bank][port] <= 0;
            positions_q[bank][port] <= '0;
          end
        end
      end
    end
  end
`endif

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q[bank] & avail[bank]) == '0)
    else $error("slot of bank %0d both live and available", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) (make_live[bank] & (avail[bank] |
        live_q[bank])) == '0)
    else $error("slot of bank %0d made live while free or live", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) ((drop[bank] | give_back[bank]) &
        avail[bank]) == '0)
    else $error("slot of bank %0d dropped or given back while free", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) (gen_step_q[bank] & (live_q[bank] |
        drop[bank] | give_back[bank])) == '0)
    else $error("slot of bank %0d live or released again while its generation steps", bank);

    for (genvar port = 0; port < PORTS; port++) begin : g_step_check
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(s1_valid_q[port] &&
          s1_q[port].cand.be_bank == 1'(bank) && gen_step_q[bank][s1_q[port].slot]))
      else $error("slot of S1 port %0d steps its generation", port);

      assert property (@(posedge clk_i) disable iff (!rst_ni) !(s2_valid_q[port] &&
          s2_q[port].cand.be_bank == 1'(bank) && gen_step_q[bank][s2_q[port].slot]))
      else $error("slot of S2 port %0d steps its generation", port);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) clear[bank] |-> !in_flight[bank] &&
        consume[bank] == '0)
    else $error("bank %0d cleared with candidates in flight", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) final_q[bank] |-> !in_flight[bank] &&
        consume[bank] == '0)
    else $error("bank %0d final with a candidate in flight", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        final_q[bank] && !clear[bank] |=> $stable(
        live_q[bank]
    ) && $stable(
        gen_o[bank]
    ))
    else $error("live set of bank %0d changed while final", bank);
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_write_check
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      for (genvar other = port + 1; other < PORTS; other++) begin : g_other
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (write_select[layer][port] & write_select[layer][other]) == '0)
        else $error("ports %0d and %0d write one claim of layer %0d", port, other, layer);

        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (import_write_select[layer][port] & import_write_select[layer][other]) == '0)
        else $error("ports %0d and %0d write one import claim of layer %0d", port, other, layer);
      end
    end
  end

endmodule
