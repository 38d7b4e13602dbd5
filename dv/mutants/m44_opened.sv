// Reduced duplicate remover that takes candidates of a bank only once the bank has opened.
module tt_dedup_opened
  import tt_pkg::*;
#(
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: 3,
        segs_per_link: 2,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned EDGE_SEGS = 1,
    localparam int unsigned PORTS = tt_ports(BUILD),
    localparam int unsigned SLOTS = tt_slot_pool(BUILD, EDGE_SEGS),
    localparam int unsigned SEQ_W = $clog2(2 * BUILD.segs_per_link)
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
    output logic        [             1:0]                       final_o,
    output logic        [             1:0][PORTS-1:0][SEQ_W-1:0] seq_seen_o
);

  logic [      1:0] opened_q;
  logic [PORTS-1:0] offered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= '0;
    end else if (ev_open_i && ev_tag_i.processed) begin
      opened_q[ev_tag_i.be_bank] <= 1'b1;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_offered
    assign offered[port] = cand_valid_i[port] && opened_q[cand_i[port].be_bank];
  end

  tt_dedup #(
      .BUILD    (BUILD),
      .EDGE_SEGS(EDGE_SEGS)
  ) u_dedup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ev_open_i        (ev_open_i),
      .ev_tag_i         (ev_tag_i),
      .cand_valid_i     (offered),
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

  // The counters of a bank are compared once the bank has opened
  for (genvar bank = 0; bank < 2; bank++) begin : g_seq_seen
    assign seq_seen_o[bank] = opened_q[bank] ? u_dedup.seq_q[bank] : '0;
  end

endmodule
