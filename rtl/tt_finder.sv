// Track finder of one z-channel.
module tt_finder
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD   = TT_BUILD_DEFAULT,
    parameter  int unsigned CHANNEL = 0,
    localparam int unsigned LAYERS  = BUILD.layers,
    localparam int unsigned DEPTH   = tt_stream_depth(BUILD),
    localparam int unsigned LANES   = tt_lanes(BUILD)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic                              be_bank_i,
    input  logic                              cfg_bank_i,
    input  tt_evcfg_t [       1:0]            evcfg_i,
    input  tt_entry_t [LAYERS-1:0][DEPTH-1:0] stream_i,
    input  logic      [LAYERS-1:0][COUNT_W:0] count_i,
    output logic                              walk_done_o,
    output logic      [ LANES-1:0]            cand_valid_o,
    output tt_cand_t  [ LANES-1:0]            cand_o,
    input  logic      [ LANES-1:0][      1:0] cand_ready_i,
    output logic                              event_done_o,
    output logic                              event_done_bank_o
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // EVENT CONTROL
  // A start that arrives while candidates of the previous event are still queued is held back, so
  // the queues never mix two events and event_done_o stays exact.
  logic                            event_q;  // from launch until event_done_o
  logic                            walking_q;  // from launch until walk_done_o
  logic                            start_pending_q;
  logic                            launch;
  logic                            queues_empty;
  logic                            be_bank_q;
  logic                            pending_bank_q;
  logic [LAYERS-1:0][WINDOW_W-1:0] dy_q;
  logic [LAYERS-1:0][WINDOW_W-1:0] da_q;
  logic [LAYERS-1:0][WINDOW_W-1:0] pending_dy_q;
  logic [LAYERS-1:0][WINDOW_W-1:0] pending_da_q;
  logic                            launch_bank;
  logic [LAYERS-1:0][WINDOW_W-1:0] launch_dy;
  logic [LAYERS-1:0][WINDOW_W-1:0] launch_da;
  logic [LAYERS-1:0][WINDOW_W-1:0] dy;
  logic [LAYERS-1:0][WINDOW_W-1:0] da;
  logic [ LANES-1:0]               lane_busy;

  assign launch            = (start_i || start_pending_q) && !event_q;
  assign walk_done_o       = walking_q && lane_busy == '0;
  assign event_done_o      = event_q && !walking_q && queues_empty;
  assign event_done_bank_o = be_bank_q;

  // Settings of the event to launch, straight from the ports in the start cycle
  assign launch_bank       = start_i ? be_bank_i : pending_bank_q;
  assign launch_dy         = start_i ? evcfg_i[cfg_bank_i].dy[LAYERS-1:0] : pending_dy_q;
  assign launch_da         = start_i ? evcfg_i[cfg_bank_i].da[LAYERS-1:0] : pending_da_q;
  assign dy                = launch ? launch_dy : dy_q;
  assign da                = launch ? launch_da : da_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q         <= 1'b0;
      walking_q       <= 1'b0;
      start_pending_q <= 1'b0;
      be_bank_q       <= 1'b0;
      pending_bank_q  <= 1'b0;
      dy_q            <= '0;
      da_q            <= '0;
      pending_dy_q    <= '0;
      pending_da_q    <= '0;
    end else begin
      if (launch) begin
        event_q   <= 1'b1;
        walking_q <= 1'b1;
        be_bank_q <= launch_bank;
        dy_q      <= launch_dy;
        da_q      <= launch_da;
      end else begin
        if (walk_done_o) begin
          walking_q <= 1'b0;
        end
        if (event_done_o) begin
          event_q <= 1'b0;
        end
      end
      if (start_i && event_q) begin
        start_pending_q <= 1'b1;
        pending_bank_q  <= be_bank_i;
        pending_dy_q    <= evcfg_i[cfg_bank_i].dy[LAYERS-1:0];
        pending_da_q    <= evcfg_i[cfg_bank_i].da[LAYERS-1:0];
      end else if (launch) begin
        start_pending_q <= 1'b0;
      end
    end
  end

  // LANES AND QUEUES
  // The lanes read the streams as an unpacked array, which keeps simulation models small.
  tt_entry_t entries[LAYERS][DEPTH];

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_entries
    for (genvar j = 0; j < DEPTH; j++) begin : g_entry
      assign entries[layer][j] = stream_i[layer][j];
    end
  end

  logic     [LANES-1:0]                    push_valid;
  logic     [LANES-1:0]                    push_ready;
  tt_cand_t [LANES-1:0]                    push_data;
  logic     [LANES-1:0]                    pop_valid;
  logic     [LANES-1:0]                    pop_ready;
  tt_cand_t [LANES-1:0]                    pop_data;
  logic     [LANES-1:0][QUEUE_COUNT_W-1:0] queue_count;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tt_finder_lane #(
        .BUILD  (BUILD),
        .CHANNEL(CHANNEL),
        .LANE   (lane)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .launch_i     (launch),
        .launch_bank_i(launch_bank),
        .dy_i         (dy),
        .da_i         (da),
        .stream_i     (entries),
        .count_i      (count_i),
        .cand_valid_o (push_valid[lane]),
        .cand_o       (push_data[lane]),
        .cand_ready_i (push_ready[lane]),
        .busy_o       (lane_busy[lane])
    );

    tt_fifo #(
        .T    (tt_cand_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid[lane]),
        .push_ready_o(push_ready[lane]),
        .push_data_i (push_data[lane]),
        .pop_valid_o (pop_valid[lane]),
        .pop_ready_i (pop_ready[lane]),
        .pop_data_o  (pop_data[lane]),
        .count_o     (queue_count[lane])
    );
  end

  assign queues_empty = pop_valid == '0;

  // CANDIDATE PORTS
  // Every lane queue is a remover port of its own. The remover sends a ready for each bank, and the
  // bank of the queue head selects the one that applies.
  assign cand_valid_o = pop_valid;
  assign cand_o       = pop_data;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ready
    assign pop_ready[lane] = cand_ready_i[lane][pop_data[lane].be_bank];
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (start_i |-> !walking_q)
  else $error("finder %0d started during a walk", CHANNEL);

  assert property (start_i |-> !start_pending_q)
  else $error("finder %0d got a second start while one was pending", CHANNEL);

  assert property (walk_done_o |=> !walk_done_o)
  else $error("walk_done of channel %0d longer than one cycle", CHANNEL);

  assert property (event_done_o |-> queues_empty)
  else $error("event of channel %0d done with queued candidates", CHANNEL);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_port_check
    assert property (cand_valid_o[lane] && !pop_ready[lane] |=> cand_valid_o[lane] && $stable(
        cand_o[lane]
    ))
    else $error("candidate of channel %0d lane %0d changed while waiting", CHANNEL, lane);

    assert property (cand_valid_o[lane] |-> cand_o[lane].be_bank == be_bank_q)
    else $error("candidate of channel %0d lane %0d carries the wrong bank", CHANNEL, lane);

    assert property (cand_valid_o[lane] |-> cand_o[lane].lane == LANE_W'(lane))
    else $error("candidate of channel %0d left on the port of another lane", CHANNEL);

    assert property (int'(queue_count[lane]) <= int'(QUEUE_DEPTH))
    else $error("queue of lane %0d above its depth", lane);
  end

`ifndef SYNTHESIS
  // The remover ranks the candidates of one lane by arrival, so each port must deliver them in
  // strictly increasing reference key order within an event.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_order_check
    localparam int unsigned REF = tt_ref_layer(BUILD, lane);

    tt_key_t last_key;
    logic    last_valid;
    tt_key_t key;

    assign key = {
      cand_o[lane].ref_sub,
      ~cand_o[lane].ref_yproj[YPROJ_W-1],
      cand_o[lane].ref_yproj[YPROJ_W-2:0],
      cand_o[lane].segid[REF].source,
      cand_o[lane].segid[REF].index
    };

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_valid <= 1'b0;
      end else if (event_done_o) begin
        last_valid <= 1'b0;
      end else if (cand_valid_o[lane] && pop_ready[lane]) begin
        assert (!last_valid || key > last_key)
        else $error("channel %0d lane %0d out of reference key order", CHANNEL, lane);
        last_key   <= key;
        last_valid <= 1'b1;
      end
    end
  end
`endif

endmodule
