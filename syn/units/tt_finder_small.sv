// Track finder of channel 0 at the small build, laid out alone in place of the default size.
module tt_finder_small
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
    localparam int unsigned DEPTH = tt_stream_depth(BUILD),
    localparam int unsigned LANES = tt_lanes(BUILD)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             start_i,
    input  logic                                             be_bank_i,
    input  logic                                             cfg_bank_i,
    input  logic      [       1:0][LAYERS-1:0][WINDOW_W-1:0] dy_i,
    input  logic      [       1:0][LAYERS-1:0][WINDOW_W-1:0] da_i,
    input  tt_entry_t [LAYERS-1:0][ DEPTH-1:0]               stream_i,
    input  logic      [LAYERS-1:0][ COUNT_W:0]               count_i,
    output logic                                             walk_done_o,
    output logic      [ LANES-1:0]                           cand_valid_o,
    output tt_cand_t  [ LANES-1:0]                           cand_o,
    input  logic      [ LANES-1:0][       1:0]               cand_ready_i,
    output logic                                             event_done_o,
    output logic                                             event_done_bank_o
);

  // The finder reads only the search windows of the configuration, so the other 4,624 bits of
  // both banks are tied to zero here and the die is not sized for their pins.
  tt_evcfg_t [1:0] evcfg;

  always_comb begin
    evcfg = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      evcfg[bank].dy[LAYERS-1:0] = dy_i[bank];
      evcfg[bank].da[LAYERS-1:0] = da_i[bank];
    end
  end

  tt_finder #(
      .BUILD  (BUILD),
      .CHANNEL(0)
  ) u_finder (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .be_bank_i        (be_bank_i),
      .cfg_bank_i       (cfg_bank_i),
      .evcfg_i          (evcfg),
      .stream_i         (stream_i),
      .count_i          (count_i),
      .walk_done_o      (walk_done_o),
      .cand_valid_o     (cand_valid_o),
      .cand_o           (cand_o),
      .cand_ready_i     (cand_ready_i),
      .event_done_o     (event_done_o),
      .event_done_bank_o(event_done_bank_o)
  );

endmodule
