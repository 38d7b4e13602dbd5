// Link input 0 at the default build, with one segment store read port per remover port.
module tt_link_input_default
  import tt_pkg::*;
#(
    localparam tt_build_t   BUILD = TT_BUILD_DEFAULT,
    localparam int unsigned PORTS = tt_ports(BUILD)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       link_valid_i,
    input  logic           [     31:0] link_data_i,
    input  logic                       link_parity_i,
    input  logic                       ev_open_i,
    input  tt_tag_t                    ev_tag_i,
    input  tt_evcfg_t      [      1:0] evcfg_i,
    input  tt_time_t                   now_i,
    output logic                       close_valid_o,
    output tt_close_t                  close_o,
    output logic                       raw_valid_o,
    output tt_raw_wr_t                 raw_o,
    output logic                       proj_valid_o,
    output tt_proj_t                   proj_o,
    input  tt_store_rd_t   [PORTS-1:0] store_rd_i,
    output tt_stored_seg_t [PORTS-1:0] store_rd_data_o,
    output tt_link_count_t             count_o
);

  tt_link_input #(
      .BUILD     (BUILD),
      .LINK      (0),
      .READ_PORTS(PORTS)
  ) u_link_input (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_valid_i   (link_valid_i),
      .link_data_i    (link_data_i),
      .link_parity_i  (link_parity_i),
      .ev_open_i      (ev_open_i),
      .ev_tag_i       (ev_tag_i),
      .evcfg_i        (evcfg_i),
      .now_i          (now_i),
      .close_valid_o  (close_valid_o),
      .close_o        (close_o),
      .raw_valid_o    (raw_valid_o),
      .raw_o          (raw_o),
      .proj_valid_o   (proj_valid_o),
      .proj_o         (proj_o),
      .store_rd_i     (store_rd_i),
      .store_rd_data_o(store_rd_data_o),
      .count_o        (count_o)
  );

endmodule
