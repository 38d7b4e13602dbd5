// Output formatter with trk_done seen only while trk_done_valid_o is asserted.
module tt_outfmt_observed
  import tt_pkg::*;
#(
    localparam tt_build_t   BUILD = TT_BUILD_DEFAULT,
    localparam int unsigned SLOTS = tt_cand_slots(BUILD)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  fmt_valid_i,
    input  tt_fmt_req_t                           fmt_i,
    output logic                                  fmt_ready_o,
    input  logic         [        1:0][SLOTS-1:0] live_i,
    input  logic         [        1:0][SLOTS-1:0] ceded_i,
    output logic                                  rec_rd_bank_o,
    output logic         [CSLOT_W-1:0]            rec_rd_slot_o,
    input  tt_record_t                            rec_rd_i,
    output logic                                  merger_tvalid_o,
    input  logic                                  merger_tready_i,
    output logic         [ WORD_W-1:0]            merger_tdata_o,
    output logic                                  merger_tlast_o,
    output logic                                  trk_wr_valid_o,
    output tt_trk_wr_t                            trk_wr_o,
    output logic                                  trk_done_valid_o,
    output tt_trk_done_t                          trk_done_seen_o,
    output logic                                  be_release_o,
    output logic                                  be_release_bank_o,
    output logic                                  merger_drop_o
);

  tt_trk_done_t trk_done;

  tt_outfmt #(
      .BUILD(BUILD)
  ) u_outfmt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fmt_valid_i      (fmt_valid_i),
      .fmt_i            (fmt_i),
      .fmt_ready_o      (fmt_ready_o),
      .live_i           (live_i),
      .ceded_i          (ceded_i),
      .rec_rd_bank_o    (rec_rd_bank_o),
      .rec_rd_slot_o    (rec_rd_slot_o),
      .rec_rd_i         (rec_rd_i),
      .merger_tvalid_o  (merger_tvalid_o),
      .merger_tready_i  (merger_tready_i),
      .merger_tdata_o   (merger_tdata_o),
      .merger_tlast_o   (merger_tlast_o),
      .trk_wr_valid_o   (trk_wr_valid_o),
      .trk_wr_o         (trk_wr_o),
      .trk_done_valid_o (trk_done_valid_o),
      .trk_done_o       (trk_done),
      .be_release_o     (be_release_o),
      .be_release_bank_o(be_release_bank_o),
      .merger_drop_o    (merger_drop_o)
  );

  assign trk_done_seen_o = trk_done_valid_o ? trk_done : '0;

endmodule
