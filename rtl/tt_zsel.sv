// Z-channel selector, import queue and stream sorters of one layer.
module tt_zsel
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD = TT_BUILD_DEFAULT,
    parameter  int unsigned LAYER = 0,
    localparam int unsigned DEPTH = tt_stream_depth(BUILD)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     ev_open_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the processed flag, entry and bank are needed
    input  tt_tag_t                                  ev_tag_i,
    input  tt_close_t  [             1:0]            close_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [             1:0]            close_valid_i,
    input  logic       [             1:0]            proj_valid_i,
    input  tt_proj_t   [             1:0]            proj_i,
    input  logic       [             1:0]            imp_valid_i,    // lower and upper side
    input  tt_import_t [             1:0]            imp_i,
    input  tt_evcfg_t  [             1:0]            evcfg_i,
    input  logic                                     fe_cfg_bank_i,  // read by the assertions only
    input  logic                                     fe_start_i,
    input  logic       [MAX_CHANNELS-1:0]            walk_done_i,
    output tt_entry_t  [MAX_CHANNELS-1:0][DEPTH-1:0] stream_o,
    output logic       [MAX_CHANNELS-1:0][COUNT_W:0] count_o,
    output logic                                     import_idle_o
);

  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam logic [COUNT_W:0] FullCount = (COUNT_W + 1)'(DEPTH);
  localparam int unsigned IMPORTS = 2 * tt_edge_segs(BUILD);
  localparam int unsigned FILL_W = $clog2(IMPORTS + 1);

  // FRONT-END EVENT
  // The bank and the link enables of the front-end event are taken at its open, as the sequencer
  // takes its front-end bank, so that no register of the sequencer fans out into the selector. The
  // bank stays locked while the event is in flight, so the enables cannot change under it. These
  // flops have no keep attribute, because only a flat build can join them with the sequencer's
  // front-end bank, and there synthesis can buffer the joined net.
  logic              bank_q;
  logic [       1:0] link_enabled_q;
  logic [QIDX_W-1:0] fe_qidx_q;
  logic [       1:0] closed_q;
  logic              drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q         <= 1'b0;
      link_enabled_q <= '0;
    end else if (ev_open_i && ev_tag_i.processed) begin
      bank_q         <= ev_tag_i.cfg_bank;
      link_enabled_q <= evcfg_i[ev_tag_i.cfg_bank].link_enable[2*LAYER+:2];
    end
  end

  // WALK MASK
  // Each selector keeps its own copy of the mask of pending finder walks, so that the sorters clear
  // from local flops rather than from one net of the top. The clear comes in the cycle in which the
  // last walk ends.
  logic [CHANNELS-1:0] walk_pending_q;
  logic                clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q <= '0;
    end else if (fe_start_i) begin
      walk_pending_q <= '1;
    end else begin
      walk_pending_q <= walk_pending_q & ~walk_done_i;
    end
  end

  assign clear = |walk_pending_q && (walk_pending_q & ~walk_done_i) == '0;

  // LINK CLOSES OF THE FRONT-END EVENT
  // A disabled link sends no words, and its close is not awaited, so it counts as closed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_qidx_q <= '0;
      closed_q  <= '0;
    end else if (ev_open_i && ev_tag_i.processed) begin
      fe_qidx_q <= ev_tag_i.qidx;
      closed_q  <= '0;
    end else if (clear) begin
      closed_q <= '0;
    end else begin
      for (int link = 0; link < 2; link++) begin
        if (close_valid_i[link] && close_i[link].qidx == fe_qidx_q) begin
          closed_q[link] <= 1'b1;
        end
      end
    end
  end

  assign drain = &(closed_q | ~link_enabled_q);

  // IMPORT QUEUE
  // The head sits in entry 0, so the insertion ports read fixed registers.
  tt_import_t              queue_q     [IMPORTS];
  tt_import_t              queue_d     [IMPORTS];
  logic       [FILL_W-1:0] fill_q;
  logic       [  FILL_W:0] fill_next;
  logic       [FILL_W-1:0] kept;
  logic                    idle_q;
  logic       [       1:0] link_free;
  logic       [       1:0] wanted;
  logic       [       1:0] taken;
  logic       [       1:0] take_import;  // insertion port takes an import
  tt_import_t [       1:0] port_import;

  assign link_free = ~proj_valid_i;

  // Port 0 takes the head when its link is free, otherwise port 1 does. Only a layer whose links
  // have both closed takes two imports in a cycle.
  always_comb begin
    if (drain) begin
      wanted = 2'(link_free[0]) + 2'(link_free[1]);
    end else begin
      wanted = 2'(|link_free);
    end
    if (32'(wanted) > 32'(fill_q)) begin
      taken = 2'(fill_q);
    end else begin
      taken = wanted;
    end
    take_import[0] = link_free[0] && taken != 2'd0;
    take_import[1] = link_free[1] && taken == (link_free[0] ? 2'd2 : 2'd1);
    port_import[0] = queue_q[0];
    port_import[1] = link_free[0] ? queue_q[1] : queue_q[0];
  end

  // Shift out what was taken, then append the lower import ahead of the upper one
  always_comb begin
    kept = fill_q - FILL_W'(taken);
    for (int j = 0; j < IMPORTS; j++) begin
      queue_d[j] = queue_q[j];
      if (taken == 2'd1) begin
        queue_d[j] = j + 1 < IMPORTS ? queue_q[j+1] : '0;
      end else if (taken == 2'd2) begin
        queue_d[j] = j + 2 < IMPORTS ? queue_q[j+2] : '0;
      end
      if (imp_valid_i[0] && FILL_W'(j) == kept) begin
        queue_d[j] = imp_i[0];
      end
      if (imp_valid_i[1] && FILL_W'(j) == kept + FILL_W'(imp_valid_i[0])) begin
        queue_d[j] = imp_i[1];
      end
    end
    fill_next = (FILL_W + 1)'(kept) + (FILL_W + 1)'(imp_valid_i[0]) +
        (FILL_W + 1)'(imp_valid_i[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      idle_q <= 1'b1;
    end else if (clear) begin
      fill_q <= '0;
      idle_q <= 1'b1;
    end else begin
      fill_q <= fill_next[FILL_W-1:0];
      idle_q <= fill_next == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  assign import_idle_o = idle_q;

  // INSERTION PORTS
  // A link word has the port when there is one, otherwise the port takes an import.
  logic     [1:0] port_valid;
  tt_proj_t [1:0] port_word;

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      port_valid[link] = proj_valid_i[link] || take_import[link];
      port_word[link]  = proj_i[link];
      if (!proj_valid_i[link]) begin
        port_word[link].yproj  = port_import[link].yproj;
        port_word[link].alpha  = port_import[link].alpha;
        port_word[link].source = port_import[link].source;
        port_word[link].index  = INDEX_W'(port_import[link].index);
        port_word[link].padrow = port_import[link].padrow;
        port_word[link].fwd    = '{side: FWD_NONE, number: '0};
      end
    end
  end

  // CHANNEL LOOKUP
  // The lookup is registered so that the insert cycle holds only compare, shift and write.
  logic      [CHANNELS-1:0][1:0] word_valid_q;
  tt_entry_t [CHANNELS-1:0][1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int link = 0; link < 2; link++) begin
          word_valid_q[channel][link] <= !clear && port_valid[link] &&
              evcfg_i[bank_q].zsel[LAYER][port_word[link].padrow][channel].member;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int link = 0; link < 2; link++) begin
        word_q[channel][link].sub <=
            evcfg_i[bank_q].zsel[LAYER][port_word[link].padrow][channel].sub;
        word_q[channel][link].yproj <= port_word[link].yproj;
        word_q[channel][link].alpha <= port_word[link].alpha;
        word_q[channel][link].source <= port_word[link].source;
        word_q[channel][link].fwd <= port_word[link].fwd;
        word_q[channel][link].index <= port_word[link].index;
      end
    end
  end

  // INSERTION SORTERS
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    tt_entry_t               entry_q                                   [DEPTH];
    logic      [  DEPTH-1:0] used_q;  // thermometer of count_q
    logic      [  COUNT_W:0] count_q;
    logic                    valid_a;
    tt_entry_t               word_a;
    tt_entry_t               word_b;
    logic                    valid_b;
    tt_key_t                 key_a;
    tt_key_t                 key_b;
    logic                    b_first;
    logic                    a_first;
    logic      [  DEPTH-1:0] a_before;  // word A goes ahead of entry j
    logic      [  DEPTH-1:0] b_before;
    tt_entry_t               entry_d                                   [DEPTH];
    logic      [  DEPTH-1:0] used_d;
    logic      [        1:0] added;
    logic      [COUNT_W+1:0] total;

    assign valid_a = word_valid_q[channel][0];
    assign valid_b = word_valid_q[channel][1];
    assign word_a  = word_q[channel][0];
    assign word_b  = word_q[channel][1];
    assign key_a   = tt_entry_key(word_a);
    assign key_b   = tt_entry_key(word_b);

    // Equal keys keep link order, and a new word goes behind an equal entry.
    assign b_first = valid_b && (!valid_a || key_b < key_a);
    assign a_first = valid_a && !b_first;

    // Compare
    for (genvar j = 0; j < DEPTH; j++) begin : g_compare
      assign a_before[j] = valid_a && (!used_q[j] || key_a < tt_entry_key(entry_q[j]));
      assign b_before[j] = valid_b && (!used_q[j] || key_b < tt_entry_key(entry_q[j]));
    end

    // Shift and insert
    // Every new position takes exactly one of: the entry in place, the entry one or two below, or a
    // new word, so the select is a flat AND-OR.
    always_comb begin
      for (int j = 0; j < DEPTH; j++) begin
        logic a_here;
        logic b_here;
        logic keep;
        logic from_one;
        logic from_two;
        logic a_prev;
        logic a_prev2;
        logic b_prev;
        logic b_prev2;
        tt_entry_t picked;
        a_prev = j >= 1 ? a_before[j-1] : 1'b0;
        a_prev2 = j >= 2 ? a_before[j-2] : 1'b0;
        b_prev = j >= 1 ? b_before[j-1] : 1'b0;
        b_prev2 = j >= 2 ? b_before[j-2] : 1'b0;
        a_here = b_first ? (a_prev && !a_prev2) : (a_before[j] && !a_prev);
        b_here = a_first ? (b_prev && !b_prev2) : (b_before[j] && !b_prev);
        keep = !a_before[j] && !b_before[j];
        from_one = a_prev ^ b_prev;
        from_two = a_prev2 && b_prev2;
        picked = ({$bits(tt_entry_t) {keep}} & entry_q[j]) |
            ({$bits(tt_entry_t) {a_here}} & word_a) | ({$bits(tt_entry_t) {b_here}} & word_b);
        if (j >= 1) begin
          picked |= {$bits(tt_entry_t) {from_one}} & entry_q[j-1];
        end
        if (j >= 2) begin
          picked |= {$bits(tt_entry_t) {from_two}} & entry_q[j-2];
        end
        entry_d[j] = picked;
      end
    end

    // Count
    assign added = 2'(valid_a) + 2'(valid_b);
    assign total = (COUNT_W + 2)'(count_q) + (COUNT_W + 2)'(added);

    always_comb begin
      for (int j = 0; j < DEPTH; j++) begin
        used_d[j] = used_q[j];
        if (added != 2'd0) begin
          used_d[j] |= j >= 1 ? used_q[j-1] : 1'b1;
        end
        if (added == 2'd2) begin
          used_d[j] |= j >= 2 ? used_q[j-2] : 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        used_q  <= '0;
      end else if (clear) begin
        count_q <= '0;
        used_q  <= '0;
      end else if (added != 2'd0) begin
        used_q <= used_d;
        if (total > (COUNT_W + 2)'(DEPTH)) begin
          count_q <= FullCount;
        end else begin
          count_q <= total[COUNT_W:0];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!clear && added != 2'd0) begin
        entry_q <= entry_d;
      end
    end

    for (genvar j = 0; j < DEPTH; j++) begin : g_out
      assign stream_o[channel][j] = entry_q[j];
    end

    assign count_o[channel] = count_q;

    // ASSERTIONS
    logic [DEPTH-1:0] in_order;
    logic [DEPTH-1:0] fill_ok;

    for (genvar j = 0; j < DEPTH; j++) begin : g_order
      assign fill_ok[j] = used_q[j] == ((COUNT_W + 1)'(j) < count_q);
      if (j + 1 < DEPTH) begin : g_pair
        assign in_order[j] = !used_q[j+1] || tt_entry_key(entry_q[j]) <= tt_entry_key(entry_q[j+1]);
      end else begin : g_last
        assign in_order[j] = 1'b1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) &in_order)
    else $error("stream of channel %0d out of order", channel);

    assert property (@(posedge clk_i) disable iff (!rst_ni) &fill_ok)
    else $error("fill mask of channel %0d does not match its count", channel);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !clear |-> total <= (COUNT_W + 2)'(DEPTH))
    else $error("stream of channel %0d overflows, an entry is dropped", channel);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_q == fe_cfg_bank_i)
  else $error("bank copy differs from the front-end bank");

  // The enables are read only to take imports
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_q != '0 |-> link_enabled_q == evcfg_i[fe_cfg_bank_i].link_enable[2*LAYER+:2])
  else $error("link enable copy differs from the front-end bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_start_i |-> walk_pending_q == '0)
  else $error("front end started while a walk is pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (walk_done_i & ~walk_pending_q) == '0)
  else $error("walk ended that the front end did not start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear |-> fill_next <= (FILL_W + 1)'(IMPORTS))
  else $error("import queue overflows, an import is dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!imp_valid_i[0] || imp_i[0].source == SOURCE_LOWER) &&
      (!imp_valid_i[1] || imp_i[1].source == SOURCE_UPPER))
  else $error("import with the source of another side");

  for (genvar link = 0; link < 2; link++) begin : g_close_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) closed_q[link] |-> !proj_valid_i[link])
    else $error("link %0d sent a word after its close", link);
  end

endmodule
