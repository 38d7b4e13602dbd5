// Reference lane of a track finder.
module tt_finder_lane
  import tt_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned LANE = 0,
    localparam int unsigned LAYERS = BUILD.layers,
    localparam int unsigned DEPTH = tt_stream_depth(BUILD)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 launch_i,
    input  logic                                 launch_bank_i,
    input  logic      [LAYERS-1:0][WINDOW_W-1:0] dy_i,
    input  logic      [LAYERS-1:0][WINDOW_W-1:0] da_i,
    input  tt_entry_t                            stream_i     [LAYERS][DEPTH],
    input  logic      [LAYERS-1:0][   COUNT_W:0] count_i,
    output logic                                 cand_valid_o,
    output tt_cand_t                             cand_o,
    input  logic                                 cand_ready_i,
    output logic                                 busy_o
);

  localparam int unsigned REF = tt_ref_layer(BUILD, LANE);
  localparam int unsigned VIEW = 8;  // entries visible per layer, also the longest skip
  localparam int unsigned PTR_W = COUNT_W + 1;
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);
  localparam int unsigned SPAN = 1 << INDEX_BITS;  // stream index space
  localparam int unsigned ROWS = SPAN / VIEW;
  localparam int unsigned BOUND_W = 16;

  localparam int unsigned ROW_W = PTR_W - 3;

  typedef logic [PTR_W-1:0] tt_ptr_t;
  typedef logic [ROW_W-1:0] tt_row_t;

  typedef struct packed {
    logic signed [BOUND_W-1:0] y_lo;
    logic signed [BOUND_W-1:0] y_hi;
    logic signed [BOUND_W-1:0] a_lo;
    logic signed [BOUND_W-1:0] a_hi;
  } tt_window_t;

  function automatic tt_window_t window_of(logic signed [YPROJ_W-1:0] yproj,
                                           logic signed [ALPHA_W-1:0] alpha,
                                           logic [WINDOW_W-1:0] dy, logic [WINDOW_W-1:0] da);
    tt_window_t window;
    window.y_lo = BOUND_W'(yproj) - BOUND_W'(dy);
    window.y_hi = BOUND_W'(yproj) + BOUND_W'(dy);
    window.a_lo = BOUND_W'(alpha) - BOUND_W'(da);
    window.a_hi = BOUND_W'(alpha) + BOUND_W'(da);
    return window;
  endfunction

  // Entry lies below a y window: lower subchannel, or same subchannel and lower y
  function automatic logic below(logic [SUB_W-1:0] sub, logic signed [YPROJ_W-1:0] yproj,
                                 logic [SUB_W-1:0] window_sub,
                                 logic signed [BOUND_W-1:0] window_lo);
    return sub < window_sub || (sub == window_sub && BOUND_W'(yproj) < window_lo);
  endfunction

  // One-hot skip distance: the number of leading view entries that lie below a window
  function automatic logic [VIEW:0] skip_of(logic [VIEW-1:0] below_window);
    logic [VIEW:0] skip;
    for (int m = 0; m <= VIEW; m++) begin
      skip[m] = (m == 0 || below_window[m-1]) && (m == VIEW || !below_window[m]);
    end
    return skip;
  endfunction

  // REFERENCE
  logic                   be_bank_q;
  tt_entry_t              ref_q;
  tt_entry_t              next_q;
  logic                   ref_valid_q;
  logic                   next_valid_q;
  tt_ptr_t                fetch_q;  // stream index after next_q
  tt_entry_t              fetched;
  logic                   fetched_valid;
  logic                   run;
  logic                   hold;
  logic                   step;
  logic                   found;
  logic      [LAYERS-1:0] aligned;
  logic      [LAYERS-1:0] hit;
  tt_segid_t [LAYERS-1:0] hit_segid;

  assign fetched = fetch_q < PTR_W'(DEPTH) ? stream_i[REF][fetch_q[INDEX_BITS-1:0]] : '0;
  assign fetched_valid = fetch_q < count_i[REF];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_bank_q    <= 1'b0;
      ref_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
      fetch_q      <= '0;
    end else if (launch_i) begin
      be_bank_q    <= launch_bank_i;
      ref_valid_q  <= count_i[REF] != '0;
      next_valid_q <= count_i[REF] > PTR_W'(1);
      fetch_q      <= PTR_W'(2);
    end else if (step) begin
      ref_valid_q  <= next_valid_q;
      next_valid_q <= fetched_valid;
      fetch_q      <= fetch_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch_i) begin
      ref_q  <= stream_i[REF][0];
      next_q <= stream_i[REF][1];
    end else if (step) begin
      ref_q  <= next_q;
      next_q <= fetched;
    end
  end

  // The reference layer has no window of its own
  logic unused_ref_window;
  assign unused_ref_window = ^{dy_i[REF], da_i[REF]};

  // MATCHING VIEWS
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    if (layer == REF) begin : g_ref
      assign aligned[layer]   = 1'b1;
      assign hit[layer]       = 1'b0;
      assign hit_segid[layer] = '0;
    end else begin : g_other
      tt_entry_t               view_q                              [  VIEW];
      logic       [  VIEW-1:0] view_valid_q;
      tt_ptr_t                 pos_q;  // stream index of view_q[0]
      tt_entry_t               rows                                [2*VIEW];
      tt_entry_t               span                                [2*VIEW];
      logic       [2*VIEW-1:0] span_valid;
      tt_ptr_t    [    VIEW:0] pos_step;
      logic       [  VIEW-1:0] below_ref;
      logic       [  VIEW-1:0] below_next;
      logic       [       1:0] in_window;
      logic       [       1:0] near;
      tt_entry_t               view_d                              [  VIEW];
      logic       [  VIEW-1:0] view_valid_d;
      tt_ptr_t                 pos_d;
      tt_window_t              ref_window_q;
      tt_window_t              next_window_q;

      // Windows of the reference and the next reference
      // The window bounds are added one step ahead, so the compares below are plain comparisons.
      always_ff @(posedge clk_i) begin
        if (launch_i) begin
          ref_window_q <= window_of(
              stream_i[REF][0].yproj, stream_i[REF][0].alpha, dy_i[layer], da_i[layer]
          );
          next_window_q <= window_of(
              stream_i[REF][1].yproj, stream_i[REF][1].alpha, dy_i[layer], da_i[layer]
          );
        end else if (step) begin
          ref_window_q  <= next_window_q;
          next_window_q <= window_of(fetched.yproj, fetched.alpha, dy_i[layer], da_i[layer]);
        end
      end

      // Prefetch the next eight entries from the registered position
      // Two aligned rows are read and rotated, which is far smaller than eight full-depth selects.
      // The row numbers and the rotation are registers of their own, set with the position, so the
      // row select starts from flops and not from an add on the position.
      (* keep *) tt_row_t [1:0] row_q;  // rows after the one of pos_q
      (* keep *) logic [1:0] row_valid_q;
      (* keep *) logic [2:0] turn_q;  // pos_q[2:0]
      tt_row_t [VIEW:0][1:0] row_step;
      logic [VIEW:0][1:0] row_step_valid;
      tt_row_t [1:0][1:0] moved_row;
      logic [1:0][1:0] moved_row_valid;
      tt_row_t [1:0] row_d;
      logic [1:0] row_valid_d;

      // The depth need not be a multiple of eight, so the rows are read from a copy of the stream
      // padded with zeros to a power of two, and no index passes the end.
      tt_entry_t padded[SPAN];

      for (genvar j = 0; j < SPAN; j++) begin : g_pad
        if (j < DEPTH) begin : g_entry
          assign padded[j] = stream_i[layer][j];
        end else begin : g_zero
          assign padded[j] = '0;
        end
      end

      always_comb begin
        for (int half = 0; half < 2; half++) begin
          for (int k = 0; k < VIEW; k++) begin
            rows[half*VIEW+k] = row_valid_q[half] ?
                padded[{row_q[half][INDEX_BITS-4:0], 3'(k)}] : '0;
          end
        end
      end

      always_comb begin
        for (int k = 0; k < VIEW; k++) begin
          span[k]            = view_q[k];
          span_valid[k]      = view_valid_q[k];
          span[VIEW+k]       = rows[32'(turn_q)+k];
          span_valid[VIEW+k] = pos_q + PTR_W'(VIEW + k) < count_i[layer];
        end
        for (int m = 0; m <= VIEW; m++) begin
          pos_step[m] = pos_q + PTR_W'(m);
          for (int half = 0; half < 2; half++) begin
            row_step[m][half] = pos_step[m][PTR_W-1:3] + ROW_W'(half + 1);
            row_step_valid[m][half] = 32'(row_step[m][half]) < ROWS;
          end
        end
      end

      // Window compares
      // The last reference steps with next_q and its window loaded from past the end of the
      // stream, so below_next is qualified with next_valid_q and the final step skips nothing.
      for (genvar k = 0; k < VIEW; k++) begin : g_view
        assign below_ref[k] = view_valid_q[k] && below(
            view_q[k].sub, view_q[k].yproj, ref_q.sub, ref_window_q.y_lo
        );
        assign below_next[k] = view_valid_q[k] && next_valid_q && below(
            view_q[k].sub, view_q[k].yproj, next_q.sub, next_window_q.y_lo
        );
      end

      for (genvar k = 0; k < 2; k++) begin : g_match
        assign in_window[k] = view_valid_q[k] && view_q[k].sub == ref_q.sub &&
            BOUND_W'(view_q[k].yproj) <= ref_window_q.y_hi;
        assign near[k] = BOUND_W'(view_q[k].alpha) >= ref_window_q.a_lo &&
            BOUND_W'(view_q[k].alpha) <= ref_window_q.a_hi;
      end

      assign aligned[layer] = !below_ref[0];
      assign hit[layer] = aligned[layer]
          && ((in_window[0] && near[0]) || (in_window[1] && near[1]));
      assign hit_segid[layer] = in_window[0] && near[0] ?
          '{source: view_q[0].source, index: view_q[0].index} :
          '{source: view_q[1].source, index: view_q[1].index};

      // Advance
      // Skip the entries below the reference while it holds, or below the next one when it steps.
      // Both outcomes are built from registers and the step picks one at the end. They are kept
      // nets, because synthesis otherwise shares one select and one window compare per entry and
      // drives them from the step decision, which made this loop the slowest path of the block.
      logic [1:0][VIEW:0] skip;  // one-hot skip distance, holding and stepping
      (* keep *) tt_entry_t moved[2][VIEW];
      (* keep *) logic [1:0][VIEW-1:0] moved_valid;
      (* keep *) tt_ptr_t [1:0] moved_pos;

      assign skip[0] = skip_of(below_ref);
      assign skip[1] = skip_of(below_next);

      always_comb begin
        for (int choice = 0; choice < 2; choice++) begin
          for (int k = 0; k < VIEW; k++) begin
            moved[choice][k]       = '0;
            moved_valid[choice][k] = 1'b0;
            for (int m = 0; m <= VIEW; m++) begin
              moved[choice][k] |= {$bits(tt_entry_t) {skip[choice][m]}} & span[m+k];
              moved_valid[choice][k] |= skip[choice][m] & span_valid[m+k];
            end
          end
          moved_pos[choice] = '0;
          moved_row[choice] = '0;
          moved_row_valid[choice] = '0;
          for (int m = 0; m <= VIEW; m++) begin
            moved_pos[choice] |= {PTR_W{skip[choice][m]}} & pos_step[m];
            moved_row[choice] |= {2 * ROW_W{skip[choice][m]}} & row_step[m];
            moved_row_valid[choice] |= {2{skip[choice][m]}} & row_step_valid[m];
          end
        end
      end

      for (genvar k = 0; k < VIEW; k++) begin : g_move
        assign view_d[k] = step ? moved[1][k] : moved[0][k];
      end

      assign view_valid_d = step ? moved_valid[1] : moved_valid[0];
      assign pos_d        = step ? moved_pos[1] : moved_pos[0];
      assign row_d        = step ? moved_row[1] : moved_row[0];
      assign row_valid_d  = step ? moved_row_valid[1] : moved_row_valid[0];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          view_valid_q <= '0;
          pos_q        <= '0;
          for (int half = 0; half < 2; half++) begin
            row_q[half]       <= ROW_W'(half + 1);
            row_valid_q[half] <= half + 1 < ROWS;
          end
          turn_q       <= '0;
        end else if (launch_i) begin
          for (int k = 0; k < VIEW; k++) begin
            view_valid_q[k] <= PTR_W'(k) < count_i[layer];
          end
          pos_q <= '0;
          for (int half = 0; half < 2; half++) begin
            row_q[half]       <= ROW_W'(half + 1);
            row_valid_q[half] <= half + 1 < ROWS;
          end
          turn_q <= '0;
        end else if (run) begin
          view_valid_q <= view_valid_d;
          pos_q        <= pos_d;
          row_q        <= row_d;
          row_valid_q  <= row_valid_d;
          turn_q       <= pos_d[2:0];
        end
      end

`ifndef SYNTHESIS
      // The row registers follow the position
      for (genvar half = 0; half < 2; half++) begin : g_row_check
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            row_q[half] == pos_q[PTR_W-1:3] + ROW_W'(half + 1) && turn_q == pos_q[2:0] &&
            row_valid_q[half] == (32'(row_q[half]) < ROWS))
        else $error("row %0d of layer %0d does not follow the position", half, layer);
      end
`endif

      always_ff @(posedge clk_i) begin
        if (launch_i) begin
          for (int k = 0; k < VIEW; k++) begin
            view_q[k] <= stream_i[layer][k];
          end
        end else if (run) begin
          view_q <= view_d;
        end
      end

`ifndef SYNTHESIS
      // Position and view against the stream
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pos_q <= count_i[layer] || !busy_o)
      else $error("lane %0d layer %0d ran past its stream", LANE, layer);

      assert property (@(posedge clk_i) disable iff (!rst_ni) run |-> pos_d >= pos_q)
      else $error("lane %0d layer %0d moved backwards", LANE, layer);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          busy_o |-> ((view_valid_q + 1'b1) & view_valid_q) == '0)
      else $error("lane %0d layer %0d view valid bits are not a prefix", LANE, layer);

      // The view copies the stream from its position on, and the stream is stable during a walk.
      for (genvar k = 0; k < VIEW; k++) begin : g_view_check
        tt_ptr_t stream_index;
        logic    entry_matches;

        assign stream_index  = pos_q + PTR_W'(k);
        assign entry_matches = view_q[k] == padded[stream_index[INDEX_BITS-1:0]];

        assert property (@(posedge clk_i) disable iff (!rst_ni)
            busy_o |-> view_valid_q[k] == (stream_index < count_i[layer]))
        else $error("lane %0d layer %0d view entry %0d valid off its stream", LANE, layer, k);

        assert property (@(posedge clk_i) disable iff (!rst_ni)
            busy_o && view_valid_q[k] |-> entry_matches)
        else $error("lane %0d layer %0d view entry %0d is not its stream entry", LANE, layer, k);
      end
`endif
    end
  end

  // STEP DECISION
  // The reference waits only for a layer that is not aligned yet and could still complete a track.
  // A hit needs an aligned layer, so a layer counts once in hits + pending, and the hold takes a
  // single count of the layers that have a hit or are not aligned.
  logic [3:0] hits;
  logic [3:0] reach;  // hits + pending

  always_comb begin
    hits  = 4'd1;
    reach = 4'd1;
    for (int layer = 0; layer < LAYERS; layer++) begin
      hits += 4'(hit[layer]);
      reach += 4'(hit[layer] || !aligned[layer]);
    end
  end

  // The candidate is offered from registers alone and moves into the queue with the step.
  assign run   = ref_valid_q && cand_ready_i;
  assign hold  = !(&aligned) && reach >= 4'(BUILD.min_layers);
  assign step  = run && !hold;
  assign found = ref_valid_q && !hold && hits >= 4'(BUILD.min_layers);

  // CANDIDATE
  always_comb begin
    cand_o           = '0;
    cand_o.be_bank   = be_bank_q;
    cand_o.channel   = CHANNEL_W'(CHANNEL);
    cand_o.lane      = LANE_W'(LANE);
    cand_o.ref_sub   = ref_q.sub;
    cand_o.ref_yproj = ref_q.yproj;
    cand_o.ref_fwd   = ref_q.fwd;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (hit[layer]) begin
        cand_o.mask[layer]  = 1'b1;
        cand_o.segid[layer] = hit_segid[layer];
      end
    end
    cand_o.mask[REF]  = 1'b1;
    cand_o.segid[REF] = '{source: ref_q.source, index: ref_q.index};
  end

  assign cand_valid_o = found;
  assign busy_o       = ref_valid_q;

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic ref_in_order;
  assign ref_in_order = tt_entry_key(ref_q) <= tt_entry_key(next_q);

  assert property (step && next_valid_q |-> ref_in_order)
  else $error("lane %0d reference stream out of order", LANE);

  assert property (launch_i |-> !busy_o)
  else $error("lane %0d launched while walking", LANE);

  assert property (cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(cand_o))
  else $error("lane %0d changed its candidate while waiting", LANE);

endmodule
