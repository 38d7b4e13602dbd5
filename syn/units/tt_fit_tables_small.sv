// Fit tables at the small build, laid out alone in place of the default size.
module tt_fit_tables_small
  import tt_pkg::*;
#(
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: MAX_CHANNELS,
        segs_per_link: 16,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned LAYERS = BUILD.layers,
    localparam int unsigned PORTS = tt_ports(BUILD)
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  tt_tbl_req_t                                                        tbl_req_i,
    output tt_tbl_rsp_t                                                        tbl_rsp_o,
    input  logic                                                               active_bank_i,
    input  logic                                                               bank_copy_i,
    input  logic        [PORTS-1:0]                                            coef_rd_bank_i,
    input  logic        [PORTS-1:0][MAX_LAYERS-1:0]                            coef_rd_mask_i,
    output tt_coef_t    [PORTS-1:0]                                            coef_o,
    input  logic        [PORTS-1:0]                                            tilt_rd_bank_i,
    input  logic        [PORTS-1:0][    LAYERS-1:0][SOURCES-1:0]               tilt_rd_source_i,
    input  logic        [PORTS-1:0][    LAYERS-1:0][SOURCES-1:0][PADROW_W-1:0] word_padrow_i,
    output logic        [PORTS-1:0][    LAYERS-1:0][ COEF_W-1:0]               tilt_o
);

  tt_fit_tables #(
      .BUILD    (BUILD),
      .tbl_req_t(tt_tbl_req_t),
      .tbl_rsp_t(tt_tbl_rsp_t),
      .PIPES    (PORTS)
  ) u_fit_tables (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tbl_req_i       (tbl_req_i),
      .tbl_rsp_o       (tbl_rsp_o),
      .active_bank_i   (active_bank_i),
      .bank_copy_i     (bank_copy_i),
      .coef_rd_bank_i  (coef_rd_bank_i),
      .coef_rd_mask_i  (coef_rd_mask_i),
      .coef_o          (coef_o),
      .tilt_rd_bank_i  (tilt_rd_bank_i),
      .tilt_rd_source_i(tilt_rd_source_i),
      .word_padrow_i   (word_padrow_i),
      .tilt_o          (tilt_o)
  );

endmodule
