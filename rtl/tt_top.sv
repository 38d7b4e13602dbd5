// Top level of the track trigger processor for one sector stack.
module tt_top
  import tt_pkg::*;
#(
    parameter int unsigned LAYERS = 6,
    parameter int unsigned SEGS_PER_LINK = 64,
    parameter int unsigned EVENTS = 16,
    localparam int unsigned LINKS = 2 * LAYERS
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Front-end links
    input  logic [  LINKS-1:0]       link_valid_i,
    input  logic [  LINKS-1:0][31:0] link_data_i,
    input  logic [  LINKS-1:0]       link_parity_i,
    // Segment exchange, lane i carries layer i: to and from the lower (lo) and upper (hi) neighbour
    output logic [ LAYERS-1:0]       xout_lo_valid_o,
    output logic [ LAYERS-1:0][31:0] xout_lo_data_o,
    output logic [ LAYERS-1:0]       xout_lo_half_o,
    output logic [ LAYERS-1:0]       xout_lo_parity_o,
    output logic [ LAYERS-1:0]       xout_hi_valid_o,
    output logic [ LAYERS-1:0][31:0] xout_hi_data_o,
    output logic [ LAYERS-1:0]       xout_hi_half_o,
    output logic [ LAYERS-1:0]       xout_hi_parity_o,
    input  logic [ LAYERS-1:0]       xin_lo_valid_i,
    input  logic [ LAYERS-1:0][31:0] xin_lo_data_i,
    input  logic [ LAYERS-1:0]       xin_lo_half_i,
    input  logic [ LAYERS-1:0]       xin_lo_parity_i,
    input  logic [ LAYERS-1:0]       xin_hi_valid_i,
    input  logic [ LAYERS-1:0][31:0] xin_hi_data_i,
    input  logic [ LAYERS-1:0]       xin_hi_half_i,
    input  logic [ LAYERS-1:0]       xin_hi_parity_i,
    // Trigger sequence
    input  logic                     pretrigger_i,
    input  logic [EVNUM_W-1:0]       pretrigger_evnum_i,
    input  logic                     l1a_i,
    input  logic                     l1r_i,
    input  logic [EVNUM_W-1:0]       l1_evnum_i,
    input  logic                     l2a_i,
    input  logic                     l2r_i,
    input  logic [EVNUM_W-1:0]       l2_evnum_i,
    output logic                     busy_o,
    // Trigger contribution
    output logic                     contrib_valid_o,
    output logic [ WORD_W-1:0]       contrib_data_o,
    // Sector merger stream
    output logic                     merger_tvalid_o,
    input  logic                     merger_tready_i,
    output logic [ WORD_W-1:0]       merger_tdata_o,
    output logic                     merger_tlast_o,
    // DAQ readout stream
    output logic                     daq_tvalid_o,
    input  logic                     daq_tready_i,
    output logic [ WORD_W-1:0]       daq_tdata_o,
    output logic                     daq_tlast_o,
    // APB4 configuration
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [       15:0]       paddr_i,
    input  logic [       31:0]       pwdata_i,
    input  logic [        3:0]       pstrb_i,
    input  logic [        2:0]       pprot_i,
    output logic [       31:0]       prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o
);

  localparam tt_build_t BUILD = '{
      layers: LAYERS,
      channels: MAX_CHANNELS,
      segs_per_link: SEGS_PER_LINK,
      events: EVENTS,
      min_layers: 4
  };
  localparam int unsigned CHANNELS = MAX_CHANNELS;
  localparam int unsigned LANES = tt_lanes(BUILD);
  localparam int unsigned PORTS = tt_ports(BUILD);
  localparam int unsigned SLOTS = tt_cand_slots(BUILD);
  localparam int unsigned DEPTH = tt_stream_depth(BUILD);
  localparam int unsigned QUEUE_DEPTH = tt_queue_depth(BUILD);
  localparam int unsigned XOUT_INC_W = $clog2(LINKS + 1);

  // RESET
  logic rst_sync_n;

  tt_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // CONFIGURATION
  tt_evcfg_t [1:0] evcfg;
  logic active_bank;
  logic bank_copy;
  logic bank_acquire;
  logic bank_release;
  logic bank_release_bank;
  tt_ctrl_t ctrl;
  tt_tbl_req_t tbl_req;
  tt_tbl_rsp_t tbl_rsp;
  tt_event_count_t event_count;
  tt_event_count_t seq_count;
  tt_link_count_t [MAX_LINKS-1:0] link_count;
  logic [SLOT_W:0] slots_free;
  logic [QIDX_W:0] queue_free;
  tt_commit_at_t commit_at;
  tt_evnum_valid_t commit_late;
  tt_xchg_cfg_t [1:0] xcfg;
  tt_xin_count_t [1:0] xin_count;
  logic [1:0][XOUT_INC_W-1:0] xout_sent;
  logic [1:0][XOUT_INC_W-1:0] xout_truncated;
  logic [1:0][XOUT_INC_W-1:0] xout_late;

  tt_cfg #(
      .BUILD    (BUILD),
      .tbl_req_t(tt_tbl_req_t),
      .tbl_rsp_t(tt_tbl_rsp_t)
  ) u_cfg (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .evcfg_o            (evcfg),
      .active_bank_o      (active_bank),
      .bank_copy_o        (bank_copy),
      .bank_acquire_i     (bank_acquire),
      .bank_release_i     (bank_release),
      .bank_release_bank_i(bank_release_bank),
      .ctrl_o             (ctrl),
      .xcfg_o             (xcfg),
      .commit_at_o        (commit_at),
      .pretrigger_i       (pretrigger_i),
      .pretrigger_evnum_i (pretrigger_evnum_i),
      .commit_late_o      (commit_late),
      .tbl_req_o          (tbl_req),
      .tbl_rsp_i          (tbl_rsp),
      .busy_i             (busy_o),
      .slots_free_i       (slots_free),
      .queue_free_i       (queue_free),
      .event_count_i      (event_count),
      .link_count_i       (link_count),
      .xin_count_i        (xin_count),
      .xout_sent_i        (xout_sent),
      .xout_truncated_i   (xout_truncated),
      .xout_late_i        (xout_late)
  );

  // EVENT SEQUENCER
  tt_time_t now;
  logic slot_avail;
  logic [SLOT_W-1:0] slot_next;
  tt_meb_alloc_t alloc;
  logic ev_open;
  tt_seq_tag_t ev_seq_tag;
  tt_tag_t ev_tag;
  logic [1:0] xin_open;
  tt_seq_tag_t [1:0] xin_seq_tag;
  tt_tag_t [1:0] xin_tag;
  logic [1:0][EVNUM_W-1:0] xin_evnum;
  logic [LINKS-1:0] close_valid;
  tt_close_t [LINKS-1:0] close;
  logic [1:0] xin_close_valid;
  tt_xin_close_t [1:0] xin_close;
  logic [1:0][LAYERS-1:0] xin_imp_valid;
  tt_import_t [1:0][LAYERS-1:0] xin_imp;
  logic [LAYERS-1:0] import_idle;
  logic [1:0] xout_done;
  tt_xout_status_t [1:0] xout_status;
  logic fe_start;
  logic fe_be_bank;
  logic fe_cfg_bank;
  logic [CHANNELS-1:0] walk_done;
  logic [1:0] be_cfg_bank;
  logic be_release;
  logic be_release_bank;
  logic dec_req_valid;
  tt_dec_req_t dec_req;
  logic dec_req_ready;
  logic dec_done;
  logic [QIDX_W-1:0] dec_done_qidx;
  logic meb_free_valid;
  logic [SLOT_W-1:0] meb_free_slot;
  logic meb_readout_valid;
  tt_meb_cmd_t meb_readout;
  logic meb_readout_ready;
  logic [QUEUE_DEPTH-1:0] late_entries;

  tt_event_seq #(
      .BUILD(BUILD)
  ) u_event_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .pretrigger_i       (pretrigger_i),
      .pretrigger_evnum_i (pretrigger_evnum_i),
      .l1a_i              (l1a_i),
      .l1r_i              (l1r_i),
      .l1_evnum_i         (l1_evnum_i),
      .l2a_i              (l2a_i),
      .l2r_i              (l2r_i),
      .l2_evnum_i         (l2_evnum_i),
      .busy_o             (busy_o),
      .now_o              (now),
      .ctrl_i             (ctrl),
      .active_bank_i      (active_bank),
      .evcfg_i            (evcfg),
      .bank_acquire_o     (bank_acquire),
      .bank_release_o     (bank_release),
      .bank_release_bank_o(bank_release_bank),
      .commit_at_i        (commit_at),
      .commit_late_i      (commit_late),
      .slot_avail_i       (slot_avail),
      .slot_next_i        (slot_next),
      .slots_free_i       (slots_free),
      .alloc_o            (alloc),
      .queue_free_o       (queue_free),
      .ev_open_o          (ev_open),
      .ev_seq_tag_o       (ev_seq_tag),
      .xin_open_o         (xin_open),
      .xin_seq_tag_o      (xin_seq_tag),
      .xin_evnum_o        (xin_evnum),
      .close_valid_i      (close_valid),
      .close_i            (close),
      .xcfg_i             (xcfg),
      .xin_close_valid_i  (xin_close_valid),
      .xin_close_i        (xin_close),
      .xout_done_i        (xout_done),
      .xout_status_i      (xout_status),
      .import_idle_i      (import_idle),
      .fe_start_o         (fe_start),
      .fe_be_bank_o       (fe_be_bank),
      .fe_cfg_bank_o      (fe_cfg_bank),
      .walk_done_i        (walk_done),
      .be_cfg_bank_o      (be_cfg_bank),
      .be_release_i       (be_release),
      .be_release_bank_i  (be_release_bank),
      .dec_req_valid_o    (dec_req_valid),
      .dec_req_o          (dec_req),
      .dec_req_ready_i    (dec_req_ready),
      .dec_done_i         (dec_done),
      .dec_done_qidx_i    (dec_done_qidx),
      .late_entries_o     (late_entries),
      .meb_free_valid_o   (meb_free_valid),
      .meb_free_slot_o    (meb_free_slot),
      .meb_readout_valid_o(meb_readout_valid),
      .meb_readout_o      (meb_readout),
      .meb_readout_ready_i(meb_readout_ready),
      .event_count_o      (seq_count)
  );

  // EVENT TAG
  // The tag joins the sequencer's entry with the active bank and the slot offer of the buffer. The
  // receivers read no slot field.
  assign ev_tag = '{
          qidx: ev_seq_tag.qidx,
          processed: ev_seq_tag.processed,
          be_bank: ev_seq_tag.be_bank,
          cfg_bank: active_bank,
          slot_valid: slot_avail,
          slot: slot_next
      };

  for (genvar side = 0; side < 2; side++) begin : g_xin_tag
    assign xin_tag[side] = '{
            qidx: xin_seq_tag[side].qidx,
            processed: xin_seq_tag[side].processed,
            be_bank: xin_seq_tag[side].be_bank,
            cfg_bank: active_bank,
            slot_valid: 1'b0,
            slot: '0
        };
  end

  // LINK INPUTS
  logic [LINKS-1:0] raw_valid;
  tt_raw_wr_t [LINKS-1:0] raw;
  logic [LINKS-1:0] proj_valid;
  tt_proj_t [LINKS-1:0] proj;
  tt_store_rd_t [LINKS-1:0][PORTS-1:0] store_rd;
  tt_stored_seg_t [LINKS-1:0][PORTS-1:0] store_rd_data;
  tt_store_rd_t [PORTS-1:0][LAYERS-1:0] fit_seg_rd;
  tt_stored_seg_t [PORTS-1:0][LINKS-1:0] fit_seg_rd_data;

  logic [LINKS-1:0][1:0] withhold;
  logic [LINKS-1:0][1:0] fwd_valid;
  logic [LINKS-1:0][1:0][XIDX_W-1:0] fwd_number;
  logic [LINKS-1:0] edge_valid;
  logic [LINKS-1:0][31:0] edge_word;
  logic [LINKS-1:0][1:0] edge_band;
  logic [LINKS-1:0] edge_late;
  logic [LINKS-1:0] edge_deadline;
  logic [LINKS-1:0] edge_close_valid;
  logic [LINKS-1:0] edge_close_ontime;

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    tt_link_input #(
        .BUILD     (BUILD),
        .LINK      (link),
        .READ_PORTS(PORTS)
    ) u_link_input (
        .clk_i              (clk_i),
        .rst_ni             (rst_sync_n),
        .link_valid_i       (link_valid_i[link]),
        .link_data_i        (link_data_i[link]),
        .link_parity_i      (link_parity_i[link]),
        .ev_open_i          (ev_open),
        .ev_tag_i           (ev_tag),
        .evcfg_i            (evcfg),
        .xcfg_i             (xcfg),
        .now_i              (now),
        .close_valid_o      (close_valid[link]),
        .close_o            (close[link]),
        .raw_valid_o        (raw_valid[link]),
        .raw_o              (raw[link]),
        .proj_valid_o       (proj_valid[link]),
        .proj_o             (proj[link]),
        .edge_valid_o       (edge_valid[link]),
        .edge_word_o        (edge_word[link]),
        .edge_band_o        (edge_band[link]),
        .edge_late_o        (edge_late[link]),
        .edge_deadline_o    (edge_deadline[link]),
        .edge_close_valid_o (edge_close_valid[link]),
        .edge_close_ontime_o(edge_close_ontime[link]),
        .withhold_i         (withhold[link]),
        .fwd_valid_i        (fwd_valid[link]),
        .fwd_number_i       (fwd_number[link]),
        .store_rd_i         (store_rd[link]),
        .store_rd_data_o    (store_rd_data[link]),
        .count_o            (link_count[link])
    );

    // Fit pipeline p reads layer link/2 through port p
    for (genvar pipe = 0; pipe < PORTS; pipe++) begin : g_port
      assign store_rd[link][pipe] = fit_seg_rd[pipe][link/2];
      assign fit_seg_rd_data[pipe][link] = store_rd_data[link][pipe];
    end
  end

  for (genvar link = LINKS; link < MAX_LINKS; link++) begin : g_no_link
    assign link_count[link] = '0;
  end

  // SEGMENT EXCHANGE
  // Side 0 is the lower and side 1 the upper neighbour.
  logic [1:0][LINKS-1:0] side_band;
  logic [1:0][LINKS-1:0] side_withhold;
  logic [1:0][LINKS-1:0] side_fwd_valid;
  logic [1:0][LINKS-1:0][XIDX_W-1:0] side_fwd_number;
  logic [1:0][LAYERS-1:0] xout_valid;
  logic [1:0][LAYERS-1:0][31:0] xout_data;
  logic [1:0][LAYERS-1:0] xout_half;
  logic [1:0][LAYERS-1:0] xout_parity;
  logic [1:0][LAYERS-1:0] xin_valid;
  logic [1:0][LAYERS-1:0][31:0] xin_data;
  logic [1:0][LAYERS-1:0] xin_half;
  logic [1:0][LAYERS-1:0] xin_parity;

  for (genvar link = 0; link < LINKS; link++) begin : g_link_side
    for (genvar side = 0; side < 2; side++) begin : g_side
      assign side_band[side][link]  = edge_band[link][side];
      assign withhold[link][side]   = side_withhold[side][link];
      assign fwd_valid[link][side]  = side_fwd_valid[side][link];
      assign fwd_number[link][side] = side_fwd_number[side][link];
    end
  end

  assign xout_lo_valid_o  = xout_valid[0];
  assign xout_lo_data_o   = xout_data[0];
  assign xout_lo_half_o   = xout_half[0];
  assign xout_lo_parity_o = xout_parity[0];
  assign xout_hi_valid_o  = xout_valid[1];
  assign xout_hi_data_o   = xout_data[1];
  assign xout_hi_half_o   = xout_half[1];
  assign xout_hi_parity_o = xout_parity[1];

  assign xin_valid  = {xin_hi_valid_i, xin_lo_valid_i};
  assign xin_data   = {xin_hi_data_i, xin_lo_data_i};
  assign xin_half   = {xin_hi_half_i, xin_lo_half_i};
  assign xin_parity = {xin_hi_parity_i, xin_lo_parity_i};

  // Import store reads of the fit pipelines, regrouped per side
  tt_import_rd_t [1:0][PORTS-1:0][LAYERS-1:0] xin_imp_rd;
  tt_stored_import_t [1:0][PORTS-1:0][LAYERS-1:0] xin_imp_rd_data;
  tt_import_rd_t [PORTS-1:0][1:0][LAYERS-1:0] fit_imp_rd;
  tt_stored_import_t [PORTS-1:0][1:0][LAYERS-1:0] fit_imp_rd_data;

  for (genvar pipe = 0; pipe < PORTS; pipe++) begin : g_imp_rd
    for (genvar side = 0; side < 2; side++) begin : g_side
      assign xin_imp_rd[side][pipe]      = fit_imp_rd[pipe][side];
      assign fit_imp_rd_data[pipe][side] = xin_imp_rd_data[side][pipe];
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_xchg
    tt_xchg_out #(
        .BUILD(BUILD),
        .SIDE (1'(side))
    ) u_xchg_out (
        .clk_i            (clk_i),
        .rst_ni           (rst_sync_n),
        .ev_open_i        (ev_open),
        .ev_evnum_i       (alloc.evnum),
        .ev_processed_i   (ev_tag.processed),
        .ev_cfg_bank_i    (ev_tag.cfg_bank),
        .ev_enable_i      ({xcfg[1].enable[2+side], xcfg[0].enable[2+side]}),
        .ev_cfg_id_i      ({evcfg[1].cfg_id, evcfg[0].cfg_id}),
        .ev_link_enable_i ({evcfg[1].link_enable[LINKS-1:0], evcfg[0].link_enable[LINKS-1:0]}),
        .edge_valid_i     (edge_valid),
        .edge_word_i      (edge_word),
        .edge_band_i      (side_band[side]),
        .edge_late_i      (edge_late),
        .edge_deadline_i  (edge_deadline),
        .close_valid_i    (edge_close_valid),
        .close_ontime_i   (edge_close_ontime),
        .withhold_o       (side_withhold[side]),
        .fwd_valid_o      (side_fwd_valid[side]),
        .fwd_number_o     (side_fwd_number[side]),
        .xout_valid_o     (xout_valid[side]),
        .xout_data_o      (xout_data[side]),
        .xout_half_o      (xout_half[side]),
        .xout_parity_o    (xout_parity[side]),
        .xout_done_o      (xout_done[side]),
        .xout_status_o    (xout_status[side]),
        .count_sent_o     (xout_sent[side]),
        .count_truncated_o(xout_truncated[side]),
        .count_late_o     (xout_late[side])
    );

    // Imports go to the import queue of each layer's z-channel selector.
    tt_xchg_in #(
        .BUILD     (BUILD),
        .SIDE      (side),
        .READ_PORTS(PORTS)
    ) u_xchg_in (
        .clk_i            (clk_i),
        .rst_ni           (rst_sync_n),
        .xin_valid_i      (xin_valid[side]),
        .xin_data_i       (xin_data[side]),
        .xin_half_i       (xin_half[side]),
        .xin_parity_i     (xin_parity[side]),
        .ev_open_i        (xin_open[side]),
        .ev_tag_i         (xin_tag[side]),
        .ev_evnum_i       (xin_evnum[side]),
        .evcfg_i          (evcfg),
        .xcfg_i           (xcfg),
        .imp_valid_o      (xin_imp_valid[side]),
        .imp_o            (xin_imp[side]),
        .xin_close_valid_o(xin_close_valid[side]),
        .xin_close_o      (xin_close[side]),
        .imp_rd_i         (xin_imp_rd[side]),
        .imp_rd_data_o    (xin_imp_rd_data[side]),
        .count_o          (xin_count[side])
    );
  end

  // Z-CHANNEL SELECTORS
  tt_entry_t [LAYERS-1:0][CHANNELS-1:0][DEPTH-1:0] layer_stream;
  logic [LAYERS-1:0][CHANNELS-1:0][COUNT_W:0] layer_count;
  tt_entry_t [CHANNELS-1:0][LAYERS-1:0][DEPTH-1:0] channel_stream;
  logic [CHANNELS-1:0][LAYERS-1:0][COUNT_W:0] channel_count;
  // Imports of each layer, lower side first, regrouped from the receivers
  logic [LAYERS-1:0][1:0] imp_valid;
  tt_import_t [LAYERS-1:0][1:0] imp;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_imp
    for (genvar side = 0; side < 2; side++) begin : g_side
      assign imp_valid[layer][side] = xin_imp_valid[side][layer];
      assign imp[layer][side]       = xin_imp[side][layer];
    end
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    tt_zsel #(
        .BUILD(BUILD),
        .LAYER(layer)
    ) u_zsel (
        .clk_i        (clk_i),
        .rst_ni       (rst_sync_n),
        .ev_open_i    (ev_open),
        .ev_tag_i     (ev_tag),
        .close_i      (close[2*layer+1:2*layer]),
        .close_valid_i(close_valid[2*layer+1:2*layer]),
        .proj_valid_i (proj_valid[2*layer+1:2*layer]),
        .proj_i       (proj[2*layer+1:2*layer]),
        .imp_valid_i  (imp_valid[layer]),
        .imp_i        (imp[layer]),
        .evcfg_i      (evcfg),
        .fe_cfg_bank_i(fe_cfg_bank),
        .fe_start_i   (fe_start),
        .walk_done_i  (walk_done),
        .stream_o     (layer_stream[layer]),
        .count_o      (layer_count[layer]),
        .import_idle_o(import_idle[layer])
    );

    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      assign channel_stream[channel][layer] = layer_stream[layer][channel];
      assign channel_count[channel][layer]  = layer_count[layer][channel];
    end
  end

  // TRACK FINDERS
  // Lane l of channel c is remover port c * LANES + l.
  logic [PORTS-1:0] cand_valid;
  tt_cand_t [PORTS-1:0] cand;
  logic [PORTS-1:0][1:0] cand_ready;  // per port and bank
  logic [CHANNELS-1:0] cand_done;
  logic [CHANNELS-1:0] cand_done_bank;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_finder
    tt_finder #(
        .BUILD  (BUILD),
        .CHANNEL(channel)
    ) u_finder (
        .clk_i            (clk_i),
        .rst_ni           (rst_sync_n),
        .start_i          (fe_start),
        .be_bank_i        (fe_be_bank),
        .cfg_bank_i       (fe_cfg_bank),
        .evcfg_i          (evcfg),
        .stream_i         (channel_stream[channel]),
        .count_i          (channel_count[channel]),
        .walk_done_o      (walk_done[channel]),
        .cand_valid_o     (cand_valid[channel*LANES+:LANES]),
        .cand_o           (cand[channel*LANES+:LANES]),
        .cand_ready_i     (cand_ready[channel*LANES+:LANES]),
        .event_done_o     (cand_done[channel]),
        .event_done_bank_o(cand_done_bank[channel])
    );
  end

  // DUPLICATE REMOVER
  logic [PORTS-1:0] fit_valid;
  tt_fit_req_t [PORTS-1:0] fit_req;
  logic [1:0][SLOTS-1:0] live;
  logic [1:0][SLOTS-1:0][GEN_W-1:0] gen;
  logic [1:0] survivors_final;

  tt_dedup #(
      .BUILD(BUILD)
  ) u_dedup (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .ev_open_i        (ev_open),
      .ev_tag_i         (ev_tag),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_ready_o     (cand_ready),
      .event_done_i     (cand_done),
      .event_done_bank_i(cand_done_bank),
      .fit_valid_o      (fit_valid),
      .fit_req_o        (fit_req),
      .live_o           (live),
      .gen_o            (gen),
      .final_o          (survivors_final)
  );

  // FIT PIPELINES
  // Fit pipeline p takes the requests of remover port p.
  logic [PORTS-1:0] coef_rd_bank;
  logic [PORTS-1:0][MAX_LAYERS-1:0] coef_rd_mask;
  tt_coef_t [PORTS-1:0] coef;
  logic [PORTS-1:0] tilt_rd_bank;
  logic [PORTS-1:0][LAYERS-1:0][SOURCES-1:0] tilt_rd_source;
  logic [PORTS-1:0][LAYERS-1:0][SOURCES-1:0][PADROW_W-1:0] word_padrow;
  logic [PORTS-1:0][LAYERS-1:0][COEF_W-1:0] tilt;
  logic [PORTS-1:0] res_valid;
  tt_fit_res_t [PORTS-1:0] res;

  // Pad rows of the read words of each fit pipeline, by segment source
  for (genvar pipe = 0; pipe < PORTS; pipe++) begin : g_word_padrow
    for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
      assign word_padrow[pipe][layer][SOURCE_HALF0] = fit_seg_rd_data[pipe][2*layer].padrow;
      assign word_padrow[pipe][layer][SOURCE_HALF1] = fit_seg_rd_data[pipe][2*layer+1].padrow;
      assign word_padrow[pipe][layer][SOURCE_LOWER] = fit_imp_rd_data[pipe][0][layer].padrow;
      assign word_padrow[pipe][layer][SOURCE_UPPER] = fit_imp_rd_data[pipe][1][layer].padrow;
    end
  end

  tt_fit_tables #(
      .BUILD    (BUILD),
      .tbl_req_t(tt_tbl_req_t),
      .tbl_rsp_t(tt_tbl_rsp_t),
      .PIPES    (PORTS)
  ) u_fit_tables (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .tbl_req_i       (tbl_req),
      .tbl_rsp_o       (tbl_rsp),
      .active_bank_i   (active_bank),
      .bank_copy_i     (bank_copy),
      .coef_rd_bank_i  (coef_rd_bank),
      .coef_rd_mask_i  (coef_rd_mask),
      .coef_o          (coef),
      .tilt_rd_bank_i  (tilt_rd_bank),
      .tilt_rd_source_i(tilt_rd_source),
      .word_padrow_i   (word_padrow),
      .tilt_o          (tilt)
  );

  for (genvar pipe = 0; pipe < PORTS; pipe++) begin : g_fit
    tt_fit #(
        .BUILD(BUILD)
    ) u_fit (
        .clk_i           (clk_i),
        .rst_ni          (rst_sync_n),
        .fit_valid_i     (fit_valid[pipe]),
        .fit_req_i       (fit_req[pipe]),
        .be_cfg_bank_i   (be_cfg_bank),
        .seg_rd_o        (fit_seg_rd[pipe]),
        .seg_rd_data_i   (fit_seg_rd_data[pipe]),
        .imp_rd_o        (fit_imp_rd[pipe]),
        .imp_rd_data_i   (fit_imp_rd_data[pipe]),
        .coef_rd_bank_o  (coef_rd_bank[pipe]),
        .coef_rd_mask_o  (coef_rd_mask[pipe]),
        .coef_i          (coef[pipe]),
        .tilt_rd_bank_o  (tilt_rd_bank[pipe]),
        .tilt_rd_source_o(tilt_rd_source[pipe]),
        .tilt_i          (tilt[pipe]),
        .res_valid_o     (res_valid[pipe]),
        .res_o           (res[pipe])
    );
  end

  // TRIGGER DECISION
  tt_contrib_t contrib;
  logic fmt_valid;
  tt_fmt_req_t fmt;
  logic fmt_ready;
  logic rec_rd_bank;
  logic [CSLOT_W-1:0] rec_rd_slot;
  tt_record_t rec_rd;
  logic [1:0][SLOTS-1:0] slot_ceded;
  /* verilator lint_off UNUSEDSIGNAL */  // event counter 12 waits for the receivers
  logic [TRACKS_W-1:0] ceded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic late;
  logic trigger;
  logic xchg_error;

  tt_decision #(
      .BUILD(BUILD)
  ) u_decision (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .ev_open_i      (ev_open),
      .ev_tag_i       (ev_tag),
      .dec_req_valid_i(dec_req_valid),
      .dec_req_i      (dec_req),
      .dec_req_ready_o(dec_req_ready),
      .late_entries_i (late_entries),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .live_i         (live),
      .gen_i          (gen),
      .final_i        (survivors_final),
      .evcfg_i        (evcfg),
      .now_i          (now),
      .contrib_valid_o(contrib_valid_o),
      .contrib_o      (contrib),
      .dec_done_o     (dec_done),
      .dec_done_qidx_o(dec_done_qidx),
      .fmt_valid_o    (fmt_valid),
      .fmt_o          (fmt),
      .fmt_ready_i    (fmt_ready),
      .rec_rd_bank_i  (rec_rd_bank),
      .rec_rd_slot_i  (rec_rd_slot),
      .rec_rd_o       (rec_rd),
      .slot_ceded_o   (slot_ceded),
      .ceded_o        (ceded),
      .late_o         (late),
      .trigger_o      (trigger),
      .xchg_error_o   (xchg_error)
  );

  assign contrib_data_o = contrib;

  // OUTPUT FORMATTER
  logic trk_wr_valid;
  tt_trk_wr_t trk_wr;
  logic trk_done_valid;
  tt_trk_done_t trk_done;
  logic merger_drop;

  tt_outfmt #(
      .BUILD(BUILD)
  ) u_outfmt (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .fmt_valid_i      (fmt_valid),
      .fmt_i            (fmt),
      .fmt_ready_o      (fmt_ready),
      .live_i           (live),
      .ceded_i          (slot_ceded),
      .rec_rd_bank_o    (rec_rd_bank),
      .rec_rd_slot_o    (rec_rd_slot),
      .rec_rd_i         (rec_rd),
      .merger_tvalid_o  (merger_tvalid_o),
      .merger_tready_i  (merger_tready_i),
      .merger_tdata_o   (merger_tdata_o),
      .merger_tlast_o   (merger_tlast_o),
      .trk_wr_valid_o   (trk_wr_valid),
      .trk_wr_o         (trk_wr),
      .trk_done_valid_o (trk_done_valid),
      .trk_done_o       (trk_done),
      .be_release_o     (be_release),
      .be_release_bank_o(be_release_bank),
      .merger_drop_o    (merger_drop)
  );

  // MULTIEVENT BUFFER
  logic readout;

  tt_meb #(
      .BUILD(BUILD)
  ) u_meb (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .slot_avail_o       (slot_avail),
      .slot_next_o        (slot_next),
      .slots_free_o       (slots_free),
      .alloc_valid_i      (ev_open),
      .alloc_i            (alloc),
      .raw_valid_i        (raw_valid),
      .raw_i              (raw),
      .close_valid_i      (close_valid),
      .close_i            (close),
      .trk_wr_valid_i     (trk_wr_valid),
      .trk_wr_i           (trk_wr),
      .trk_done_valid_i   (trk_done_valid),
      .trk_done_i         (trk_done),
      .free_valid_i       (meb_free_valid),
      .free_slot_i        (meb_free_slot),
      .readout_cmd_valid_i(meb_readout_valid),
      .readout_cmd_i      (meb_readout),
      .readout_cmd_ready_o(meb_readout_ready),
      .daq_tvalid_o       (daq_tvalid_o),
      .daq_tready_i       (daq_tready_i),
      .daq_tdata_o        (daq_tdata_o),
      .daq_tlast_o        (daq_tlast_o),
      .readout_o          (readout)
  );

  // COUNTERS
  always_comb begin
    event_count             = seq_count;
    event_count.late        = late;
    event_count.trigger     = trigger;
    event_count.merger_drop = merger_drop;
    event_count.readout     = readout;
    event_count.xchg_error  = xchg_error;
    event_count.ceded       = ceded;
  end

  // ASSERTIONS
  // The first candidate of an event comes no sooner than the eighth cycle after its ev_open, behind
  // the close, the front-end start and the lane queue. The remover takes no candidate of a bank in
  // its clear cycle or in the clear mark cycle after it, and this gap covers both.
