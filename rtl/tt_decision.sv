// Trigger decision: per-slot condition bits, survivor counts, prescalers and the contribution word.
module tt_decision
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD       = TT_BUILD_DEFAULT,
    localparam int unsigned SLOTS       = tt_cand_slots(BUILD),
    localparam int unsigned PORTS       = tt_ports(BUILD),
    localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                ev_open_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the queue entry and buffer slot are not needed here
    input  tt_tag_t                                             ev_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                dec_req_valid_i,
    input  tt_dec_req_t                                         dec_req_i,
    output logic                                                dec_req_ready_o,
    // Entries left on the old bank by a late commit
    input  logic        [QUEUE_DEPTH-1:0]                       late_entries_i,
    input  logic        [      PORTS-1:0]                       res_valid_i,
    input  tt_fit_res_t [      PORTS-1:0]                       res_i,
    input  logic        [            1:0][SLOTS-1:0]            live_i,
    input  logic        [            1:0][SLOTS-1:0][GEN_W-1:0] gen_i,
    input  logic        [            1:0]                       final_i,
    input  tt_evcfg_t   [            1:0]                       evcfg_i,
    input  tt_time_t                                            now_i,
    output logic                                                contrib_valid_o,
    output tt_contrib_t                                         contrib_o,
    output logic                                                dec_done_o,
    output logic        [     QIDX_W-1:0]                       dec_done_qidx_o,
    output logic                                                fmt_valid_o,
    output tt_fmt_req_t                                         fmt_o,
    input  logic                                                fmt_ready_i,
    input  logic                                                rec_rd_bank_i,
    input  logic        [    CSLOT_W-1:0]                       rec_rd_slot_i,
    output tt_record_t                                          rec_rd_o,
    // Ceded slots for the formatter, and the ceded tracks of each word for event counter 12
    output logic        [            1:0][SLOTS-1:0]            slot_ceded_o,
    output logic        [   TRACKS_W-1:0]                       ceded_o,
    output logic                                                late_o,
    output logic                                                trigger_o,
    output logic                                                xchg_error_o
);

  localparam int unsigned CountWidth = $clog2(SLOTS + 1);
  localparam int unsigned CountLatency = 3;  // tt_decision_popcount stages
  localparam int unsigned Counts = 2 * NUM_CONDITIONS + 3;
  localparam int unsigned SurvivorCount = 2 * NUM_CONDITIONS;
  localparam int unsigned MissingCount = 2 * NUM_CONDITIONS + 1;
  localparam int unsigned CededCount = 2 * NUM_CONDITIONS + 2;

  typedef logic [CountWidth-1:0] tt_count_t;

  // CONFIGURATION BANK PER BACK-END BANK
  logic [1:0] be_cfg_bank_q;
  logic       open_processed;

  assign open_processed = ev_open_i && ev_tag_i.processed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_cfg_bank_q <= '0;
    end else if (open_processed) begin
      be_cfg_bank_q[ev_tag_i.be_bank] <= ev_tag_i.cfg_bank;
    end
  end

  // RESULT ARRIVAL
  logic        [PORTS-1:0]                     arrive_valid_q;
  tt_fit_res_t [PORTS-1:0]                     arrive_q;
  logic        [PORTS-1:0][NUM_CONDITIONS-1:0] arrive_pass;
  logic        [PORTS-1:0]                     arrive_positive;
  logic        [PORTS-1:0]                     arrive_negative;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_valid_q <= '0;
    end else begin
      arrive_valid_q <= res_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    arrive_q <= res_i;
  end

  // Condition bits without the charge selection, which is applied when counting
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      tt_condition_t [NUM_CONDITIONS-1:0] cond;
      logic signed [QPT_W-1:0] qpt;
      logic [QPT_W:0] magnitude;
      cond = evcfg_i[be_cfg_bank_q[arrive_q[p].be_bank]].cond;
      qpt = arrive_q[p].record.qpt;
      magnitude = qpt[QPT_W-1] ? -{qpt[QPT_W-1], qpt} : {1'b0, qpt};
      for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
        logic [PID_W+3:0] pid_min;
        pid_min = cond[k].pid_thr * arrive_q[p].hits;
        arrive_pass[p][k] = magnitude <= {1'b0, cond[k].qpt_limit}
            && {1'b0, arrive_q[p].record.pid_sum} >= pid_min;
      end
      arrive_positive[p] = !qpt[QPT_W-1] && qpt != '0;
      arrive_negative[p] = qpt[QPT_W-1];
    end
  end

  // RESULT TABLE
  typedef struct packed {
    logic [GEN_W-1:0]          gen;
    logic [NUM_CONDITIONS-1:0] pass;
    logic                      positive;
    logic                      negative;
    logic                      ceded;
  } table_entry_t;

  table_entry_t                                            arrive_entry  [PORTS];
  logic         [         GEN_W-1:0]                       res_gen_q     [    2] [SLOTS];
  logic         [NUM_CONDITIONS-1:0]                       pass_q        [    2] [SLOTS];
  logic                                                    positive_q    [    2] [SLOTS];
  logic                                                    negative_q    [    2] [SLOTS];
  logic         [               1:0][SLOTS-1:0]            ceded_q;
  logic         [               1:0][SLOTS-1:0]            res_present_q;
  logic         [               1:0][SLOTS-1:0][PORTS-1:0] write_match;
  logic         [               1:0][SLOTS-1:0]            write_en;
  table_entry_t                                            write_entry   [    2] [SLOTS];

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      arrive_entry[p].gen      = arrive_q[p].gen;
      arrive_entry[p].pass     = arrive_pass[p];
      arrive_entry[p].positive = arrive_positive[p];
      arrive_entry[p].negative = arrive_negative[p];
      arrive_entry[p].ceded    = arrive_q[p].ceded;
    end
  end

  // A result is kept only if its generation is still the slot's current one. Ports in one cycle
  // always address different slots, so the write data is a one-hot AND-OR select, which keeps the
  // path short at the full port count.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        write_en[b][s]    = 1'b0;
        write_entry[b][s] = '0;
        for (int unsigned p = 0; p < PORTS; p++) begin
          write_match[b][s][p] = arrive_valid_q[p] && arrive_q[p].be_bank == 1'(b)
              && arrive_q[p].cslot == CSLOT_W'(s) && arrive_q[p].gen == gen_i[b][s];
          write_en[b][s] = write_en[b][s] | write_match[b][s][p];
          write_entry[b][s] = write_entry[b][s] | (write_match[b][s][p] ? arrive_entry[p] : '0);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_present_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (open_processed && ev_tag_i.be_bank == 1'(b)) begin
          res_present_q[b] <= '0;
        end else begin
          res_present_q[b] <= res_present_q[b] | write_en[b];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (write_en[b][s]) begin
          res_gen_q[b][s]  <= write_entry[b][s].gen;
          pass_q[b][s]     <= write_entry[b][s].pass;
          positive_q[b][s] <= write_entry[b][s].positive;
          negative_q[b][s] <= write_entry[b][s].negative;
          ceded_q[b][s]    <= write_entry[b][s].ceded;
        end
      end
    end
  end

  // TRACK RECORDS
  logic       [PORTS-1:0]              record_bank;
  logic       [PORTS-1:0][CSLOT_W-1:0] record_slot;
  tt_record_t [PORTS-1:0]              record_data;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      record_bank[p] = arrive_q[p].be_bank;
      record_slot[p] = arrive_q[p].cslot;
      record_data[p] = arrive_q[p].record;
    end
  end

  tt_decision_records #(
      .SLOTS(SLOTS),
      .PORTS(PORTS)
  ) u_records (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .keep_i        (write_match),
      .write_bank_i  (record_bank),
      .write_slot_i  (record_slot),
      .write_record_i(record_data),
      .read_bank_i   (rec_rd_bank_i),
      .read_slot_i   (rec_rd_slot_i),
      .read_record_o (rec_rd_o)
  );

  // The formatter copies only the records of live slots that are not ceded. It reads the bits
  // after the decision, when every live slot holds its current result.
  assign slot_ceded_o = ceded_q;

  // REQUEST HOLDING
  // The ready comes from the holding register alone, so the handshake marks the transfer of a
  // request and not its accept. While the register is empty the offered request is worked on
  // directly, so a request that can be accepted at once is not delayed, and only one that waits
  // is captured.
  logic        held_valid_q;
  tt_dec_req_t held_q;
  logic        req_valid;
  tt_dec_req_t req;
  logic        accept;

  assign dec_req_ready_o = !held_valid_q;
  assign req_valid       = held_valid_q || dec_req_valid_i;
  assign req             = held_valid_q ? held_q : dec_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= req_valid && !accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_req_valid_i && dec_req_ready_o && !accept) begin
      held_q <= dec_req_i;
    end
  end

  // SURVIVOR COUNTS
  // The counts run every cycle on the bank of the current request. A snapshot whose
  // tag shows final and no missing result gives the counts of that event. The bank
  // select is registered because it fans out to every slot. A ceded survivor is left out of
  // the conditions and the track count and counted on its own.
  logic                                          sel_bank_q;
  tt_condition_t [NUM_CONDITIONS-1:0]            sel_cond;
  logic          [        Counts-1:0][SLOTS-1:0] count_bits;
  tt_count_t     [        Counts-1:0]            count;
  logic          [  CountLatency-1:0]            tag_final_q;
  logic          [  CountLatency-1:0]            tag_bank_q;
  logic                                          counts_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_bank_q <= 1'b0;
    end else if (req_valid) begin
      sel_bank_q <= req.be_bank;
    end
  end

  assign sel_cond = evcfg_i[be_cfg_bank_q[sel_bank_q]].cond;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      logic live;
      logic kept;
      logic current;
      live    = live_i[sel_bank_q][s];
      kept    = live && !ceded_q[sel_bank_q][s];
      current = res_present_q[sel_bank_q][s] && res_gen_q[sel_bank_q][s] == gen_i[sel_bank_q][s];
      for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
        logic charge_ok;
        case (sel_cond[k].charge)
          2'd1:    charge_ok = positive_q[sel_bank_q][s];
          2'd2:    charge_ok = negative_q[sel_bank_q][s];
          default: charge_ok = 1'b1;
        endcase
        if (sel_cond[k].pair) charge_ok = positive_q[sel_bank_q][s];
        count_bits[k][s] = kept && pass_q[sel_bank_q][s][k] && charge_ok;
        count_bits[NUM_CONDITIONS+k][s] =
            kept && pass_q[sel_bank_q][s][k] && negative_q[sel_bank_q][s];
      end
      count_bits[SurvivorCount][s] = kept;
      count_bits[MissingCount][s]  = live && !current;
      count_bits[CededCount][s]    = live && ceded_q[sel_bank_q][s];
    end
  end

  tt_decision_popcount #(
      .WIDTH (SLOTS),
      .COUNTS(Counts)
  ) u_popcount (
      .clk_i  (clk_i),
      .bits_i (count_bits),
      .count_o(count)
  );

  // A processed ev_open on a bank discards snapshots of that bank's previous event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_final_q <= '0;
      tag_bank_q  <= '0;
    end else begin
      tag_final_q[0] <= final_i[sel_bank_q] && !(open_processed && ev_tag_i.be_bank == sel_bank_q);
      tag_bank_q[0]  <= sel_bank_q;
      for (int unsigned i = 1; i < CountLatency; i++) begin
        tag_final_q[i] <= tag_final_q[i-1]
            && !(open_processed && ev_tag_i.be_bank == tag_bank_q[i-1]);
        tag_bank_q[i] <= tag_bank_q[i-1];
      end
    end
  end

  assign counts_ready = tag_final_q[CountLatency-1]
      && tag_bank_q[CountLatency-1] == req.be_bank && count[MissingCount] == '0;

  // REQUEST ACCEPT
  logic                             busy_q;
  logic                             accept_ready;
  logic                             stage1_valid_q;
  logic                             stage2_valid_q;
  tt_dec_req_t                      req1_q;
  /* verilator lint_off UNUSEDSIGNAL */  // last_time is used in stage 1 only
  tt_dec_req_t                      req2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  tt_count_t   [NUM_CONDITIONS-1:0] first_q;
  tt_count_t   [NUM_CONDITIONS-1:0] second_q;
  tt_count_t                        survivors1_q;
  tt_count_t                        survivors2_q;
  tt_count_t                        ceded1_q;
  tt_count_t                        ceded2_q;

  assign accept_ready = !busy_q && (!req.processed || counts_ready);
  assign accept = req_valid && accept_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      if (accept) begin
        busy_q <= 1'b1;
      end else if (fmt_valid_o && fmt_ready_i) begin
        busy_q <= 1'b0;
      end
      stage1_valid_q <= accept;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  // COUNTS AGAINST MINIMUM
  always_ff @(posedge clk_i) begin
    if (accept) begin
      req1_q <= req;
      for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
        first_q[k]  <= req.processed ? count[k] : '0;
        second_q[k] <= req.processed ? count[NUM_CONDITIONS+k] : '0;
      end
      survivors1_q <= req.processed ? count[SurvivorCount] : '0;
      ceded1_q     <= req.processed ? count[CededCount] : '0;
    end
  end

  tt_condition_t [NUM_CONDITIONS-1:0] req1_cond;
  logic          [NUM_CONDITIONS-1:0] raw_d;
  logic          [NUM_CONDITIONS-1:0] raw_q;
  tt_time_t                           elapsed_q;

  assign req1_cond = evcfg_i[req1_q.cfg_bank].cond;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
      logic first_ok;
      logic second_ok;
      first_ok = 32'(first_q[k]) >= 32'(req1_cond[k].min_count);
      second_ok = 32'(second_q[k]) >= 32'(req1_cond[k].min_count);
      raw_d[k]  = req1_q.processed && req1_cond[k].enable && first_ok
          && (!req1_cond[k].pair || second_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      req2_q       <= req1_q;
      raw_q        <= raw_d;
      survivors2_q <= survivors1_q;
      ceded2_q     <= ceded1_q;
      elapsed_q    <= now_i - req1_q.last_time;
    end
  end

  // PRESCALERS AND WORD
  tt_condition_t [NUM_CONDITIONS-1:0]       req2_cond;
  logic          [NUM_CONDITIONS-1:0][15:0] prescale_count_q;
  logic          [NUM_CONDITIONS-1:0]       prescaled;
  logic                                     late;
  logic                                     xchg_error;
  tt_contrib_t                              word;

  assign req2_cond = evcfg_i[req2_q.cfg_bank].cond;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
      prescaled[k] = raw_q[k] && prescale_count_q[k] == '0;
    end
  end

  // The word leaves two cycles after elapsed_q was sampled
  assign late = {1'b0, elapsed_q} + 17'd2 > {1'b0, evcfg_i[req2_q.cfg_bank].budget};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= '0;
    end else if (stage2_valid_q) begin
      for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
        if (raw_q[k]) begin
          // Counts at or past the limit wrap too, which covers a limit lowered by a commit
          if ({1'b0, prescale_count_q[k]} + 17'd1 >= {1'b0, req2_cond[k].prescale}) begin
            prescale_count_q[k] <= '0;
          end else begin
            prescale_count_q[k] <= prescale_count_q[k] + 16'd1;
          end
        end
      end
    end
  end

  // The late commit flag is read from the queue entry one cycle before the word leaves, because a
  // late COMMIT_AT write can set it after the request was taken.
  assign xchg_error = req2_q.processed && (|req2_q.xstatus
      || late_entries_i[req2_q.qidx[$clog2(QUEUE_DEPTH)-1:0]]);

  always_comb begin
    word               = '0;
    word.evnum         = req2_q.evnum;
    word.cfg_id        = req2_q.cfg_id;
    word.raw           = raw_q;
    word.prescaled     = prescaled;
    word.trigger       = |prescaled;
    word.late          = late;
    word.link_error    = req2_q.link_error;
    word.timeout       = req2_q.timeout;
    word.overflow      = !req2_q.slot_valid;
    word.not_processed = !req2_q.processed;
    word.xchg_error    = xchg_error;
    word.tracks        = 32'(survivors2_q) > 255 ? 8'd255 : 8'(survivors2_q);
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contrib_valid_o <= 1'b0;
      dec_done_o      <= 1'b0;
      late_o          <= 1'b0;
      trigger_o       <= 1'b0;
      xchg_error_o    <= 1'b0;
      ceded_o         <= '0;
      fmt_valid_o     <= 1'b0;
    end else begin
      contrib_valid_o <= stage2_valid_q;
      dec_done_o      <= stage2_valid_q;
      late_o          <= stage2_valid_q && word.late;
      trigger_o       <= stage2_valid_q && word.trigger;
      xchg_error_o    <= stage2_valid_q && word.xchg_error;
      ceded_o         <= stage2_valid_q ? TRACKS_W'(ceded2_q) : '0;
      if (stage2_valid_q) begin
        fmt_valid_o <= 1'b1;
      end else if (fmt_ready_i) begin
        fmt_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      contrib_o        <= word;
      dec_done_qidx_o  <= req2_q.qidx;
      fmt_o.processed  <= req2_q.processed;
      fmt_o.be_bank    <= req2_q.be_bank;
      fmt_o.slot_valid <= req2_q.slot_valid;
      fmt_o.slot       <= req2_q.slot;
      fmt_o.tracks     <= TRACKS_W'(survivors2_q);
      fmt_o.contrib    <= word;
      fmt_o.summary    <= req2_q.summary;
      fmt_o.xstatus    <= req2_q.xstatus;
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_req_valid_i && !dec_req_ready_o |=> dec_req_valid_i && $stable(
      dec_req_i
  ))
  else $error("decision request changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fmt_valid_o && !fmt_ready_i |=> fmt_valid_o && $stable(
      fmt_o
  ))
  else $error("formatter request changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_req_valid_i && dec_req_ready_o && !busy_q && !dec_req_i.processed |-> accept)
  else $error("not-processed request held although the decision was idle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req.processed |-> final_i[req.be_bank])
  else $error("processed event decided before its survivor set was final");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage2_valid_q |-> !fmt_valid_o)
  else $error("new word while the formatter request is still pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni) contrib_valid_o |=> !contrib_valid_o)
  else $error("contribution words back to back");

  for (genvar p = 0; p < PORTS; p++) begin : g_res_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        res_valid_i[p] |-> 32'(res_i[p].cslot) < SLOTS)
    else $error("fit result for a slot out of range");

    for (genvar q = p + 1; q < PORTS; q++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          res_valid_i[p] && res_valid_i[q] && res_i[p].be_bank == res_i[q].be_bank
          |-> res_i[p].cslot != res_i[q].cslot)
      else $error("two fit results for one slot in a cycle");
    end
  end

endmodule
