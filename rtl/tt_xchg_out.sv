// Exchange collector of one side, which sends the edge words of every layer to the neighbour.
module tt_xchg_out
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD    = TT_BUILD_DEFAULT,
    parameter  logic        SIDE     = 1'b0,              // 0 lower, 1 upper neighbour
    localparam int unsigned LAYERS   = BUILD.layers,
    localparam int unsigned LINKS    = 2 * BUILD.layers,
    localparam int unsigned NUMBER_W = 4,                 // forwarding number
    localparam int unsigned INCR_W   = $clog2(LINKS + 1)  // counter increment per cycle
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Opened events from the sequencer, in event order, the cycle after the pretrigger
    input  logic                             ev_open_i,
    input  logic [EVNUM_W-1:0]               ev_evnum_i,
    input  logic                             ev_processed_i,
    input  logic                             ev_enable_i,        // this side's output enabled
    input  logic [TIMER_W-1:0]               ev_deadline_i,      // XCHG_DEADLINE
    input  logic [  LINKS-1:0]               ev_link_enable_i,
    // Edge words from the link inputs, three cycles after the port
    input  logic [  LINKS-1:0]               edge_valid_i,
    input  logic [  LINKS-1:0][        31:0] edge_word_i,
    input  logic [  LINKS-1:0]               edge_band_i,        // in this side's band
    input  logic [  LINKS-1:0]               edge_late_i,        // after the deadline
    // Link closes in event order, three cycles after the closing cycle
    input  logic [  LINKS-1:0]               close_valid_i,
    input  logic [  LINKS-1:0]               close_ontime_i,
    // Withhold or forwarding number back to the link inputs, one cycle after the edge word
    output logic [  LINKS-1:0]               withhold_o,
    output logic [  LINKS-1:0]               fwd_valid_o,
    output logic [  LINKS-1:0][NUMBER_W-1:0] fwd_number_o,
    // Lanes to the neighbour, one per layer
    output logic [ LAYERS-1:0]               xout_valid_o,
    output logic [ LAYERS-1:0][        31:0] xout_data_o,
    output logic [ LAYERS-1:0]               xout_half_o,
    output logic [ LAYERS-1:0]               xout_parity_o,
    // Output status to the sequencer, one pulse per opened event in event order
    output logic                             xout_done_o,
    output logic [        1:0]               xout_status_o,      // [0] past EDGE_SEGS, [1] late
    // Counter increments of this side (data beats sent, left out past EDGE_SEGS, after deadline)
    output logic [ INCR_W-1:0]               count_sent_o,
    output logic [ INCR_W-1:0]               count_truncated_o,
    output logic [ INCR_W-1:0]               count_late_o
);

endmodule