`ifndef SYNTHESIS
  localparam int unsigned FIRST_CAND_GAP = 8;

  logic [1:0] bank_open;
  logic [1:0] bank_cand;

  always_comb begin
    bank_cand = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      bank_open[bank] = ev_open && ev_tag.processed && ev_tag.be_bank == 1'(bank);
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (cand_valid[port]) bank_cand[cand[port].be_bank] = 1'b1;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_first_cand
    assert property (@(posedge clk_i) disable iff (!rst_sync_n)
        bank_open[bank] |-> !bank_cand[bank] [* FIRST_CAND_GAP])
    else $error("candidate of bank %0d within %0d cycles of its ev_open", bank, FIRST_CAND_GAP);
  end

  // Walk mask copies of the selectors and the sequencer
  for (genvar layer = 1; layer < LAYERS; layer++) begin : g_walk_copy
    assert property (@(posedge clk_i) disable iff (!rst_sync_n)
        g_layer[layer].u_zsel.walk_pending_q == g_layer[0].u_zsel.walk_pending_q)
    else $error("walk mask of selector %0d differs from that of selector 0", layer);
  end

  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      u_event_seq.walk_pending_q == g_layer[0].u_zsel.walk_pending_q)
  else $error("walk mask of the sequencer differs from that of selector 0");
`endif

endmodule
