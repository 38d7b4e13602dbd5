// Track fit and pt pipeline of one remover port.
module tt_fit
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD  = TT_BUILD_DEFAULT,
    localparam int unsigned LAYERS = BUILD.layers,
    localparam int unsigned LINKS  = tt_links(BUILD)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          fit_valid_i,
    input  tt_fit_req_t                                   fit_req_i,
    input  logic           [           1:0]               be_cfg_bank_i,
    // Segment store reads, data one cycle after the address
    output tt_store_rd_t   [    LAYERS-1:0]               seg_rd_o,
    input  tt_stored_seg_t [     LINKS-1:0]               seg_rd_data_i,
    // Table reads, data one cycle after the address
    output logic                                          coef_rd_bank_o,
    output logic           [MAX_LAYERS-1:0]               coef_rd_mask_o,
    input  tt_coef_t                                      coef_i,
    output logic                                          tilt_rd_bank_o,
    output logic           [    LAYERS-1:0][PADROW_W-1:0] tilt_rd_padrow_o,
    input  logic           [    LAYERS-1:0][  COEF_W-1:0] tilt_i,
    // Result
    output logic                                          res_valid_o,
    output tt_fit_res_t                                   res_o
);

  localparam logic [MAX_LAYERS-1:0] LAYER_MASK = MAX_LAYERS'((1 << LAYERS) - 1);
  localparam int unsigned LANES = tt_lanes(BUILD);
  localparam int unsigned STAGES = 14;
  localparam int unsigned TERMS = 8;  // adder tree inputs, layers padded with zero
  localparam int unsigned PROD_W = 30;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned QPT_PART_W = 25;  // 16-bit by 9-bit signed product

  typedef logic signed [15:0] word_t;
  typedef logic signed [31:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic word_t sat16(sum_t value);
    if (value > sum_t'(32767)) return 16'sh7fff;
    if (value < -sum_t'(32768)) return 16'sh8000;
    return value[15:0];
  endfunction

  // STAGE VALIDS
  logic [STAGES:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], fit_valid_i};
    end
  end

  // TRACK INFORMATION
  // The result record travels with the track and takes its PID sum and q/pt on the way.
  tt_fit_res_t info_q[STAGES+1];
  tt_fit_res_t info_in;
  tt_segid_t ref_segid;
  logic [3:0] hits;

  always_comb begin
    ref_segid = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (fit_req_i.cand.lane == LANE_W'(lane)) begin
        ref_segid = fit_req_i.cand.segid[tt_ref_layer(BUILD, lane)];
      end
    end
    hits = '0;
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      hits += 4'(fit_req_i.cand.mask[layer]);
    end
  end

  always_comb begin
    info_in                  = '0;
    info_in.cslot            = fit_req_i.cslot;
    info_in.gen              = fit_req_i.gen;
    info_in.be_bank          = fit_req_i.cand.be_bank;
    info_in.hits             = hits;
    info_in.record.kind      = KIND_TRACK;
    info_in.record.mask      = fit_req_i.cand.mask;
    info_in.record.channel   = fit_req_i.cand.channel;
    info_in.record.lane      = fit_req_i.cand.lane;
    info_in.record.ref_half  = ref_segid.half;
    info_in.record.ref_index = ref_segid.index;
    info_in.record.ref_yproj = fit_req_i.cand.ref_yproj;
  end

  // STAGE 0: SEGMENT READ
  logic cfg_bank_q;
  logic [LAYERS-1:0] half_q;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_seg_rd
    assign seg_rd_o[layer].be_bank = fit_req_i.cand.be_bank;
    assign seg_rd_o[layer].index   = fit_req_i.cand.segid[layer].index;
  end

  always_ff @(posedge clk_i) begin
    info_q[1]  <= info_in;
    cfg_bank_q <= be_cfg_bank_i[fit_req_i.cand.be_bank];
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      half_q[layer] <= fit_req_i.cand.segid[layer].half;
    end
  end

  // STAGE 1: HIT SELECT, TILT READ AND COEFFICIENT READ
  tt_stored_seg_t [LAYERS-1:0] hit;
  logic signed [Y_W-1:0] y_q[LAYERS];
  logic [PID_W-1:0] pid_q[LAYERS];

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_hit
    assign hit[layer] = seg_rd_data_i[2*layer+int'(half_q[layer])];
    assign tilt_rd_padrow_o[layer] = hit[layer].padrow;
  end

  // The bank is forced low between tracks so the table read mux never sees an unknown select
  assign tilt_rd_bank_o = valid_q[1] && cfg_bank_q;
  assign coef_rd_bank_o = valid_q[1] && cfg_bank_q;
  assign coef_rd_mask_o = info_q[1].record.mask;

  always_ff @(posedge clk_i) begin
    info_q[2] <= info_q[1];
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      y_q[layer]   <= hit[layer].y;
      pid_q[layer] <= hit[layer].pid;
    end
  end

  // STAGE 2: TILT CORRECTION, PID SUM AND COEFFICIENT REGISTER
  // The coefficients are read a cycle ahead and registered here, so the products of stage 3 start
  // from local flops rather than from the table read mux.
  logic signed [YPROJ_W-1:0] yp_q[TERMS];
  logic [PIDSUM_W-1:0] pid_sum;
  word_t coef_a_q[TERMS];
  word_t coef_b_q[TERMS];
  word_t k_q[3:12];
  word_t c2_q[3:8];

  always_comb begin
    pid_sum = '0;
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      if (info_q[2].record.mask[layer]) begin
        pid_sum += PIDSUM_W'(pid_q[layer]);
      end
    end
  end

  // The corrected position is kept to 14 bits and wraps outside that range.
  always_ff @(posedge clk_i) begin
    info_q[3]                <= info_q[2];
    info_q[3].record.pid_sum <= pid_sum;
    k_q[3]                   <= coef_i.k;
    c2_q[3]                  <= coef_i.c2;
    for (int unsigned term = 0; term < TERMS; term++) begin
      yp_q[term]     <= '0;
      coef_a_q[term] <= '0;
      coef_b_q[term] <= '0;
      if (term < LAYERS) begin
        coef_a_q[term] <= coef_i.a[term];
        coef_b_q[term] <= coef_i.b[term];
        if (info_q[2].record.mask[term]) begin
          yp_q[term] <= YPROJ_W'(YPROJ_W'(y_q[term]) + tilt_i[term][YPROJ_W-1:0]);
        end
      end
    end
  end

  // STAGE 3: PRODUCTS
  logic signed [PROD_W-1:0] prod_a_q[TERMS];
  logic signed [PROD_W-1:0] prod_b_q[TERMS];

  always_ff @(posedge clk_i) begin
    info_q[4] <= info_q[3];
    k_q[4]    <= k_q[3];
    c2_q[4]   <= c2_q[3];
    for (int unsigned term = 0; term < TERMS; term++) begin
      prod_a_q[term] <= PROD_W'(coef_a_q[term] * yp_q[term]);
      prod_b_q[term] <= PROD_W'(coef_b_q[term] * yp_q[term]);
    end
  end

  // STAGES 4 AND 5: SUMS
  // Stage 4 adds four products at once. The carry-save rows in front of its carry-propagate add
  // cost less than a multiply, and the stage saved this way goes to the q/pt saturation.
  sum_t sum_a2_q[2];
  sum_t sum_b2_q[2];
  sum_t sum_a;
  sum_t sum_b;
  word_t a_q[6:7];
  word_t b_q[6:7];

  always_ff @(posedge clk_i) begin
    for (int unsigned half = 0; half < 2; half++) begin
      sum_a2_q[half] <= sum_t'(prod_a_q[4*half]) + sum_t'(prod_a_q[4*half+1]) +
          sum_t'(prod_a_q[4*half+2]) + sum_t'(prod_a_q[4*half+3]);
      sum_b2_q[half] <= sum_t'(prod_b_q[4*half]) + sum_t'(prod_b_q[4*half+1]) +
          sum_t'(prod_b_q[4*half+2]) + sum_t'(prod_b_q[4*half+3]);
    end
  end

  assign sum_a = sum_a2_q[0] + sum_a2_q[1];
  assign sum_b = sum_b2_q[0] + sum_b2_q[1];

  always_ff @(posedge clk_i) begin
    a_q[6] <= sat16(sum_a >>> 11);
    b_q[6] <= sat16(sum_b >>> 10);
  end

  // STAGE 6: SQUARES
  /* verilator lint_off UNUSEDSIGNAL */  // only the shifted bits of the squares are kept
  prod_t bb;
  prod_t aa_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [30:15] bb_q;
  word_t aa_q;

  assign bb      = b_q[6] * b_q[6];
  assign aa_full = a_q[6] * a_q[6];

  always_ff @(posedge clk_i) begin
    a_q[7] <= a_q[6];
    b_q[7] <= b_q[6];
    bb_q   <= bb[30:15];
    aa_q   <= aa_full[31:16];
  end

  // STAGE 7: CURVATURE TERMS
  // b*b >>> 15 exceeds 32767 only for b = -32768, where bit 30 of the square is set.
  // a*a >>> 16 is at most 16384, so aa*b >>> 15 always fits in 16 bits and is kept without
  // saturation. This leaves stage 8 with a bare multiply.
  logic [14:0] b2;
  word_t b2_minus;
  /* verilator lint_off UNUSEDSIGNAL */  // only the shifted bits of the product are kept
  prod_t ab_full;
  /* verilator lint_on UNUSEDSIGNAL */
  prod_t t1_full_q;
  word_t ab_q;
  logic [14:0] b2_q[8:10];

  assign b2       = bb_q[30] ? 15'h7fff : bb_q[29:15];
  assign b2_minus = {1'b1, b2};
  assign ab_full  = aa_q * b_q[7];

  always_ff @(posedge clk_i) begin
    b2_q[8]   <= b2;
    t1_full_q <= a_q[7] * b2_minus;
    ab_q      <= ab_full[30:15];
  end

  // STAGE 8: SECOND ORDER TERM
  word_t t1_q;
  prod_t t2_full_q;

  always_ff @(posedge clk_i) begin
    b2_q[9]   <= b2_q[8];
    t1_q      <= sat16(sum_t'(t1_full_q) >>> 15);
    t2_full_q <= ab_q * c2_q[8];
  end

  // STAGE 9: SERIES SUM
  word_t s_q[10:11];
  word_t t2;

  assign t2 = sat16(sum_t'(t2_full_q) >>> 12);

  always_ff @(posedge clk_i) begin
    b2_q[10] <= b2_q[9];
    s_q[10]  <= sat16(sum_t'(t1_q) + sum_t'(t2));
  end

  // STAGE 10: SLOPE CORRECTION PRODUCT
  // b2 >> 1 is below 16384, so s*(b2 >> 1) >>> 15 always fits in 16 bits.
  /* verilator lint_off UNUSEDSIGNAL */  // only the shifted bits of the product are kept
  prod_t sb;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t sb_q;

  assign sb = s_q[10] * $signed({2'b00, b2_q[10][14:1]});

  always_ff @(posedge clk_i) begin
    s_q[11] <= s_q[10];
    sb_q    <= sb[30:15];
  end

  // STAGE 11: SLOPE CORRECTION
  // p = s - sb lies roughly between s/2 and s, so the 16-bit difference never overflows.
  word_t p_q;

  always_ff @(posedge clk_i) begin
    p_q <= s_q[11] - sb_q;
  end

  // STAGE 12: Q/PT PARTIAL PRODUCTS
  // K is split into a signed high byte and an unsigned low byte. The two short products are faster
  // than one 16x16 multiply, and stage 13 has room for their add ahead of the saturation.
  logic signed [QPT_PART_W-1:0] qpt_high_q;
  logic signed [QPT_PART_W-1:0] qpt_low_q;
  logic signed [7:0] k_high;
  logic signed [8:0] k_low;

  assign k_high = k_q[12][15:8];
  assign k_low  = $signed({1'b0, k_q[12][7:0]});

  always_ff @(posedge clk_i) begin
    qpt_high_q <= QPT_PART_W'(p_q * k_high);
    qpt_low_q  <= QPT_PART_W'(p_q * k_low);
  end

  // STAGE 13: Q/PT
  sum_t qpt_full;

  assign qpt_full = (sum_t'(qpt_high_q) <<< 8) + sum_t'(qpt_low_q);

  always_ff @(posedge clk_i) begin
    info_q[14]            <= info_q[13];
    info_q[14].record.qpt <= sat16(qpt_full >>> 14);
  end

  // COEFFICIENT AND RECORD DELAY LINES
  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 5; stage <= 13; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
    for (int unsigned stage = 5; stage <= 12; stage++) begin
      k_q[stage] <= k_q[stage-1];
    end
    for (int unsigned stage = 5; stage <= 8; stage++) begin
      c2_q[stage] <= c2_q[stage-1];
    end
  end

  assign res_valid_o = valid_q[STAGES];
  assign res_o       = info_q[STAGES];

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) fit_valid_i |-> !$isunknown(fit_req_i))
  else $error("fit request with unknown fields");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fit_valid_i |-> (fit_req_i.cand.mask & ~LAYER_MASK) == '0 && hits >= 4'(BUILD.min_layers))
  else $error("fit request with an impossible layer mask");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fit_valid_i |-> int'(fit_req_i.cand.lane) < LANES)
  else $error("fit request with an unknown lane");

  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> !$isunknown(res_o))
  else $error("fit result with unknown fields");

endmodule
