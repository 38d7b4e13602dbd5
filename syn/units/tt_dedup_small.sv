// Duplicate remover at the small build, laid out alone in place of the default size.
module tt_dedup_small
  import tt_pkg::*;
#(
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: MAX_CHANNELS,
        segs_per_link: 16,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned PORTS = tt_ports(BUILD),
    localparam int unsigned SLOTS = tt_cand_slots(BUILD)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 ev_open_i,
    input  tt_tag_t                                              ev_tag_i,
    input  logic        [       PORTS-1:0]                       cand_valid_i,
    input  tt_cand_t    [       PORTS-1:0]                       cand_i,
    output logic        [       PORTS-1:0][      1:0]            cand_ready_o,
    input  logic        [MAX_CHANNELS-1:0]                       event_done_i,
    input  logic        [MAX_CHANNELS-1:0]                       event_done_bank_i,
    output logic        [       PORTS-1:0]                       fit_valid_o,
    output tt_fit_req_t [       PORTS-1:0]                       fit_req_o,
    output logic        [             1:0][SLOTS-1:0]            live_o,
    output logic        [             1:0][SLOTS-1:0][GEN_W-1:0] gen_o,
    output logic        [             1:0]                       final_o
);

  tt_dedup #(
      .BUILD(BUILD)
  ) u_dedup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ev_open_i        (ev_open_i),
      .ev_tag_i         (ev_tag_i),
      .cand_valid_i     (cand_valid_i),
      .cand_i           (cand_i),
      .cand_ready_o     (cand_ready_o),
      .event_done_i     (event_done_i),
      .event_done_bank_i(event_done_bank_i),
      .fit_valid_o      (fit_valid_o),
      .fit_req_o        (fit_req_o),
      .live_o           (live_o),
      .gen_o            (gen_o),
      .final_o          (final_o)
  );

endmodule
