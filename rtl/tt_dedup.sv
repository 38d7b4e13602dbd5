// Duplicate remover: per-segment claims, candidate slots and live-on-arrival fit issue.
module tt_dedup
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD = TT_BUILD_DEFAULT,
    localparam int unsigned SLOTS = tt_cand_slots(BUILD)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 ev_open_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the processed flag and the bank are needed
    input  tt_tag_t                                              ev_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [MAX_CHANNELS-1:0]                       cand_valid_i,
    input  tt_cand_t    [MAX_CHANNELS-1:0]                       cand_i,
    output logic        [MAX_CHANNELS-1:0]                       cand_ready_o,
    input  logic        [MAX_CHANNELS-1:0]                       event_done_i,
    input  logic        [MAX_CHANNELS-1:0]                       event_done_bank_i,
    output logic        [MAX_CHANNELS-1:0]                       fit_valid_o,
    output tt_fit_req_t [MAX_CHANNELS-1:0]                       fit_req_o,
    output logic        [             1:0][SLOTS-1:0]            live_o,
    output logic        [             1:0][SLOTS-1:0][GEN_W-1:0] gen_o,
    output logic        [             1:0]                       final_o
);

  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam int unsigned LANES = tt_lanes(BUILD);
  localparam logic [MAX_LAYERS-1:0] LAYER_MASK = MAX_LAYERS'((1 << LAYERS) - 1);
  localparam int unsigned CLAIMS = 2 * SEGS;  // claims per layer and bank
  localparam int unsigned ENTRIES = 2 * CLAIMS;  // claims per layer, both banks
  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned CLAIM_W = SEG_W + 1;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned CLASSES = 3;  // slot classes, one search each per cycle
  localparam int unsigned CLASS_SIZE = (SLOTS + CLASSES - 1) / CLASSES;
  // The claim generation counts past the largest number of candidates of one event and never
  // wraps within an event. Only its low GEN_W bits leave the block.
  localparam int unsigned MAX_CANDS = CHANNELS * LANES * tt_stream_depth(BUILD);
  localparam int unsigned HGEN_W = $clog2(MAX_CANDS + 1) > GEN_W ? $clog2(MAX_CANDS + 1) : GEN_W;

  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef logic [HGEN_W-1:0] hgen_t;
  typedef logic [CLAIM_W-1:0] claim_addr_t;
  typedef logic [CLAIM_W:0] entry_t;  // bank and claim address

  typedef struct packed {
    tt_rank_t rank;
    logic     held;  // a live candidate holds the claim
    slot_t    slot;
    hgen_t    gen;
  } claim_t;

  typedef struct packed {
    tt_cand_t cand;
    tt_rank_t rank;
    slot_t    slot;
    hgen_t    gen;
  } stage_t;

  function automatic claim_addr_t claim_addr(tt_segid_t segid);
    return {segid.half, segid.index[SEG_W-1:0]};
  endfunction

  function automatic entry_t claim_entry(logic bank, tt_segid_t segid);
    return {bank, claim_addr(segid)};
  endfunction

  // BANK CLEAR
  logic [1:0] clear;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      clear[bank] = ev_open_i && ev_tag_i.processed && ev_tag_i.be_bank == 1'(bank);
    end
  end

  // SLOT STATE
  logic [1:0][SLOTS-1:0] live_q;
  logic [1:0][SLOTS-1:0] avail_q;  // free and not reserved
  hgen_t gen_q[2][SLOTS];

  // SLOT RESERVATIONS
  // Every channel holds one free slot per bank, which keeps the allocation out of the claim loop.
  // A candidate dropped on arrival gives its slot back. Reservations stay valid across a clear.
  logic [1:0][CHANNELS-1:0] rsv_valid_q;
  slot_t rsv_slot_q[2][CHANNELS];
  hgen_t rsv_gen_q[2][CHANNELS];
  logic [1:0] rotate_q;

  logic [1:0][CLASSES-1:0] class_found;
  slot_t class_slot[2][CLASSES];
  hgen_t class_gen[2][CLASSES];
  logic [1:0][CHANNELS-1:0] consume;
  logic [1:0][CHANNELS-1:0] refill;
  slot_t refill_slot[2][CHANNELS];
  hgen_t refill_gen[2][CHANNELS];
  logic [CHANNELS-1:0] accept;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_ready
    assign cand_ready_o[channel] = rsv_valid_q[cand_i[channel].be_bank][channel];
    assign accept[channel] = cand_valid_i[channel] && cand_ready_o[channel];
  end

  // Class k holds every third slot from k on and offers its lowest available one.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_search
    for (genvar class_id = 0; class_id < CLASSES; class_id++) begin : g_class
      logic [CLASS_SIZE-1:0] vector;
      logic [CLASS_SIZE-1:0] lowest;

      always_comb begin
        vector = '0;
        for (int unsigned pos = 0; pos < CLASS_SIZE; pos++) begin
          if (CLASSES * pos + class_id < SLOTS) begin
            vector[pos] = avail_q[bank][CLASSES*pos+class_id];
          end
        end
      end

      assign lowest = vector & (~vector + 1'b1);

      always_comb begin
        class_found[bank][class_id] = |vector;
        class_slot[bank][class_id]  = '0;
        class_gen[bank][class_id]   = '0;
        for (int unsigned pos = 0; pos < CLASS_SIZE; pos++) begin
          if (CLASSES * pos + class_id < SLOTS && lowest[pos]) begin
            class_slot[bank][class_id] |= slot_t'(CLASSES * pos + class_id);
            class_gen[bank][class_id] |= gen_q[bank][CLASSES*pos+class_id];
          end
        end
      end
    end
  end

  // Channel c takes class (c + rotate) mod 3 to drain the classes evenly.
  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        logic [1:0] class_id;
        class_id = 2'((channel + int'(rotate_q)) % CLASSES);
        consume[bank][channel] = accept[channel] && cand_i[channel].be_bank == 1'(bank);
        refill[bank][channel] = !clear[bank] && class_found[bank][class_id] &&
            (!rsv_valid_q[bank][channel] || consume[bank][channel]);
        refill_slot[bank][channel] = class_slot[bank][class_id];
        refill_gen[bank][channel] = class_gen[bank][class_id];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_valid_q <= '0;
      rotate_q    <= '0;
    end else begin
      rotate_q <= rotate_q == 2'd2 ? 2'd0 : rotate_q + 2'd1;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
          if (refill[bank][channel]) begin
            rsv_valid_q[bank][channel] <= 1'b1;
          end else if (consume[bank][channel]) begin
            rsv_valid_q[bank][channel] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        if (refill[bank][channel]) begin
          rsv_slot_q[bank][channel] <= refill_slot[bank][channel];
          rsv_gen_q[bank][channel]  <= refill_gen[bank][channel];
        end
      end
    end
  end

  // INTAKE
  logic [CHANNELS-1:0] s1_valid_q;
  stage_t s1_q[CHANNELS];
  tt_rank_t rank_in[CHANNELS];

  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      rank_in[channel] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (cand_i[channel].lane == LANE_W'(lane)) begin
          rank_in[channel] = tt_cand_rank(cand_i[channel], tt_ref_layer(BUILD, lane));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      if (accept[channel]) begin
        s1_q[channel].cand <= cand_i[channel];
        s1_q[channel].rank <= rank_in[channel];
        s1_q[channel].slot <= rsv_slot_q[cand_i[channel].be_bank][channel];
        s1_q[channel].gen  <= rsv_gen_q[cand_i[channel].be_bank][channel];
      end
    end
  end

  // CLAIM STORE
  // Each claim is a separate register with a decoded write enable and is read through an AND-OR
  // select. Written as one indexed array, the store is inferred as a memory per bank, far above
  // the limit for arrays outside macros.
  logic [LAYERS-1:0][ENTRIES-1:0] claim_valid;
  claim_t [LAYERS-1:0][ENTRIES-1:0] claim;

  logic [CHANNELS-1:0][LAYERS-1:0] write_en;
  claim_t write_data[CHANNELS];

  // STAGE 1: CLAIM READ
  // Claims written by stage 2 in this cycle are forwarded into the read, because back-to-back
  // candidates on one segment must see each other.
  logic [CHANNELS-1:0] s2_valid_q;
  stage_t s2_q[CHANNELS];
  logic [CHANNELS-1:0][LAYERS-1:0] s2_claim_valid_q;
  claim_t s2_claim_q[CHANNELS][LAYERS];
  logic [CHANNELS-1:0][CHANNELS-1:0][LAYERS-1:0] s2_share_q;
  logic [CHANNELS-1:0][CHANNELS-1:0] s2_above_q;

  logic [CHANNELS-1:0][LAYERS-1:0] read_valid;
  claim_t read_data[CHANNELS][LAYERS];
  logic [CHANNELS-1:0][CHANNELS-1:0][LAYERS-1:0] share;
  logic [CHANNELS-1:0][CHANNELS-1:0] above;

  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        claim_addr_t address;
        logic bank;
        logic [ENTRIES-1:0] read_select;
        bank = s1_q[channel].cand.be_bank;
        address = claim_addr(s1_q[channel].cand.segid[layer]);
        read_select = ENTRIES'(1) << claim_entry(bank, s1_q[channel].cand.segid[layer]);
        read_valid[channel][layer] = |(read_select & claim_valid[layer]);
        read_data[channel][layer] = '0;
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          read_data[channel][layer] |= claim[layer][entry] & {$bits(claim_t) {read_select[entry]}};
        end
        for (int unsigned other = 0; other < CHANNELS; other++) begin
          if (write_en[other][layer] && s2_q[other].cand.be_bank == bank && claim_addr(
                  s2_q[other].cand.segid[layer]
              ) == address) begin
            read_valid[channel][layer] = 1'b1;
            read_data[channel][layer]  = write_data[other];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      for (int unsigned other = 0; other < CHANNELS; other++) begin
        above[channel][other] = s1_q[channel].rank > s1_q[other].rank;
        for (int unsigned layer = 0; layer < LAYERS; layer++) begin
          share[channel][other][layer] = channel != other && s1_valid_q[channel] &&
              s1_valid_q[other] && s1_q[channel].cand.be_bank == s1_q[other].cand.be_bank &&
              s1_q[channel].cand.mask[layer] && s1_q[other].cand.mask[layer] &&
              s1_q[channel].cand.segid[layer] == s1_q[other].cand.segid[layer];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      s2_q[channel].cand <= s1_q[channel].cand;
      s2_q[channel].rank <= s1_q[channel].rank;
      s2_q[channel].slot <= s1_q[channel].slot;
      s2_q[channel].gen  <= s1_q[channel].gen;
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        s2_claim_q[channel][layer] <= read_data[channel][layer];
      end
    end
    s2_claim_valid_q <= read_valid;
    s2_share_q       <= share;
    s2_above_q       <= above;
  end

  // STAGE 2: COMPARE AND CLAIM
  // A candidate wins a segment when it outranks the stored claim and every candidate of this
  // cycle on the same segment. It is live when it wins all of its segments.
  logic [CHANNELS-1:0][LAYERS-1:0] win;
  logic [CHANNELS-1:0] live_arrival;
  logic [CHANNELS-1:0][LAYERS-1:0] drop_request;

  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        logic beats_claim;
        logic beats_peers;
        beats_claim = !s2_claim_valid_q[channel][layer] ||
            s2_q[channel].rank > s2_claim_q[channel][layer].rank;
        beats_peers = 1'b1;
        for (int unsigned other = 0; other < CHANNELS; other++) begin
          if (s2_share_q[channel][other][layer] && !s2_above_q[channel][other]) begin
            beats_peers = 1'b0;
          end
        end
        win[channel][layer] = s2_q[channel].cand.mask[layer] && beats_claim && beats_peers;
      end
      live_arrival[channel] = s2_valid_q[channel] &&
          (win[channel] == s2_q[channel].cand.mask[LAYERS-1:0]);
      write_data[channel] = '{
          rank: s2_q[channel].rank,
          held: live_arrival[channel],
          slot: s2_q[channel].slot,
          gen: s2_q[channel].gen
      };
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        write_en[channel][layer] = s2_valid_q[channel] && win[channel][layer];
        drop_request[channel][layer] = write_en[channel][layer] &&
            s2_claim_valid_q[channel][layer] && s2_claim_q[channel][layer].held;
      end
    end
  end

  // CLAIM WRITE
  logic [LAYERS-1:0][CHANNELS-1:0][ENTRIES-1:0] write_select;

  always_comb begin
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        write_select[layer][channel] = '0;
        if (write_en[channel][layer]) begin
          write_select[layer][channel] = ENTRIES'(1) <<
              claim_entry(s2_q[channel].cand.be_bank, s2_q[channel].cand.segid[layer]);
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

      // The highest channel wins, although the rank rule lets only one channel write a claim in
      // a cycle.
      always_comb begin
        write = 1'b0;
        data  = write_data[0];
        for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
          if (write_select[layer][channel][entry]) begin
            write = 1'b1;
            data  = write_data[channel];
          end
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
  end

  // STAGE 3: SLOT UPDATE AND FIT ISSUE
  logic [CHANNELS-1:0] s3_valid_q;
  stage_t s3_q[CHANNELS];
  logic [CHANNELS-1:0] s3_live_q;
  logic [CHANNELS-1:0][LAYERS-1:0] s3_drop_q;
  logic [CHANNELS-1:0] s3_drop_bank_q;
  slot_t s3_drop_slot_q[CHANNELS][LAYERS];
  hgen_t s3_drop_gen_q[CHANNELS][LAYERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= '0;
      s3_live_q  <= '0;
      s3_drop_q  <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_live_q  <= live_arrival;
      s3_drop_q  <= drop_request;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      s3_q[channel].cand <= s2_q[channel].cand;
      s3_q[channel].rank <= s2_q[channel].rank;
      s3_q[channel].slot <= s2_q[channel].slot;
      s3_q[channel].gen <= s2_q[channel].gen;
      s3_drop_bank_q[channel] <= s2_q[channel].cand.be_bank;
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        s3_drop_slot_q[channel][layer] <= s2_claim_q[channel][layer].slot;
        s3_drop_gen_q[channel][layer]  <= s2_claim_q[channel][layer].gen;
      end
    end
  end

  // A holder is dropped only while its generation matches, which makes a stale claim harmless.
  // The read walks the slots because SLOTS is not a power of two.
  function automatic logic holder_matches(logic bank, slot_t slot, hgen_t holder_gen);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < SLOTS; index++) begin
      if (slot == slot_t'(index)) begin
        found = live_q[bank][index] && gen_q[bank][index] == holder_gen;
      end
    end
    return found;
  endfunction

  logic [1:0][SLOTS-1:0] drop;
  logic [1:0][SLOTS-1:0] give_back;
  logic [1:0][SLOTS-1:0] make_live;
  logic [1:0][SLOTS-1:0] take;
  logic [1:0][SLOTS-1:0] reserved;

  always_comb begin
    drop      = '0;
    give_back = '0;
    make_live = '0;
    take      = '0;
    reserved  = '0;
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      logic bank;
      bank = s3_drop_bank_q[channel];
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        slot_t slot;
        slot = s3_drop_slot_q[channel][layer];
        if (s3_drop_q[channel][layer] && holder_matches(
                bank, slot, s3_drop_gen_q[channel][layer]
            )) begin
          drop[bank][slot] = 1'b1;
        end
      end
      if (s3_valid_q[channel] && s3_live_q[channel]) begin
        make_live[s3_q[channel].cand.be_bank][s3_q[channel].slot] = 1'b1;
      end
      if (s3_valid_q[channel] && !s3_live_q[channel]) begin
        give_back[s3_q[channel].cand.be_bank][s3_q[channel].slot] = 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        if (refill[bank][channel]) begin
          take[bank][refill_slot[bank][channel]] = 1'b1;
        end
        if (rsv_valid_q[bank][channel]) begin
          reserved[bank][rsv_slot_q[bank][channel]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      avail_q <= '1;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          gen_q[bank][slot] <= '0;
        end
      end
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (clear[bank]) begin
          live_q[bank]  <= '0;
          avail_q[bank] <= ~reserved[bank];
        end else begin
          live_q[bank]  <= (live_q[bank] & ~drop[bank]) | make_live[bank];
          avail_q[bank] <= (avail_q[bank] & ~take[bank]) | drop[bank] | give_back[bank];
        end
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (drop[bank][slot]) begin
            gen_q[bank][slot] <= gen_q[bank][slot] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_valid_o <= '0;
    end else begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        fit_valid_o[channel] <= s3_valid_q[channel] && s3_live_q[channel];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      fit_req_o[channel].cslot <= CSLOT_W'(s3_q[channel].slot);
      fit_req_o[channel].gen   <= s3_q[channel].gen[GEN_W-1:0];
      fit_req_o[channel].cand  <= s3_q[channel].cand;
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
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      if (s1_valid_q[channel]) in_flight[s1_q[channel].cand.be_bank] = 1'b1;
      if (s2_valid_q[channel]) in_flight[s2_q[channel].cand.be_bank] = 1'b1;
      if (s3_valid_q[channel]) in_flight[s3_q[channel].cand.be_bank] = 1'b1;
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
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_i[channel] && !cand_ready_o[channel] |=>
        cand_valid_i[channel] && $stable(
        cand_i[channel]
    ))
    else $error("candidate %0d changed while waiting", channel);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_i[channel] |-> int'(cand_i[channel].lane) < LANES &&
        (cand_i[channel].mask & ~LAYER_MASK) == '0 &&
        $countones(
        cand_i[channel].mask
    ) >= BUILD.min_layers)
    else $error("candidate %0d with an impossible lane or mask", channel);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_valid_i[channel] |-> !final_q[cand_i[channel].be_bank])
    else $error("candidate %0d after its bank was final", channel);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fit_valid_o[channel] |-> live_q[fit_req_o[channel].cand.be_bank][fit_req_o[channel].cslot[SLOT_IDX_W-1:0]])
    else $error("fit issued for a slot that is not live");
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear[bank] |-> !in_flight[bank])
    else $error("bank %0d cleared with candidates in flight", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        final_q[bank] && !clear[bank] |=> $stable(
        live_q[bank]
    ))
    else $error("live set of bank %0d changed while final", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) (make_live[bank] & ~avail_q[bank] &
        ~live_q[bank]) == make_live[bank] && (take[bank] & ~avail_q[bank]) == '0)
    else $error("slot state of bank %0d inconsistent", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q[bank] & avail_q[bank]) == '0)
    else $error("slot of bank %0d both live and available", bank);
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_write_check
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      for (genvar other = channel + 1; other < CHANNELS; other++) begin : g_other
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (write_select[layer][channel] & write_select[layer][other]) == '0)
        else $error("two channels write one claim of layer %0d", layer);
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_claim_check
    for (genvar other = channel + 1; other < CHANNELS; other++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          s2_valid_q[channel] && s2_valid_q[other] |-> s2_q[channel].rank != s2_q[other].rank)
      else $error("two candidates with one rank");
    end
  end

endmodule
