// Trigger decision at the small build, laid out alone in place of the default size.
module tt_decision_small
  import tt_pkg::*;
#(
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: MAX_CHANNELS,
        segs_per_link: 16,
        events: 4,
        min_layers: 4
    },
    localparam int unsigned SLOTS = tt_cand_slots(BUILD),
    localparam int unsigned PORTS = tt_ports(BUILD),
    localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD)
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           ev_open_i,
    input  tt_tag_t                                                        ev_tag_i,
    input  logic                                                           dec_req_valid_i,
    input  tt_dec_req_t                                                    dec_req_i,
    output logic                                                           dec_req_ready_o,
    input  logic          [QUEUE_DEPTH-1:0]                                late_entries_i,
    input  logic          [      PORTS-1:0]                                res_valid_i,
    input  tt_fit_res_t   [      PORTS-1:0]                                res_i,
    input  logic          [            1:0][         SLOTS-1:0]            live_i,
    input  logic          [            1:0][         SLOTS-1:0][GEN_W-1:0] gen_i,
    input  logic          [            1:0]                                final_i,
    input  tt_condition_t [            1:0][NUM_CONDITIONS-1:0]            cond_i,
    input  tt_time_t      [            1:0]                                budget_i,
    input  tt_time_t                                                       now_i,
    output logic                                                           contrib_valid_o,
    output tt_contrib_t                                                    contrib_o,
    output logic                                                           dec_done_o,
    output logic          [     QIDX_W-1:0]                                dec_done_qidx_o,
    output logic                                                           fmt_valid_o,
    output tt_fmt_req_t                                                    fmt_o,
    input  logic                                                           fmt_ready_i,
    input  logic                                                           rec_rd_bank_i,
    input  logic          [    CSLOT_W-1:0]                                rec_rd_slot_i,
    output tt_record_t                                                     rec_rd_o,
    output logic                                                           late_o,
    output logic                                                           trigger_o,
    output logic                                                           xchg_error_o
);

  // The decision reads only the conditions and the latency budget of a configuration bank, so the
  // wrapper takes just those and leaves the other fields at zero to keep the pin count down.
  tt_evcfg_t [1:0] evcfg;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      evcfg[b]        = '0;
      evcfg[b].cond   = cond_i[b];
      evcfg[b].budget = budget_i[b];
    end
  end

  tt_decision #(
      .BUILD(BUILD)
  ) u_decision (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ev_open_i      (ev_open_i),
      .ev_tag_i       (ev_tag_i),
      .dec_req_valid_i(dec_req_valid_i),
      .dec_req_i      (dec_req_i),
      .dec_req_ready_o(dec_req_ready_o),
      .late_entries_i (late_entries_i),
      .res_valid_i    (res_valid_i),
      .res_i          (res_i),
      .live_i         (live_i),
      .gen_i          (gen_i),
      .final_i        (final_i),
      .evcfg_i        (evcfg),
      .now_i          (now_i),
      .contrib_valid_o(contrib_valid_o),
      .contrib_o      (contrib_o),
      .dec_done_o     (dec_done_o),
      .dec_done_qidx_o(dec_done_qidx_o),
      .fmt_valid_o    (fmt_valid_o),
      .fmt_o          (fmt_o),
      .fmt_ready_i    (fmt_ready_i),
      .rec_rd_bank_i  (rec_rd_bank_i),
      .rec_rd_slot_i  (rec_rd_slot_i),
      .rec_rd_o       (rec_rd_o),
      .late_o         (late_o),
      .trigger_o      (trigger_o),
      .xchg_error_o   (xchg_error_o)
  );

endmodule
