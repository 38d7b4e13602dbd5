// Z-channel selector of layer 0 at the small build, laid out alone in place of the default size.
module tt_zsel_small
  import tt_pkg::*;
#(
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: MAX_CHANNELS,
        segs_per_link: 16,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned DEPTH = tt_stream_depth(BUILD)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     ev_open_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tt_tag_t                                  ev_tag_i,
    input  tt_close_t  [             1:0]            close_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [             1:0]            close_valid_i,
    input  logic       [             1:0]            proj_valid_i,
    input  tt_proj_t   [             1:0]            proj_i,
    input  logic       [             1:0]            imp_valid_i,
    input  tt_import_t [             1:0]            imp_i,
    input  tt_evcfg_t  [             1:0]            evcfg_i,
    input  logic                                     fe_cfg_bank_i,
    input  logic                                     fe_start_i,
    input  logic       [MAX_CHANNELS-1:0]            walk_done_i,
    output tt_entry_t  [MAX_CHANNELS-1:0][DEPTH-1:0] stream_o,
    output logic       [MAX_CHANNELS-1:0][COUNT_W:0] count_o,
    output logic                                     import_idle_o
);

  tt_zsel #(
      .BUILD(BUILD),
      .LAYER(0)
  ) u_zsel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ev_open_i    (ev_open_i),
      .ev_tag_i     (ev_tag_i),
      .close_i      (close_i),
      .close_valid_i(close_valid_i),
      .proj_valid_i (proj_valid_i),
      .proj_i       (proj_i),
      .imp_valid_i  (imp_valid_i),
      .imp_i        (imp_i),
      .evcfg_i      (evcfg_i),
      .fe_cfg_bank_i(fe_cfg_bank_i),
      .fe_start_i   (fe_start_i),
      .walk_done_i  (walk_done_i),
      .stream_o     (stream_o),
      .count_o      (count_o),
      .import_idle_o(import_idle_o)
  );

endmodule
