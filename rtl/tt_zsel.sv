// Z-channel selector and stream sorters of one layer.
module tt_zsel
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD = TT_BUILD_DEFAULT,
    parameter  int unsigned LAYER = 0,
    localparam int unsigned DEPTH = tt_stream_depth(BUILD)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic      [             1:0]            proj_valid_i,
    input  tt_proj_t  [             1:0]            proj_i,
    input  tt_evcfg_t [             1:0]            evcfg_i,
    input  logic                                    fe_cfg_bank_i,
    input  logic                                    clear_i,
    output tt_entry_t [MAX_CHANNELS-1:0][DEPTH-1:0] stream_o,
    output logic      [MAX_CHANNELS-1:0][COUNT_W:0] count_o
);

  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam logic [COUNT_W:0] FullCount = (COUNT_W + 1)'(DEPTH);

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
          word_valid_q[channel][link] <= !clear_i && proj_valid_i[link] &&
              evcfg_i[fe_cfg_bank_i].zsel[LAYER][proj_i[link].padrow][channel].member;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int link = 0; link < 2; link++) begin
        word_q[channel][link].sub <=
            evcfg_i[fe_cfg_bank_i].zsel[LAYER][proj_i[link].padrow][channel].sub;
        word_q[channel][link].yproj <= proj_i[link].yproj;
        word_q[channel][link].alpha <= proj_i[link].alpha;
        word_q[channel][link].source <= proj_i[link].source;
        word_q[channel][link].fwd <= proj_i[link].fwd;
        word_q[channel][link].index <= proj_i[link].index;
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
      end else if (clear_i) begin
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
      if (!clear_i && added != 2'd0) begin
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
        !clear_i |-> total <= (COUNT_W + 2)'(DEPTH))
    else $error("stream of channel %0d overflows, an entry is dropped", channel);
  end

endmodule
