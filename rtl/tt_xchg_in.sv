// Exchange receiver of one side: lane checks, event matching, transform and import store.
module tt_xchg_in
  import tt_pkg::*;
#(
    parameter tt_build_t   BUILD      = TT_BUILD_DEFAULT,
    parameter int unsigned SIDE       = 0,                 // 0 lower, 1 upper neighbour
    parameter int unsigned READ_PORTS = tt_ports(BUILD)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Exchange lanes from the neighbour, lane i carries layer i
    input  logic              [BUILD.layers-1:0]                   xin_valid_i,
    input  logic              [BUILD.layers-1:0][            31:0] xin_data_i,
    input  logic              [BUILD.layers-1:0]                   xin_half_i,
    input  logic              [BUILD.layers-1:0]                   xin_parity_i,
    // Opened events, one cycle after the pretrigger as for the link inputs
    input  logic                                                   ev_open_i,
    input  tt_tag_t                                                ev_tag_i,
    input  logic              [     EVNUM_W-1:0]                   ev_evnum_i,
    // Banked settings
    input  tt_evcfg_t         [             1:0]                   evcfg_i,
    input  tt_xchg_cfg_t      [             1:0]                   xcfg_i,
    // Projected imports to the z-channel selector of each layer
    output logic              [BUILD.layers-1:0]                   imp_valid_o,
    output tt_import_t        [BUILD.layers-1:0]                   imp_o,
    // Close of the awaited event, after its last import
    output logic                                                   xin_close_valid_o,
    output tt_xin_close_t                                          xin_close_o,
    // Import store read ports, one per fit pipeline and layer, data one cycle after the address
    input  tt_import_rd_t     [  READ_PORTS-1:0][BUILD.layers-1:0] imp_rd_i,
    output tt_stored_import_t [  READ_PORTS-1:0][BUILD.layers-1:0] imp_rd_data_o,
    // Counter increments
    output tt_xin_count_t                                          count_o
);

endmodule
