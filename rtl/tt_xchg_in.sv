// Exchange receiver of one side: lane checks, event matching, transform and import store.
module tt_xchg_in
  import tt_pkg::*;
#(
    parameter tt_build_t   BUILD      = TT_BUILD_DEFAULT,
    parameter int unsigned SIDE       = 0,                 // 0 lower, 1 upper neighbour
    parameter int unsigned READ_PORTS = tt_ports(BUILD)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Exchange lanes from the neighbour, lane i carries layer i
    input  logic              [BUILD.layers-1:0]                   xin_valid_i,
    input  logic              [BUILD.layers-1:0][            31:0] xin_data_i,
    input  logic              [BUILD.layers-1:0]                   xin_half_i,
    input  logic              [BUILD.layers-1:0]                   xin_parity_i,
    // Opened events, one cycle after the pretrigger as for the link inputs
    input  logic                                                   ev_open_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the slot fields are the buffer's
    input  tt_tag_t                                                ev_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [     EVNUM_W-1:0]                   ev_evnum_i,
    // Banked settings
    input  tt_evcfg_t         [             1:0]                   evcfg_i,
    input  tt_xchg_cfg_t      [             1:0]                   xcfg_i,
    // Projected imports to the z-channel selector of each layer
    output logic              [BUILD.layers-1:0]                   imp_valid_o,
    output tt_import_t        [BUILD.layers-1:0]                   imp_o,
    // Close of the awaited event, after its last import
    output logic                                                   xin_close_valid_o,
    output tt_xin_close_t                                          xin_close_o,
    // Import store read ports, one per fit pipeline and layer, data one cycle after the address
    input  tt_import_rd_t     [  READ_PORTS-1:0][BUILD.layers-1:0] imp_rd_i,
    output tt_stored_import_t [  READ_PORTS-1:0][BUILD.layers-1:0] imp_rd_data_o,
    // Counter increments
    output tt_xin_count_t                                          count_o
);

  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned EDGE_SEGS = tt_edge_segs(BUILD);
  localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned D_MAX = 5 + EDGE_SEGS + 2 * QUEUE_DEPTH + EDGE_SEGS;
  localparam int unsigned WAIT_W = TIMER_W + 1;
  localparam int unsigned NUMBER_W = 8;  // width of the marker count field
  localparam int unsigned COEF_B_W = 16;
  localparam int unsigned SUM_W = COEF_B_W + Y_W + 1;
  localparam int unsigned PART_LOW_W = 16;  // bits of the transform add resolved with the product
  localparam int unsigned PART_HIGH_W = SUM_W - PART_LOW_W;
  localparam int unsigned DSUM_W = PROJ_DEFL_W + 1;
  // The close follows the last import of the event through the transform, the projection and
  // the import queue of the z-channel selector, and reaches the sequencer one cycle after it.
  localparam int unsigned CLOSE_STAGES = 7;
  localparam tt_source_e SOURCE = SIDE == 0 ? SOURCE_LOWER : SOURCE_UPPER;
  localparam logic Y_SIGN = SIDE != 0;
  localparam int Y_MAX = 2 ** (PROJ_Y_W - 1) - 1;
  localparam int DEFL_MAX = 2 ** (PROJ_DEFL_W - 1) - 1;

  typedef enum logic [1:0] {
    OPEN_NONE,
    OPEN_MATCHING,
    OPEN_DROPPED
  } open_e;

  typedef struct packed {
    logic [QIDX_W-1:0]   qidx;
    logic [XIDX_W-1:0]   index;
    logic [PADROW_W-1:0] padrow;
  } proj_tag_t;

  // AWAITED EVENT
  // Held from the sequencer's ev_open until xin_close has been sent. The check stage takes the
  // event in its ev_open cycle already, so a header that was at the port with the pretrigger
  // matches.
  logic await_push;
  logic await_retire;
  logic await_expired;
  logic await_valid_q;
  logic await_done_q;  // every lane has closed, the report is in flight
  logic [QIDX_W-1:0] await_qidx_q;
  logic [EVNUM_W-1:0] await_evnum_q;
  logic [CFGID_W-1:0] await_cfg_id_q;
  logic await_cfg_bank_q;
  logic await_be_bank_q;
  logic [WAIT_W-1:0] await_timer_q;
  tt_xin_status_t await_status_q;
  logic [LAYERS-1:0] lane_closed_q;
  logic [CLOSE_STAGES-1:0] close_pipe_q;

  logic await_live;
  logic [EVNUM_W-1:0] await_evnum;
  logic [QIDX_W-1:0] await_qidx;
  logic await_be_bank;
  logic [LAYERS-1:0] lane_closed;
  logic [LAYERS-1:0] lane_close;
  tt_xin_status_t [LAYERS-1:0] lane_status;
  tt_xin_status_t status_next;
  logic [WAIT_W-1:0] await_limit;

  assign await_push = ev_open_i && ev_tag_i.processed && xcfg_i[ev_tag_i.cfg_bank].enable[SIDE];
  assign await_live = await_push || (await_valid_q && !await_done_q);
  assign await_evnum = await_push ? ev_evnum_i : await_evnum_q;
  assign await_qidx = await_push ? ev_tag_i.qidx : await_qidx_q;
  assign await_be_bank = await_push ? ev_tag_i.be_bank : await_be_bank_q;
  assign lane_closed = await_push ? '0 : lane_closed_q;
  assign await_expired = !await_push && await_valid_q && !await_done_q && await_timer_q == '0;
  assign await_limit = WAIT_W'(xcfg_i[ev_tag_i.cfg_bank].deadline) + WAIT_W'(D_MAX);
  assign await_retire = await_live && &(lane_closed | lane_close);

  always_comb begin
    status_next = await_push ? '0 : await_status_q;
    for (int lane = 0; lane < LAYERS; lane++) begin
      if (lane_close[lane]) status_next |= lane_status[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      await_valid_q  <= 1'b0;
      await_done_q   <= 1'b0;
      await_timer_q  <= '0;
      await_status_q <= '0;
      lane_closed_q  <= '0;
      close_pipe_q   <= '0;
    end else begin
      close_pipe_q <= {close_pipe_q[CLOSE_STAGES-2:0], await_retire};

      if (close_pipe_q[CLOSE_STAGES-1]) begin
        await_valid_q <= 1'b0;
      end

      if (await_push) begin
        await_valid_q <= 1'b1;
        await_timer_q <= await_limit - WAIT_W'(1);
      end else if (await_timer_q != '0) begin
        await_timer_q <= await_timer_q - WAIT_W'(1);
      end

      if (await_live) begin
        await_done_q   <= await_retire;
        await_status_q <= status_next;
        lane_closed_q  <= await_retire ? '0 : lane_closed | lane_close;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (await_push) begin
      await_qidx_q     <= ev_tag_i.qidx;
      await_evnum_q    <= ev_evnum_i;
      await_cfg_id_q   <= evcfg_i[ev_tag_i.cfg_bank].cfg_id;
      await_cfg_bank_q <= ev_tag_i.cfg_bank;
      await_be_bank_q  <= ev_tag_i.be_bank;
    end
  end

  assign xin_close_valid_o  = close_pipe_q[CLOSE_STAGES-1];
  assign xin_close_o.qidx   = await_qidx_q;
  assign xin_close_o.status = await_status_q;

  // LANES
  logic [LAYERS-1:0] count_received;
  logic [LAYERS-1:0] count_parity;
  logic [LAYERS-1:0] count_framing;
  logic [LAYERS-1:0] count_count;
  logic [LAYERS-1:0] count_capacity;
  logic [LAYERS-1:0] count_stale;
  logic [LAYERS-1:0] count_newer;
  logic [LAYERS-1:0] count_unawaited;
  logic [LAYERS-1:0] count_timeout;
  logic [LAYERS-1:0] count_saturated;
  logic [LAYERS-1:0] count_mismatch;

  for (genvar lane = 0; lane < LAYERS; lane++) begin : g_lane

    // INPUT REGISTER
    logic        in_valid_q;
    logic [31:0] in_data_q;
    logic        in_half_q;
    logic        in_parity_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_valid_q <= 1'b0;
      end else begin
        in_valid_q <= xin_valid_i[lane];
      end
    end

    always_ff @(posedge clk_i) begin
      in_data_q   <= xin_data_i[lane];
      in_half_q   <= xin_half_i[lane];
      in_parity_q <= xin_parity_i[lane];
    end

    // CHECK
    open_e                         open_q;
    logic           [NUMBER_W-1:0] number_q;  // data beats of the matching exchange event
    logic                          number_wrap_q;
    logic                          capacity_q;

    open_e                         open_next;
    logic           [NUMBER_W-1:0] number_next;
    logic                          number_wrap_next;
    logic                          capacity_next;
    logic                          good;
    logic                          data_beat;
    logic                          header;
    logic                          marker;
    logic                          awaiting;
    logic                          timeout;
    logic                          past_capacity;
    logic                          count_match;
    logic           [ EVNUM_W-1:0] distance;
    logic                          take;
    tt_xin_status_t                status;

    assign good = ^{in_parity_q, in_half_q, in_data_q};
    assign data_beat = in_valid_q && !in_data_q[XCHG_CONTROL_BIT];
    assign header = in_valid_q && in_data_q[XCHG_CONTROL_BIT] && !in_data_q[31];
    assign marker = in_valid_q && in_data_q[XCHG_CONTROL_BIT] && in_data_q[31];
    assign distance = {in_data_q[24:13], in_data_q[11:0]} - await_evnum;
    assign past_capacity = number_wrap_q || int'(number_q) >= EDGE_SEGS;
    assign count_match = !number_wrap_q && in_data_q[NUMBER_W-1:0] == number_q;

    always_comb begin
      lane_close[lane]      = 1'b0;
      status                = '0;
      awaiting              = await_live && !lane_closed[lane];
      number_next           = number_q;
      number_wrap_next      = number_wrap_q;
      capacity_next         = capacity_q;
      take                  = 1'b0;
      count_framing[lane]   = 1'b0;
      count_count[lane]     = 1'b0;
      count_capacity[lane]  = 1'b0;
      count_stale[lane]     = 1'b0;
      count_newer[lane]     = 1'b0;
      count_unawaited[lane] = 1'b0;
      count_mismatch[lane]  = 1'b0;
      open_next             = open_q;

      // data beat
      if (data_beat) begin
        case (open_q)
          OPEN_MATCHING: begin
            {number_wrap_next, number_next} = {1'b0, number_q} + (NUMBER_W + 1)'(1);
            number_wrap_next |= number_wrap_q;
            if (past_capacity) begin
              count_capacity[lane] = 1'b1;
              capacity_next        = 1'b1;
            end
            if (!good) begin
              lane_close[lane] = 1'b1;
              status.error     = 1'b1;
              open_next        = OPEN_DROPPED;
            end else begin
              take = !past_capacity;
            end
          end
          OPEN_NONE: begin
            count_framing[lane] = 1'b1;
            if (awaiting) begin
              lane_close[lane] = 1'b1;
              status.error     = 1'b1;
            end
          end
          default: ;
        endcase
      end

      // header
      if (header) begin
        if (open_q != OPEN_NONE) begin
          count_framing[lane] = 1'b1;
          if (open_q == OPEN_MATCHING) begin
            lane_close[lane] = 1'b1;
            status.error     = 1'b1;
            awaiting         = 1'b0;
          end
        end
        open_next = OPEN_DROPPED;
        if (!good) begin
          if (awaiting) begin
            lane_close[lane] = 1'b1;
            status.error     = 1'b1;
          end
        end else if (!awaiting) begin
          count_unawaited[lane] = 1'b1;
        end else if (distance == '0) begin
          open_next        = OPEN_MATCHING;
          number_next      = '0;
          number_wrap_next = 1'b0;
          capacity_next    = 1'b0;
        end else if (!distance[EVNUM_W-1]) begin
          count_newer[lane] = 1'b1;
          lane_close[lane]  = 1'b1;
          status.missing    = 1'b1;
        end else begin
          count_stale[lane] = 1'b1;
        end
      end

      // marker
      if (marker) begin
        case (open_q)
          OPEN_MATCHING: begin
            lane_close[lane] = 1'b1;
            if (!good) begin
              status.error = 1'b1;
            end else begin
              count_count[lane]    = !count_match;
              status.error         = capacity_q || !count_match;
              count_mismatch[lane] = in_data_q[20:13] != await_cfg_id_q;
              status.flagged       = in_data_q[30] || in_data_q[29] || count_mismatch[lane];
              status.cut           = in_data_q[28] || in_data_q[27];
            end
          end
          OPEN_NONE: begin
            count_framing[lane] = 1'b1;
            if (awaiting) begin
              lane_close[lane] = 1'b1;
              status.error     = 1'b1;
            end
          end
          default: ;
        endcase
        open_next = OPEN_NONE;
      end

      // The timer counts port cycles of the beat in this stage, and the beat of the timeout cycle
      // is taken before the timeout, so a matching marker in that cycle still closes cleanly.
      timeout = await_expired && !lane_closed[lane] && !lane_close[lane];
      if (timeout) begin
        lane_close[lane] = 1'b1;
        status.timeout   = 1'b1;
        status.error     = open_next == OPEN_MATCHING && capacity_next;
        if (open_next == OPEN_MATCHING) open_next = OPEN_DROPPED;
      end

      lane_status[lane] = status;
    end

    assign count_received[lane] = in_valid_q;
    assign count_parity[lane]   = in_valid_q && !good;
    assign count_timeout[lane]  = timeout;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q        <= OPEN_NONE;
        number_q      <= '0;
        number_wrap_q <= 1'b0;
        capacity_q    <= 1'b0;
      end else begin
        open_q        <= open_next;
        number_q      <= number_next;
        number_wrap_q <= number_wrap_next;
        capacity_q    <= capacity_next;
      end
    end

    // CHECK REGISTER
    logic                 check_valid_q;
    logic    [XIDX_W-1:0] check_index_q;
    tt_seg_t              check_seg_q;
    logic                 check_be_bank_q;
    logic    [QIDX_W-1:0] check_qidx_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_valid_q <= 1'b0;
      end else begin
        check_valid_q <= take;
      end
    end

    always_ff @(posedge clk_i) begin
      check_index_q   <= number_q[XIDX_W-1:0];
      check_seg_q     <= in_data_q;
      check_be_bank_q <= await_be_bank;
      check_qidx_q    <= await_qidx;
    end

    // COEFFICIENTS
    // Copied from the awaited event's bank in every cycle, so the transform starts from flops
    // and not from the settings ports. A bank does not change while an event holds it, and the
    // first import reaches the product stage two cycles after ev_open.
    logic signed [   COEF_B_W-1:0] coef_b_q;
    logic signed [      SUM_W-1:0] coef_offset_q;  // A << K, added before the shift
    logic        [            3:0] coef_k_q;
    logic signed [PROJ_DEFL_W-1:0] coef_c_q;
    logic signed [    CONST_W-1:0] coef_yproj_q;
    logic signed [    CONST_W-1:0] coef_alpha_q;

    always_ff @(posedge clk_i) begin
      coef_b_q <= xcfg_i[await_cfg_bank_q].xform_b[SIDE][lane];
      // An element of a packed array is unsigned, so A is sign-extended explicitly.
      coef_offset_q <= SUM_W'($signed(
          xcfg_i[await_cfg_bank_q].xform_a[SIDE][lane]
      )) <<< xcfg_i[await_cfg_bank_q].xform_k[SIDE][lane];
      coef_k_q <= xcfg_i[await_cfg_bank_q].xform_k[SIDE][lane];
      coef_c_q <= xcfg_i[await_cfg_bank_q].xform_c[SIDE][lane];
      coef_yproj_q <= evcfg_i[await_cfg_bank_q].yproj_c[lane];
      coef_alpha_q <= evcfg_i[await_cfg_bank_q].alpha_c[lane];
    end

    // TRANSFORM PRODUCT
    // The sign of y is restored from the side before the multiply. The offset is added here as
    // A << K, because (B * y + (A << K)) >>> K equals A + ((B * y) >>> K) and the adder joins the
    // product tree instead of following the shift. The tree ends in carry-save form, and only the
    // low bits of its add are resolved in this stage. The high bits are added in the shift stage
    // with the carry out of the low bits.
    logic signed [        Y_W-1:0] y_restored;
    logic        [      SUM_W-1:0] product_sum;
    logic        [      SUM_W-1:0] product_carry;
    logic        [   PART_LOW_W:0] product_low;  // with the carry into the high bits
    logic                          product_valid_q;
    logic        [ PART_LOW_W-1:0] product_low_q;
    logic                          product_low_carry_q;
    logic        [PART_HIGH_W-1:0] product_sum_high_q;
    logic        [PART_HIGH_W-1:0] product_carry_high_q;
    logic        [            3:0] product_k_q;
    logic signed [     DSUM_W-1:0] product_defl_q;
    logic        [   PADROW_W-1:0] product_padrow_q;
    logic        [      PID_W-1:0] product_pid_q;
    logic        [     XIDX_W-1:0] product_index_q;
    logic                          product_be_bank_q;
    logic        [     QIDX_W-1:0] product_qidx_q;

    assign y_restored = {Y_SIGN, check_seg_q.y[Y_W-2:0]};

    // y arrives late through the beat select, so the coefficient is the Booth-recoded operand.
    tt_mult_csa #(
        .A_W  (Y_W),
        .B_W  (COEF_B_W),
        .OUT_W(SUM_W)
    ) u_product (
        .a_i     (y_restored),
        .b_i     (coef_b_q),
        .addend_i(coef_offset_q),
        .sum_o   (product_sum),
        .carry_o (product_carry)
    );

    assign product_low = (PART_LOW_W + 1)'(product_sum[PART_LOW_W-1:0])
        + (PART_LOW_W + 1)'(product_carry[PART_LOW_W-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        product_valid_q <= 1'b0;
      end else begin
        product_valid_q <= check_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      product_low_q        <= product_low[PART_LOW_W-1:0];
      product_low_carry_q  <= product_low[PART_LOW_W];
      product_sum_high_q   <= product_sum[SUM_W-1:PART_LOW_W];
      product_carry_high_q <= product_carry[SUM_W-1:PART_LOW_W];
      product_k_q          <= coef_k_q;
      product_defl_q       <= DSUM_W'(check_seg_q.defl) + DSUM_W'(coef_c_q);
      product_padrow_q     <= check_seg_q.padrow;
      product_pid_q        <= check_seg_q.pid;
      product_index_q      <= check_index_q;
      product_be_bank_q    <= check_be_bank_q;
      product_qidx_q       <= check_qidx_q;
    end

    // SHIFT AND SATURATE
    logic        [PART_HIGH_W-1:0] product_high;
    logic signed [      SUM_W-1:0] product;
    logic signed [      SUM_W-1:0] y_shifted;
    logic signed [   PROJ_Y_W-1:0] y_sat;
    logic signed [PROJ_DEFL_W-1:0] defl_sat;
    logic                          y_clamped;
    logic                          defl_clamped;

    assign product_high = product_sum_high_q + product_carry_high_q
        + PART_HIGH_W'(product_low_carry_q);
    assign product = {product_high, product_low_q};
    assign y_shifted = product >>> product_k_q;
    assign y_clamped = !(&y_shifted[SUM_W-1:PROJ_Y_W-1] || !(|y_shifted[SUM_W-1:PROJ_Y_W-1]));
    assign defl_clamped = product_defl_q[DSUM_W-1] != product_defl_q[DSUM_W-2];

    always_comb begin
      y_sat = y_shifted[PROJ_Y_W-1:0];
      if (y_clamped) y_sat = y_shifted[SUM_W-1] ? PROJ_Y_W'(-Y_MAX - 1) : PROJ_Y_W'(Y_MAX);
      defl_sat = product_defl_q[PROJ_DEFL_W-1:0];
      if (defl_clamped) begin
        defl_sat = product_defl_q[DSUM_W-1] ? PROJ_DEFL_W'(-DEFL_MAX - 1) : PROJ_DEFL_W'(DEFL_MAX);
      end
    end

    logic                          moved_valid_q;
    logic                          moved_saturated_q;
    logic signed [   PROJ_Y_W-1:0] moved_y_q;
    logic signed [PROJ_DEFL_W-1:0] moved_defl_q;
    logic        [   PADROW_W-1:0] moved_padrow_q;
    logic        [      PID_W-1:0] moved_pid_q;
    logic        [     XIDX_W-1:0] moved_index_q;
    logic                          moved_be_bank_q;
    logic        [     QIDX_W-1:0] moved_qidx_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        moved_valid_q     <= 1'b0;
        moved_saturated_q <= 1'b0;
      end else begin
        moved_valid_q     <= product_valid_q;
        moved_saturated_q <= product_valid_q && (y_clamped || defl_clamped);
      end
    end

    always_ff @(posedge clk_i) begin
      moved_y_q       <= y_sat;
      moved_defl_q    <= defl_sat;
      moved_padrow_q  <= product_padrow_q;
      moved_pid_q     <= product_pid_q;
      moved_index_q   <= product_index_q;
      moved_be_bank_q <= product_be_bank_q;
      moved_qidx_q    <= product_qidx_q;
    end

    assign count_saturated[lane] = moved_saturated_q;

    // IMPORT STORE
    // Flops, because every fit pipeline reads every layer in the same cycle.
    tt_stored_import_t [1:0][EDGE_SEGS-1:0] store_q;

    always_ff @(posedge clk_i) begin
      if (moved_valid_q) begin
        store_q[moved_be_bank_q][moved_index_q] <= '{
            y: moved_y_q,
            padrow: moved_padrow_q,
            pid: moved_pid_q
        };
      end
    end

    for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
      always_ff @(posedge clk_i) begin
        if (int'(imp_rd_i[port][lane].index) < EDGE_SEGS) begin
          imp_rd_data_o[port][lane] <=
              store_q[imp_rd_i[port][lane].be_bank][imp_rd_i[port][lane].index];
        end else begin
          imp_rd_data_o[port][lane] <= '0;
        end
      end
    end

    // PROJECTION
    proj_tag_t proj_tag;
    proj_tag_t imp_tag;

    assign proj_tag = '{qidx: moved_qidx_q, index: moved_index_q, padrow: moved_padrow_q};

    tt_projection #(
        .T(proj_tag_t)
    ) u_projection (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .seg_valid_i (moved_valid_q),
        .seg_y_i     (moved_y_q),
        .seg_defl_i  (moved_defl_q),
        .seg_tag_i   (proj_tag),
        .yproj_c_i   (coef_yproj_q),
        .alpha_c_i   (coef_alpha_q),
        .proj_valid_o(imp_valid_o[lane]),
        .proj_yproj_o(imp_o[lane].yproj),
        .proj_alpha_o(imp_o[lane].alpha),
        .proj_tag_o  (imp_tag)
    );

    assign imp_o[lane].source = SOURCE;
    assign imp_o[lane].index  = imp_tag.index;
    assign imp_o[lane].padrow = imp_tag.padrow;

  end

  // COUNTERS
  function automatic logic [XCNT_INC_W-1:0] ones(logic [LAYERS-1:0] pulses);
    logic [XCNT_INC_W-1:0] total = '0;
    for (int lane = 0; lane < LAYERS; lane++) total += XCNT_INC_W'(pulses[lane]);
    return total;
  endfunction

  // The pulses are registered before they are summed, to keep the sum off the check stage.
  logic [LAYERS-1:0] pulse_received_q;
  logic [LAYERS-1:0] pulse_parity_q;
  logic [LAYERS-1:0] pulse_framing_q;
  logic [LAYERS-1:0] pulse_count_q;
  logic [LAYERS-1:0] pulse_capacity_q;
  logic [LAYERS-1:0] pulse_stale_q;
  logic [LAYERS-1:0] pulse_newer_q;
  logic [LAYERS-1:0] pulse_unawaited_q;
  logic [LAYERS-1:0] pulse_timeout_q;
  logic [LAYERS-1:0] pulse_saturated_q;
  logic [LAYERS-1:0] pulse_mismatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_received_q  <= '0;
      pulse_parity_q    <= '0;
      pulse_framing_q   <= '0;
      pulse_count_q     <= '0;
      pulse_capacity_q  <= '0;
      pulse_stale_q     <= '0;
      pulse_newer_q     <= '0;
      pulse_unawaited_q <= '0;
      pulse_timeout_q   <= '0;
      pulse_saturated_q <= '0;
      pulse_mismatch_q  <= '0;
      count_o           <= '0;
    end else begin
      pulse_received_q  <= count_received;
      pulse_parity_q    <= count_parity;
      pulse_framing_q   <= count_framing;
      pulse_count_q     <= count_count;
      pulse_capacity_q  <= count_capacity;
      pulse_stale_q     <= count_stale;
      pulse_newer_q     <= count_newer;
      pulse_unawaited_q <= count_unawaited;
      pulse_timeout_q   <= count_timeout;
      pulse_saturated_q <= count_saturated;
      pulse_mismatch_q  <= count_mismatch;

      count_o.received  <= ones(pulse_received_q);
      count_o.parity    <= ones(pulse_parity_q);
      count_o.framing   <= ones(pulse_framing_q);
      count_o.count     <= ones(pulse_count_q);
      count_o.capacity  <= ones(pulse_capacity_q);
      count_o.stale     <= ones(pulse_stale_q);
      count_o.newer     <= ones(pulse_newer_q);
      count_o.unawaited <= ones(pulse_unawaited_q);
      count_o.missing   <= ones(pulse_newer_q);
      count_o.timeout   <= ones(pulse_timeout_q);
      count_o.saturated <= ones(pulse_saturated_q);
      count_o.mismatch  <= ones(pulse_mismatch_q);
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (await_push |-> !await_valid_q)
  else $error("xchg_in %0d: event awaited while another is still open", SIDE);

  assert property (await_valid_q && !await_done_q && await_timer_q == '0 |-> await_retire)
  else $error("xchg_in %0d: awaited event open past its timeout", SIDE);

  assert property (await_retire |=> ##(CLOSE_STAGES-1) xin_close_valid_o)
  else $error("xchg_in %0d: close not reported", SIDE);

  assert property (xin_close_valid_o |-> await_valid_q && await_done_q)
  else $error("xchg_in %0d: close without an awaited event", SIDE);

  assert property (xin_close_valid_o |=> !await_valid_q || $past(await_push))
  else $error("xchg_in %0d: awaited event kept after its close", SIDE);

  assert property (await_retire |-> !(await_valid_q && await_done_q))
  else $error("xchg_in %0d: second close of one awaited event", SIDE);

  assert property (!$isunknown({imp_valid_o, xin_close_valid_o}))
  else $error("xchg_in %0d: unknown valid", SIDE);

  for (genvar lane = 0; lane < LAYERS; lane++) begin : g_lane_check
    assert property (g_lane[lane].open_q == OPEN_MATCHING |-> await_valid_q && !await_done_q &&
                     !lane_closed_q[lane])
    else
      $error("xchg_in %0d lane %0d: matching exchange event without an awaited event", SIDE, lane);

    assert property (imp_valid_o[lane] |-> await_valid_q &&
                     g_lane[lane].imp_tag.qidx == await_qidx_q)
    else $error("xchg_in %0d lane %0d: import of an event that is not awaited", SIDE, lane);

    assert property (imp_valid_o[lane] |-> int'(g_lane[lane].imp_tag.index) < EDGE_SEGS)
    else $error("xchg_in %0d lane %0d: import index past EDGE_SEGS", SIDE, lane);

    for (genvar port = 0; port < READ_PORTS; port++) begin : g_read_check
      assert property (imp_rd_i[port][lane].valid |-> int'(imp_rd_i[port][lane].index) < EDGE_SEGS)
      else $error("xchg_in %0d lane %0d: store read %0d out of range", SIDE, lane, port);
    end
  end

endmodule
