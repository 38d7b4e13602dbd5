// Reduced link input with the deadline entry seen only while the link waits for its close.
module tt_link_input_waiting
  import tt_pkg::*;
#(
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: 3,
        segs_per_link: 2,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned READ_PORTS = 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        link_valid_i,
    input  logic           [          31:0]             link_data_i,
    input  logic                                        link_parity_i,
    input  logic                                        ev_open_i,
    input  tt_tag_t                                     ev_tag_i,
    input  tt_evcfg_t      [           1:0]             evcfg_i,
    input  tt_xchg_cfg_t   [           1:0]             xcfg_i,
    input  tt_time_t                                    now_i,
    output logic                                        close_valid_o,
    output tt_close_t                                   close_o,
    output logic                                        raw_valid_o,
    output tt_raw_wr_t                                  raw_o,
    output logic                                        proj_valid_o,
    output tt_proj_t                                    proj_o,
    output logic                                        edge_valid_o,
    output logic           [          31:0]             edge_word_o,
    output logic           [           1:0]             edge_band_o,
    output logic                                        edge_late_o,
    output logic                                        edge_deadline_o,
    output logic                                        edge_close_valid_o,
    output logic                                        edge_close_ontime_o,
    input  logic           [           1:0]             withhold_i,
    input  logic           [           1:0]             fwd_valid_i,
    input  logic           [           1:0][XIDX_W-1:0] fwd_number_i,
    input  tt_store_rd_t   [READ_PORTS-1:0]             store_rd_i,
    output tt_stored_seg_t [READ_PORTS-1:0]             store_rd_data_o,
    output tt_link_count_t                              count_o,
    output logic           [    QIDX_W-1:0]             deadline_seen_o
);

  tt_link_input #(
      .BUILD     (BUILD),
      .LINK      (0),
      .READ_PORTS(READ_PORTS)
  ) u_link (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .link_valid_i       (link_valid_i),
      .link_data_i        (link_data_i),
      .link_parity_i      (link_parity_i),
      .ev_open_i          (ev_open_i),
      .ev_tag_i           (ev_tag_i),
      .evcfg_i            (evcfg_i),
      .xcfg_i             (xcfg_i),
      .now_i              (now_i),
      .close_valid_o      (close_valid_o),
      .close_o            (close_o),
      .raw_valid_o        (raw_valid_o),
      .raw_o              (raw_o),
      .proj_valid_o       (proj_valid_o),
      .proj_o             (proj_o),
      .edge_valid_o       (edge_valid_o),
      .edge_word_o        (edge_word_o),
      .edge_band_o        (edge_band_o),
      .edge_late_o        (edge_late_o),
      .edge_deadline_o    (edge_deadline_o),
      .edge_close_valid_o (edge_close_valid_o),
      .edge_close_ontime_o(edge_close_ontime_o),
      .withhold_i         (withhold_i),
      .fwd_valid_i        (fwd_valid_i),
      .fwd_number_i       (fwd_number_i),
      .store_rd_i         (store_rd_i),
      .store_rd_data_o    (store_rd_data_o),
      .count_o            (count_o)
  );

  assign deadline_seen_o = u_link.deadline_wait_q ? u_link.deadline_qidx_q : '0;

endmodule
