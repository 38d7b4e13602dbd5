// Fit coefficient and tilt tables in two banks, written over the table bus.
module tt_fit_tables
  import tt_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT,
    parameter type tbl_req_t = tt_tbl_req_t,
    parameter type tbl_rsp_t = tt_tbl_rsp_t,
    parameter int unsigned PIPES = MAX_CHANNELS,
    localparam int unsigned LAYERS = BUILD.layers
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  tbl_req_t                                                        tbl_req_i,
    output tbl_rsp_t                                                        tbl_rsp_o,
    input  logic                                                            active_bank_i,
    input  logic                                                            bank_copy_i,
    input  logic     [PIPES-1:0]                                            coef_rd_bank_i,
    input  logic     [PIPES-1:0][MAX_LAYERS-1:0]                            coef_rd_mask_i,
    output tt_coef_t [PIPES-1:0]                                            coef_o,
    input  logic     [PIPES-1:0]                                            tilt_rd_bank_i,
    // One-hot source of the hit of each layer, and the pad rows of the read words by source
    input  logic     [PIPES-1:0][    LAYERS-1:0][SOURCES-1:0]               tilt_rd_source_i,
    input  logic     [PIPES-1:0][    LAYERS-1:0][SOURCES-1:0][PADROW_W-1:0] word_padrow_i,
    output logic     [PIPES-1:0][    LAYERS-1:0][ COEF_W-1:0]               tilt_o
);

  localparam int unsigned MASKS = 2 ** LAYERS;
  localparam int unsigned COEFS = 2 * LAYERS + 2;
  localparam int unsigned K_INDEX = 2 * LAYERS;
  localparam int unsigned C2_INDEX = 2 * LAYERS + 1;
  localparam int unsigned COEF_IDX_W = $clog2(COEFS);
  localparam int unsigned LAYER_IDX_W = $clog2(LAYERS);

  // REGISTER MAP
  // TILT[i][p] lies at ADDR_TILT + 64i + 4p and FIT[m][j] at ADDR_FIT + 128m + 4j.
  localparam int unsigned ADDR_W = $bits(tbl_req_i.addr);
  localparam logic [ADDR_W-1:0] ADDR_TILT = 16'h4000;
  localparam logic [ADDR_W-1:0] ADDR_FIT = 16'h8000;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned TILT_LAYER_W = $clog2(MAX_LAYERS);
  localparam int unsigned TILT_LAYER_LSB = WORD_LSB + PADROW_W;
  localparam int unsigned TILT_TOP = TILT_LAYER_LSB + TILT_LAYER_W;  // lowest bit above the table
  localparam int unsigned FIT_WORD_W = 5;  // 32 word slots per mask
  localparam int unsigned FIT_MASK_LSB = WORD_LSB + FIT_WORD_W;
  localparam int unsigned FIT_TOP = FIT_MASK_LSB + MAX_LAYERS;

  // Words of one layer mask: A of each layer, then B of each layer, K and C2
  localparam logic [FIT_WORD_W-1:0] FIT_B = FIT_WORD_W'(MAX_LAYERS);
  localparam logic [FIT_WORD_W-1:0] FIT_K = FIT_WORD_W'(2 * MAX_LAYERS);
  localparam logic [FIT_WORD_W-1:0] FIT_WORDS = FIT_WORD_W'(2 * MAX_LAYERS + 2);

  typedef logic [COEF_W-1:0] coef_word_t;
  typedef coef_word_t [COEFS-1:0] coef_set_t;
  typedef coef_word_t [LAYERS-1:0][NUM_PADROWS-1:0] tilt_bank_t;
  typedef coef_set_t [MASKS-1:0] fit_bank_t;

  // One wide vector per bank makes the bank copy a single assignment.
  tilt_bank_t                    tilt_q        [2];
  fit_bank_t                     fit_q         [2];

  tbl_rsp_t                      rsp_q;

  logic                          shadow_bank;
  logic                          is_tilt;
  logic                          is_fit;
  logic                          tilt_in_build;
  logic                          fit_in_build;
  logic       [TILT_LAYER_W-1:0] tilt_layer;
  logic       [    PADROW_W-1:0] tilt_padrow;
  logic       [  MAX_LAYERS-1:0] fit_mask;
  logic       [  FIT_WORD_W-1:0] fit_coef;
  logic       [  COEF_IDX_W-1:0] fit_index;
  logic                          accept;
  logic                          do_write;
  coef_word_t                    read_word;

  // ADDRESS DECODE
  assign shadow_bank = !active_bank_i;
  assign accept      = tbl_req_i.valid && !rsp_q.ready;

  // The byte offset is ignored and every access addresses a whole word.
  assign tilt_layer  = tbl_req_i.addr[TILT_TOP-1:TILT_LAYER_LSB];
  assign tilt_padrow = tbl_req_i.addr[TILT_LAYER_LSB-1:WORD_LSB];
  assign fit_mask    = tbl_req_i.addr[FIT_TOP-1:FIT_MASK_LSB];
  assign fit_coef    = tbl_req_i.addr[FIT_MASK_LSB-1:WORD_LSB];

  assign is_tilt     = tbl_req_i.addr >> TILT_TOP == ADDR_TILT >> TILT_TOP;
  assign is_fit      = tbl_req_i.addr >> FIT_TOP == ADDR_FIT >> FIT_TOP && fit_coef < FIT_WORDS;

  always_comb begin
    tilt_in_build = int'(tilt_layer) < LAYERS;
    fit_in_build  = 1'b0;
    fit_index     = '0;
    if (int'(fit_mask) < MASKS) begin
      if (fit_coef < FIT_B) begin
        fit_in_build = int'(fit_coef) < LAYERS;
        fit_index    = COEF_IDX_W'(fit_coef);
      end else if (fit_coef < FIT_K) begin
        fit_in_build = int'(fit_coef) - int'(FIT_B) < LAYERS;
        fit_index    = COEF_IDX_W'(int'(fit_coef) - int'(FIT_B) + LAYERS);
      end else begin
        fit_in_build = 1'b1;
        fit_index    = fit_coef == FIT_K ? COEF_IDX_W'(K_INDEX) : COEF_IDX_W'(C2_INDEX);
      end
    end
  end

  assign do_write = accept && tbl_req_i.write;

  // Layer and coefficient are selected by compare, because neither count is a power of two.
  always_comb begin
    read_word = '0;
    if (is_tilt && tilt_in_build) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        if (tilt_layer == TILT_LAYER_W'(layer)) read_word = tilt_q[shadow_bank][layer][tilt_padrow];
      end
    end else if (is_fit && fit_in_build) begin
      for (int unsigned coef = 0; coef < COEFS; coef++) begin
        if (fit_index == COEF_IDX_W'(coef))
          read_word = fit_q[shadow_bank][fit_mask[LAYERS-1:0]][coef];
      end
    end
  end

  // TABLE BUS RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= accept;
      rsp_q.error <= accept && !is_tilt && !is_fit;
      rsp_q.rdata <= accept && !tbl_req_i.write ? {16'h0000, read_word} : 32'h0;
    end
  end

  assign tbl_rsp_o = rsp_q;

  // STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        tilt_q[bank] <= '0;
        for (int unsigned mask = 0; mask < MASKS; mask++) begin
          fit_q[bank][mask] <= '0;
        end
      end
    end else begin
      if (bank_copy_i) begin
        tilt_q[shadow_bank] <= tilt_q[active_bank_i];
        fit_q[shadow_bank]  <= fit_q[active_bank_i];
      end
      if (do_write && is_tilt && tilt_in_build) begin
        tilt_q[shadow_bank][tilt_layer[LAYER_IDX_W-1:0]][tilt_padrow] <= tbl_req_i.wdata[15:0];
      end
      if (do_write && is_fit && fit_in_build) begin
        fit_q[shadow_bank][fit_mask[LAYERS-1:0]][fit_index] <= tbl_req_i.wdata[15:0];
      end
    end
  end

  // PIPELINE READ PORTS
  // The pad row of each hit is selected here from the store read data, because a select in the
  // pipeline would put logic between an input and an output of that unit.
  logic [PIPES-1:0][LAYERS-1:0][PADROW_W-1:0] hit_padrow;

  always_comb begin
    hit_padrow = '0;
    for (int unsigned pipe = 0; pipe < PIPES; pipe++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        for (int unsigned source = 0; source < SOURCES; source++) begin
          hit_padrow[pipe][layer] |= word_padrow_i[pipe][layer][source]
              & {PADROW_W{tilt_rd_source_i[pipe][layer][source]}};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_o <= '0;
      tilt_o <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < PIPES; pipe++) begin
        coef_o[pipe] <= '0;
        for (int unsigned layer = 0; layer < LAYERS; layer++) begin
          coef_o[pipe].a[layer] <=
              fit_q[coef_rd_bank_i[pipe]][coef_rd_mask_i[pipe][LAYERS-1:0]][layer];
          coef_o[pipe].b[layer] <=
              fit_q[coef_rd_bank_i[pipe]][coef_rd_mask_i[pipe][LAYERS-1:0]][LAYERS+layer];
          tilt_o[pipe][layer] <= tilt_q[tilt_rd_bank_i[pipe]][layer][hit_padrow[pipe][layer]];
        end
        coef_o[pipe].k  <= fit_q[coef_rd_bank_i[pipe]][coef_rd_mask_i[pipe][LAYERS-1:0]][K_INDEX];
        coef_o[pipe].c2 <= fit_q[coef_rd_bank_i[pipe]][coef_rd_mask_i[pipe][LAYERS-1:0]][C2_INDEX];
      end
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (rsp_q.ready |-> $past(tbl_req_i.valid))
  else $error("table response without a request");

  assert property (tbl_req_i.valid && !rsp_q.ready |=> tbl_req_i.valid && $stable(tbl_req_i.addr))
  else $error("table request withdrawn before its response");

  assert property (rsp_q.ready |=> !rsp_q.ready)
  else $error("table response longer than one cycle");

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe_check
    assert property (!$isunknown(coef_rd_bank_i[pipe]) && !$isunknown(tilt_rd_bank_i[pipe]))
    else $error("unknown table bank on read port %0d", pipe);
  end

endmodule
