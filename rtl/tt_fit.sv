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
    // Import store reads of the lower and upper side, data one cycle after the address
    output tt_import_rd_t     [1:0][LAYERS-1:0]           imp_rd_o,
    input  tt_stored_import_t [1:0][LAYERS-1:0]           imp_rd_data_i,
    // Table reads, data one cycle after the address
    output logic                                          coef_rd_bank_o,
    output logic           [MAX_LAYERS-1:0]               coef_rd_mask_o,
    input  tt_coef_t                                      coef_i,
    output logic                                          tilt_rd_bank_o,
    output logic           [    LAYERS-1:0][ SOURCES-1:0] tilt_rd_source_o,
    input  logic           [    LAYERS-1:0][  COEF_W-1:0] tilt_i,
    // Result
    output logic                                          res_valid_o,
    output tt_fit_res_t                                   res_o
);

  localparam logic [MAX_LAYERS-1:0] LAYER_MASK = MAX_LAYERS'((1 << LAYERS) - 1);
  localparam int unsigned LANES = tt_lanes(BUILD);
  localparam int unsigned STAGES = 18;
  localparam int unsigned TERMS = 8;  // adder tree inputs, layers padded with zero
  localparam int unsigned PROD_W = 30;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned PART_W = 25;  // 16-bit by 9-bit signed product
  localparam logic [1:0] KIND_IMPORT_TRACK = 2'b00;  // record with an imported reference

  typedef logic signed [15:0] word_t;
  typedef logic signed [31:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic word_t sat16(sum_t value);
    if (value > sum_t'(32767)) return 16'sh7fff;
    if (value < -sum_t'(32768)) return 16'sh8000;
    return value[15:0];
  endfunction

  // REQUEST REGISTER
  // The remover sends its request from S2 without a register. It is registered here and the reads
  // leave from the register, so no path runs from the request to an output of the unit.
  logic        req_valid_q;
  tt_fit_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= fit_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= fit_req_i;
  end

  // STAGE VALIDS
  logic [STAGES:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], req_valid_q};
    end
  end

  // TRACK INFORMATION
  // The result record travels with the track and takes its PID sum and q/pt on the way.
  tt_fit_res_t info_q[STAGES+1];
  tt_fit_res_t info_in;
  tt_segid_t ref_segid;
  logic [3:0] hits;
  logic [3:0] local_hits;
  logic [3:0] imported_hits;
  logic lower_import;
  logic kept;

  always_comb begin
    ref_segid = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (req_q.cand.lane == LANE_W'(lane)) begin
        ref_segid = req_q.cand.segid[tt_ref_layer(BUILD, lane)];
      end
    end
    hits          = '0;
    local_hits    = '0;
    imported_hits = '0;
    lower_import  = 1'b0;
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      if (req_q.cand.mask[layer]) begin
        hits += 4'd1;
        if (req_q.cand.segid[layer].source[1]) imported_hits += 4'd1;
        else local_hits += 4'd1;
        if (req_q.cand.segid[layer].source == SOURCE_LOWER) lower_import = 1'b1;
      end
    end
  end

  // Ownership: on a tie the track goes to the lower sector, whose imports all come from above
  assign kept = local_hits > imported_hits || (local_hits == imported_hits && !lower_import);

  always_comb begin
    info_in                  = '0;
    info_in.cslot            = req_q.cslot;
    info_in.gen              = req_q.gen;
    info_in.be_bank          = req_q.cand.be_bank;
    info_in.hits             = hits;
    info_in.ceded            = !kept;
    info_in.record.kind      = ref_segid.source[1] ? KIND_IMPORT_TRACK : KIND_TRACK;
    info_in.record.mask      = req_q.cand.mask;
    info_in.record.channel   = req_q.cand.channel;
    info_in.record.lane      = req_q.cand.lane;
    info_in.record.ref_half  = ref_segid.source[0];
    info_in.record.ref_index = ref_segid.index;
    info_in.record.ref_yproj = req_q.cand.ref_yproj;
  end

  // STAGE 0: SEGMENT READ
  // The read banks come straight from flops, one per table, because each selects between the
  // banks of every coefficient word. The bank is low between tracks, so the read mux never sees
  // an unknown select.
  (* keep *) logic coef_bank_q;
  (* keep *) logic tilt_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_bank_q <= 1'b0;
      tilt_bank_q <= 1'b0;
    end else begin
      coef_bank_q <= req_valid_q && be_cfg_bank_i[req_q.cand.be_bank];
      tilt_bank_q <= req_valid_q && be_cfg_bank_i[req_q.cand.be_bank];
    end
  end

  // The source of each layer is registered as a one-hot pick of the four words, so the hit
  // select of stage 1 is an AND-OR from flops. The tables select the pad row with the same pick.
  logic [LAYERS-1:0][SOURCES-1:0] pick_q;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_seg_rd
    assign seg_rd_o[layer].be_bank = req_q.cand.be_bank;
    assign seg_rd_o[layer].index   = req_q.cand.segid[layer].index;

    for (genvar side = 0; side < 2; side++) begin : g_side
      assign imp_rd_o[side][layer].valid = req_valid_q && req_q.cand.mask[layer]
          && req_q.cand.segid[layer].source == (side == 0 ? SOURCE_LOWER : SOURCE_UPPER);
      assign imp_rd_o[side][layer].be_bank = req_q.cand.be_bank;
      assign imp_rd_o[side][layer].index = req_q.cand.segid[layer].index[XIDX_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    info_q[1] <= info_in;
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      pick_q[layer] <= SOURCES'(1) << req_q.cand.segid[layer].source;
    end
  end

  // STAGE 1: HIT SELECT, TILT READ AND COEFFICIENT READ
  // A local y is sign-extended to the 14 bits of an imported y'.
  tt_stored_import_t [LAYERS-1:0][SOURCES-1:0] word;
  tt_stored_import_t [LAYERS-1:0] hit;
  logic signed [PROJ_Y_W-1:0] y_q[LAYERS];
  logic [PID_W-1:0] pid_q[LAYERS];

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_hit
    for (genvar half = 0; half < 2; half++) begin : g_local
      assign word[layer][half] = '{
          y: PROJ_Y_W'($signed(seg_rd_data_i[2*layer+half].y)),
          padrow: seg_rd_data_i[2*layer+half].padrow,
          pid: seg_rd_data_i[2*layer+half].pid
      };
    end
    assign word[layer][2] = imp_rd_data_i[0][layer];
    assign word[layer][3] = imp_rd_data_i[1][layer];

    always_comb begin
      hit[layer] = '0;
      for (int unsigned source = 0; source < SOURCES; source++) begin
        hit[layer] |= word[layer][source] & {$bits(tt_stored_import_t){pick_q[layer][source]}};
      end
    end
  end

  assign tilt_rd_bank_o   = tilt_bank_q;
  assign tilt_rd_source_o = pick_q;
  assign coef_rd_bank_o   = coef_bank_q;
  assign coef_rd_mask_o   = info_q[1].record.mask;

  always_ff @(posedge clk_i) begin
    info_q[2] <= info_q[1];
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      y_q[layer]   <= hit[layer].y;
      pid_q[layer] <= hit[layer].pid;
    end
  end

  // STAGE 2: TILT CORRECTION, PID SUM AND COEFFICIENT REGISTER
  // The coefficients are read a cycle ahead and registered here, so the products of stage 3 start
  // from local flops rather than from the table read mux. The corrected positions are registered
  // once for A and once for B and kept apart in synthesis, which halves the load on their bits.
  (* keep *) logic signed [YPROJ_W-1:0] yp_q[2][LAYERS];
  logic [PIDSUM_W-1:0] pid_sum;
  word_t coef_a_q[TERMS];
  word_t coef_b_q[TERMS];
  word_t k_q[3:16];
  word_t c2_q[3:11];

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
      coef_a_q[term] <= '0;
      coef_b_q[term] <= '0;
      if (term < LAYERS) begin
        coef_a_q[term] <= coef_i.a[term];
        coef_b_q[term] <= coef_i.b[term];
        for (int unsigned copy = 0; copy < 2; copy++) begin
          yp_q[copy][term] <= '0;
          if (info_q[2].record.mask[term]) begin
            yp_q[copy][term] <= YPROJ_W'(YPROJ_W'(y_q[term]) + tilt_i[term][YPROJ_W-1:0]);
          end
        end
      end
    end
  end

  // STAGE 3: PRODUCTS IN CARRY-SAVE FORM
  // The products of the line fit leave this stage as a sum and a carry vector, which the next
  // stage adds. Products that ended in their own add missed the clock under the wire loads of the
  // full block.
  logic [PROD_W-1:0] prod_a_sum  [TERMS];
  logic [PROD_W-1:0] prod_a_carry[TERMS];
  logic [PROD_W-1:0] prod_b_sum  [TERMS];
  logic [PROD_W-1:0] prod_b_carry[TERMS];

  for (genvar term = 0; term < TERMS; term++) begin : g_product
    if (term < LAYERS) begin : g_layer
      tt_mult_csa #(
          .A_W  (COEF_W),
          .B_W  (YPROJ_W),
          .OUT_W(PROD_W)
      ) u_mult_a (
          .a_i     (coef_a_q[term]),
          .b_i     (yp_q[0][term]),
          .addend_i('0),
          .sum_o   (prod_a_sum[term]),
          .carry_o (prod_a_carry[term])
      );

      tt_mult_csa #(
          .A_W  (COEF_W),
          .B_W  (YPROJ_W),
          .OUT_W(PROD_W)
      ) u_mult_b (
          .a_i     (coef_b_q[term]),
          .b_i     (yp_q[1][term]),
          .addend_i('0),
          .sum_o   (prod_b_sum[term]),
          .carry_o (prod_b_carry[term])
      );
    end else begin : g_padding
      assign prod_a_sum[term]   = '0;
      assign prod_a_carry[term] = '0;
      assign prod_b_sum[term]   = '0;
      assign prod_b_carry[term] = '0;
    end
  end

  logic [PROD_W-1:0] prod_a_sum_q  [TERMS];
  logic [PROD_W-1:0] prod_a_carry_q[TERMS];
  logic [PROD_W-1:0] prod_b_sum_q  [TERMS];
  logic [PROD_W-1:0] prod_b_carry_q[TERMS];

  always_ff @(posedge clk_i) begin
    info_q[4] <= info_q[3];
    k_q[4]    <= k_q[3];
    c2_q[4]   <= c2_q[3];
    for (int unsigned term = 0; term < TERMS; term++) begin
      prod_a_sum_q[term]   <= prod_a_sum[term];
      prod_a_carry_q[term] <= prod_a_carry[term];
      prod_b_sum_q[term]   <= prod_b_sum[term];
      prod_b_carry_q[term] <= prod_b_carry[term];
    end
  end

  // STAGE 4: PRODUCTS
  logic signed [PROD_W-1:0] prod_a_q[TERMS];
  logic signed [PROD_W-1:0] prod_b_q[TERMS];

  always_ff @(posedge clk_i) begin
    for (int unsigned term = 0; term < TERMS; term++) begin
      prod_a_q[term] <= prod_a_sum_q[term] + prod_a_carry_q[term];
      prod_b_q[term] <= prod_b_sum_q[term] + prod_b_carry_q[term];
    end
  end

  // STAGES 5 TO 7: SUMS
  sum_t sum_a4_q[4];
  sum_t sum_b4_q[4];
  sum_t sum_a2_q[2];
  sum_t sum_b2_q[2];
  sum_t sum_a;
  sum_t sum_b;
  word_t a_q[8:9];
  word_t b_q[8:9];

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < 4; pair++) begin
      sum_a4_q[pair] <= sum_t'(prod_a_q[2*pair]) + sum_t'(prod_a_q[2*pair+1]);
      sum_b4_q[pair] <= sum_t'(prod_b_q[2*pair]) + sum_t'(prod_b_q[2*pair+1]);
    end
    for (int unsigned half = 0; half < 2; half++) begin
      sum_a2_q[half] <= sum_a4_q[2*half] + sum_a4_q[2*half+1];
      sum_b2_q[half] <= sum_b4_q[2*half] + sum_b4_q[2*half+1];
    end
  end

  assign sum_a = sum_a2_q[0] + sum_a2_q[1];
  assign sum_b = sum_b2_q[0] + sum_b2_q[1];

  always_ff @(posedge clk_i) begin
    a_q[8] <= sat16(sum_a >>> 11);
    b_q[8] <= sat16(sum_b >>> 10);
  end

  // STAGE 8: SQUARES
  /* verilator lint_off UNUSEDSIGNAL */  // only the shifted bits of the squares are kept
  prod_t bb;
  prod_t aa_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [30:15] bb_q;
  word_t aa_q;

  assign bb      = b_q[8] * b_q[8];
  assign aa_full = a_q[8] * a_q[8];

  always_ff @(posedge clk_i) begin
    a_q[9] <= a_q[8];
    b_q[9] <= b_q[8];
    bb_q   <= bb[30:15];
    aa_q   <= aa_full[31:16];
  end

  // STAGE 9: CURVATURE HALF PRODUCTS
  // b*b >>> 15 exceeds 32767 only for b = -32768, where bit 30 of the square is set.
  logic [14:0] b2;
  word_t b2_minus;
  logic signed [PART_W-1:0] t1_high_q;
  logic signed [PART_W-1:0] t1_low_q;
  logic signed [PART_W-1:0] ab_high_q;
  logic signed [PART_W-1:0] ab_low_q;
  logic [14:0] b2_q[10:14];

  assign b2       = bb_q[30] ? 15'h7fff : bb_q[29:15];
  assign b2_minus = {1'b1, b2};

  always_ff @(posedge clk_i) begin
    b2_q[10]  <= b2;
    t1_high_q <= PART_W'(a_q[9] * $signed(b2_minus[15:8]));
    t1_low_q  <= PART_W'(a_q[9] * $signed({1'b0, b2_minus[7:0]}));
    ab_high_q <= PART_W'(aa_q * $signed(b_q[9][15:8]));
    ab_low_q  <= PART_W'(aa_q * $signed({1'b0, b_q[9][7:0]}));
  end

  // STAGE 10: CURVATURE TERMS
  // a*a >>> 16 is at most 16384, so aa*b >>> 15 always fits in 16 bits and is kept without
  // saturation.
  sum_t t1_full;
  /* verilator lint_off UNUSEDSIGNAL */  // only the shifted bits of the product are kept
  sum_t ab_full;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t t1_q[11:13];
  word_t ab_q;

  assign t1_full = (sum_t'(t1_high_q) <<< 8) + sum_t'(t1_low_q);
  assign ab_full = (sum_t'(ab_high_q) <<< 8) + sum_t'(ab_low_q);

  always_ff @(posedge clk_i) begin
    b2_q[11] <= b2_q[10];
    t1_q[11] <= sat16(t1_full >>> 15);
    ab_q     <= ab_full[30:15];
  end

  // STAGE 11: SECOND ORDER HALF PRODUCTS
  logic signed [PART_W-1:0] t2_high_q;
  logic signed [PART_W-1:0] t2_low_q;

  always_ff @(posedge clk_i) begin
    b2_q[12]  <= b2_q[11];
    t1_q[12]  <= t1_q[11];
    t2_high_q <= PART_W'(ab_q * $signed(c2_q[11][15:8]));
    t2_low_q  <= PART_W'(ab_q * $signed({1'b0, c2_q[11][7:0]}));
  end

  // STAGE 12: SECOND ORDER TERM
  sum_t  t2_full;
  word_t t2_q;

  assign t2_full = (sum_t'(t2_high_q) <<< 8) + sum_t'(t2_low_q);

  always_ff @(posedge clk_i) begin
    b2_q[13] <= b2_q[12];
    t1_q[13] <= t1_q[12];
    t2_q     <= sat16(t2_full >>> 12);
  end

  // STAGE 13: SERIES SUM
  word_t s_q[14:15];

  always_ff @(posedge clk_i) begin
    b2_q[14] <= b2_q[13];
    s_q[14]  <= sat16(sum_t'(t1_q[13]) + sum_t'(t2_q));
  end

  // STAGE 14: SLOPE CORRECTION PRODUCT
  // b2 >> 1 is below 16384, so s*(b2 >> 1) >>> 15 always fits in 16 bits.
  /* verilator lint_off UNUSEDSIGNAL */  // only the shifted bits of the product are kept
  prod_t sb;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t sb_q;

  assign sb = s_q[14] * $signed({2'b00, b2_q[14][14:1]});

  always_ff @(posedge clk_i) begin
    s_q[15] <= s_q[14];
    sb_q    <= sb[30:15];
  end

  // STAGE 15: SLOPE CORRECTION
  // p = s - sb lies roughly between s/2 and s, so the 16-bit difference never overflows.
  word_t p_q;

  always_ff @(posedge clk_i) begin
    p_q <= s_q[15] - sb_q;
  end

  // STAGE 16: Q/PT HALF PRODUCTS
  logic signed [PART_W-1:0] qpt_high_q;
  logic signed [PART_W-1:0] qpt_low_q;

  always_ff @(posedge clk_i) begin
    qpt_high_q <= PART_W'(p_q * $signed(k_q[16][15:8]));
    qpt_low_q  <= PART_W'(p_q * $signed({1'b0, k_q[16][7:0]}));
  end

  // STAGE 17: Q/PT
  sum_t qpt_full;

  assign qpt_full = (sum_t'(qpt_high_q) <<< 8) + sum_t'(qpt_low_q);

  always_ff @(posedge clk_i) begin
    info_q[18]            <= info_q[17];
    info_q[18].record.qpt <= sat16(qpt_full >>> 14);
  end

  // COEFFICIENT AND RECORD DELAY LINES
  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 5; stage <= 17; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
    for (int unsigned stage = 5; stage <= 16; stage++) begin
      k_q[stage] <= k_q[stage-1];
    end
    for (int unsigned stage = 5; stage <= 11; stage++) begin
      c2_q[stage] <= c2_q[stage-1];
    end
  end

  assign res_valid_o = valid_q[STAGES];
  assign res_o       = info_q[STAGES];

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) fit_valid_i |-> !$isunknown(fit_req_i))
  else $error("fit request with unknown fields");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q |-> (req_q.cand.mask & ~LAYER_MASK) == '0 && hits >= 4'(BUILD.min_layers))
  else $error("fit request with an impossible layer mask");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q |-> int'(req_q.cand.lane) < LANES)
  else $error("fit request with an unknown lane");

  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> !$isunknown(res_o))
  else $error("fit result with unknown fields");

endmodule
