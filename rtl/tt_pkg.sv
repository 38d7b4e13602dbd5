// Shared build parameters, data types and arithmetic helpers of the track trigger processor.
package tt_pkg;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned layers;         // detector layers, 4 to 8
    int unsigned channels;       // z-channels, fixed at 3
    int unsigned segs_per_link;  // segment capacity per link and event, 16 to 128
    int unsigned events;         // buffered events, 4 to 32
    int unsigned min_layers;     // layers a track needs
  } tt_build_t;

  localparam tt_build_t TT_BUILD_DEFAULT = '{
      layers: 6,
      channels: 3,
      segs_per_link: 64,
      events: 16,
      min_layers: 4
  };

  // Type widths cover the largest swept build so that one set of types serves every build
  localparam int unsigned MAX_LAYERS = 8;
  localparam int unsigned MAX_LINKS = 2 * MAX_LAYERS;
  localparam int unsigned MAX_CHANNELS = 3;
  localparam int unsigned NUM_CONDITIONS = 8;
  localparam int unsigned NUM_PADROWS = 16;

  localparam int unsigned LINK_W = 4;
  localparam int unsigned CHANNEL_W = 2;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned INDEX_W = 7;  // segment index within link and event
  localparam int unsigned COUNT_W = 8;  // segment count within link and event, 0 to 128
  localparam int unsigned SLOT_W = 5;  // buffer slot
  localparam int unsigned QIDX_W = 6;  // event queue entry
  localparam int unsigned CSLOT_W = 10;  // candidate slot
  localparam int unsigned GEN_W = 4;  // candidate slot generation
  localparam int unsigned SUB_W = 3;  // subchannel
  localparam int unsigned PADROW_W = 4;
  localparam int unsigned Y_W = 13;
  localparam int unsigned DEFL_W = 7;
  localparam int unsigned PID_W = 8;
  localparam int unsigned YPROJ_W = 14;
  localparam int unsigned ALPHA_W = 12;
  localparam int unsigned PROJ_Y_W = 14;  // projection input, wide enough for imports
  localparam int unsigned PROJ_DEFL_W = 8;
  localparam int unsigned WINDOW_W = 12;
  localparam int unsigned CONST_W = 12;  // projection constants
  localparam int unsigned PIDSUM_W = 11;
  localparam int unsigned QPT_W = 16;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned EVNUM_W = 24;
  localparam int unsigned CFGID_W = 8;
  localparam int unsigned TIME_W = 16;
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned TRACKS_W = 10;  // track count within an event
  localparam int unsigned WORD_W = 64;  // stream beat

  // Derived sizes
  function automatic int unsigned tt_links(tt_build_t build);
    return 2 * build.layers;
  endfunction

  function automatic int unsigned tt_lanes(tt_build_t build);
    return build.layers - build.min_layers + 1;
  endfunction


  // Remover intake ports, one per lane and channel
  function automatic int unsigned tt_ports(tt_build_t build);
    return build.channels * tt_lanes(build);
  endfunction

  // Edge words forwarded per layer, side and event, the most that keeps the 192-cycle budget
  function automatic int unsigned tt_edge_segs(tt_build_t build);
    case (build.layers)
      1, 2, 3, 4: return 12;  // below four layers only in reduced proofs
      5:          return 9;
      6:          return 7;
      7:          return 5;
      default:    return 4;
    endcase
  endfunction

  // Entries of one layer and channel: the words of both links and the imports of both sides
  function automatic int unsigned tt_stream_depth(tt_build_t build);
    return 2 * build.segs_per_link + 2 * tt_edge_segs(build);
  endfunction

  // Live candidates hold disjoint claims on at least four layers, among the words of every link
  // and the imports of both sides of every layer. The remover's proofs pass a smaller edge.
  function automatic int unsigned tt_live_bound(tt_build_t build, int unsigned edge_segs);
    return (tt_links(build) * build.segs_per_link + 2 * build.layers * edge_segs) / 4;
  endfunction

  // Each port holds seven slots outside the counted pool: three in the release pipeline, two in
  // S1 and S2, and two in its reservation queue and request.
  function automatic int unsigned tt_slot_pool(tt_build_t build, int unsigned edge_segs);
    return tt_live_bound(build, edge_segs) + 7 * tt_ports(build);
  endfunction

  function automatic int unsigned tt_cand_slots(tt_build_t build);
    return tt_slot_pool(build, tt_edge_segs(build));
  endfunction

  // Survivors are live candidates, so the live bound with the imports of both sides holds them.
  function automatic int unsigned tt_max_tracks(tt_build_t build);
    return tt_live_bound(build, tt_edge_segs(build));
  endfunction

  // Merger queue: the largest packet (records, header, contribution and summary) and the summary
  // beat of the packet before, which still waits in the queue head when the next packet is checked
  function automatic int unsigned tt_merger_depth(tt_build_t build);
    return tt_max_tracks(build) + 3 + 1;
  endfunction

  function automatic int unsigned tt_queue_depth(tt_build_t build);
    return 2 * build.events;
  endfunction

  // Reference layer of a lane: layers by distance from the middle, the lower one first on a tie
  function automatic int unsigned tt_ref_layer(tt_build_t build, int unsigned lane);
    int unsigned order [MAX_LAYERS];
    int unsigned count;
    count = 0;
    for (int unsigned distance = 0; distance < 2 * MAX_LAYERS; distance++) begin
      for (int unsigned layer = 0; layer < build.layers; layer++) begin
        int signed offset;
        offset = 2 * int'(layer) - (int'(build.layers) - 1);
        if (offset < 0) offset = -offset;
        if (offset == int'(distance) && count < MAX_LAYERS) begin
          order[count] = layer;
          count++;
        end
      end
    end
    return order[lane];
  endfunction

  // SEGMENT WORD
  typedef struct packed {
    logic [PID_W-1:0]         pid;
    logic [PADROW_W-1:0]      padrow;
    logic signed [DEFL_W-1:0] defl;
    logic signed [Y_W-1:0]    y;
  } tt_seg_t;

  localparam logic signed [Y_W-1:0] MARKER_Y = 13'h1000;  // y of the end-of-event marker

  // Segment as kept in the segment store for the fit
  typedef struct packed {
    logic signed [Y_W-1:0] y;
    logic [PADROW_W-1:0]   padrow;
    logic [PID_W-1:0]      pid;
  } tt_stored_seg_t;

  typedef struct packed {
    logic               be_bank;
    logic [INDEX_W-1:0] index;
  } tt_store_rd_t;

  // EVENT TAG
  typedef struct packed {
    logic [QIDX_W-1:0] qidx;
    logic              processed;
    logic              be_bank;     // back-end bank, valid when processed
    logic              cfg_bank;    // configuration bank sampled at the pretrigger
    logic              slot_valid;  // event holds a buffer slot
    logic [SLOT_W-1:0] slot;
  } tt_tag_t;

  // The sequencer's fields of the tag, which the top completes with the active bank and the slot
  // offer of the buffer
  typedef struct packed {
    logic [QIDX_W-1:0] qidx;
    logic              processed;
    logic              be_bank;
  } tt_seq_tag_t;

  typedef logic [TIME_W-1:0] tt_time_t;

  // Link close report, sent once per event and link
  typedef struct packed {
    logic timeout;   // closed by the inactivity timer or the event limit
    logic framing;   // marker count differs from the words received
    logic parity;    // at least one parity error
    logic capacity;  // words dropped over the capacity
  } tt_link_err_t;

  typedef struct packed {
    logic [QIDX_W-1:0]  qidx;
    logic               slot_valid;
    logic [SLOT_W-1:0]  slot;
    logic [COUNT_W-1:0] count;       // words stored for readout
    tt_link_err_t       err;
    tt_time_t           last_time;   // cycle of the last word or marker, or of the expiry
  } tt_close_t;

  // Raw word into the multievent buffer
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [INDEX_W-1:0] index;
    logic [31:0]        word;
  } tt_raw_wr_t;

  // SEGMENT SOURCE
  typedef enum logic [1:0] {
    SOURCE_HALF0 = 2'd0,
    SOURCE_HALF1 = 2'd1,
    SOURCE_LOWER = 2'd2,  // import from the lower neighbour
    SOURCE_UPPER = 2'd3   // import from the upper neighbour
  } tt_source_e;

  localparam int unsigned SOURCES = 4;  // read words of a layer in a fit, one per source

  localparam int unsigned XIDX_W = 4;  // import index and forwarding number, below the largest EDGE_SEGS (12)

  typedef enum logic [1:0] {
    FWD_NONE  = 2'd0,
    FWD_LOWER = 2'd1,  // forwarded to the lower neighbour
    FWD_UPPER = 2'd2   // forwarded to the upper neighbour
  } tt_fwd_side_e;

  // Forwarding of a local word, for the rank position
  typedef struct packed {
    tt_fwd_side_e      side;
    logic [XIDX_W-1:0] number;
  } tt_fwd_t;

  // PROJECTED SEGMENT AND STREAM ENTRY
  typedef struct packed {
    logic signed [YPROJ_W-1:0] yproj;
    logic signed [ALPHA_W-1:0] alpha;
    tt_source_e                source;
    logic [INDEX_W-1:0]        index;
    logic [PADROW_W-1:0]       padrow;
    tt_fwd_t                   fwd;
  } tt_proj_t;

  typedef struct packed {
    logic [SUB_W-1:0]          sub;
    logic signed [YPROJ_W-1:0] yproj;
    logic signed [ALPHA_W-1:0] alpha;
    tt_source_e                source;
    logic [INDEX_W-1:0]        index;
    tt_fwd_t                   fwd;
  } tt_entry_t;

  // Sort key: subchannel, y_proj as offset binary, source, index
  typedef logic [SUB_W+YPROJ_W+2+INDEX_W-1:0] tt_key_t;

  function automatic tt_key_t tt_entry_key(tt_entry_t entry);
    return {entry.sub, ~entry.yproj[YPROJ_W-1], entry.yproj[YPROJ_W-2:0], entry.source, entry.index};
  endfunction

  // CANDIDATE
  typedef struct packed {
    tt_source_e         source;
    logic [INDEX_W-1:0] index;
  } tt_segid_t;

  typedef struct packed {
    logic                       be_bank;
    logic [CHANNEL_W-1:0]       channel;
    logic [LANE_W-1:0]          lane;
    logic [MAX_LAYERS-1:0]      mask;
    tt_segid_t [MAX_LAYERS-1:0] segid;
    logic [SUB_W-1:0]           ref_sub;
    logic signed [YPROJ_W-1:0]  ref_yproj;
    tt_fwd_t                    ref_fwd;
  } tt_cand_t;

  // Larger value ranks higher: more layers, lower channel, lower lane, lower reference key
  typedef logic [4+CHANNEL_W+LANE_W+$bits(tt_key_t)-1:0] tt_rank_t;

  function automatic tt_rank_t tt_cand_rank(tt_cand_t cand, int unsigned ref_layer);
    tt_key_t ref_key;
    logic [3:0] hits;
    hits = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) hits += 4'(cand.mask[layer]);
    ref_key = {
      cand.ref_sub,
      ~cand.ref_yproj[YPROJ_W-1],
      cand.ref_yproj[YPROJ_W-2:0],
      cand.segid[ref_layer].source,
      cand.segid[ref_layer].index
    };
    return {hits, ~cand.channel, ~cand.lane, ~ref_key};
  endfunction

  // Candidate issued to a fit pipeline
  typedef struct packed {
    logic [CSLOT_W-1:0] cslot;
    logic [GEN_W-1:0]   gen;
    tt_cand_t           cand;
  } tt_fit_req_t;

  // TRACK RECORD (one stream beat)
  typedef struct packed {
    logic [1:0]                kind;       // 2'b01 for a track record
    logic signed [QPT_W-1:0]   qpt;
    logic [PIDSUM_W-1:0]       pid_sum;
    logic [MAX_LAYERS-1:0]     mask;
    logic [CHANNEL_W-1:0]      channel;
    logic [LANE_W-1:0]         lane;
    logic                      ref_half;
    logic [INDEX_W-1:0]        ref_index;
    logic signed [YPROJ_W-1:0] ref_yproj;
  } tt_record_t;

  localparam logic [1:0] KIND_TRACK = 2'b01;
  localparam logic [1:0] KIND_HEADER = 2'b10;
  localparam logic [1:0] KIND_TRAILER = 2'b11;

  // Fit result, kept per candidate slot
  typedef struct packed {
    logic [CSLOT_W-1:0] cslot;
    logic [GEN_W-1:0]   gen;
    logic               be_bank;
    logic [3:0]         hits;
    logic               ceded;  // left to the neighbour by the ownership rule
    tt_record_t         record;
  } tt_fit_res_t;

  // CONTRIBUTION WORD
  typedef struct packed {
    logic [7:0]                tracks;         // survivors, saturating at 255
    logic                      reserved;
    logic                      xchg_error;
    logic                      not_processed;
    logic                      overflow;
    logic                      timeout;
    logic                      link_error;
    logic                      late;
    logic                      trigger;
    logic [NUM_CONDITIONS-1:0] prescaled;
    logic [NUM_CONDITIONS-1:0] raw;
    logic [CFGID_W-1:0]        cfg_id;
    logic [EVNUM_W-1:0]        evnum;
  } tt_contrib_t;

  // PER-EVENT CONFIGURATION (one copy per bank)
  typedef struct packed {
    logic             member;
    logic [SUB_W-1:0] sub;
  } tt_zsel_entry_t;

  typedef struct packed {
    logic             enable;
    logic             pair;
    logic [1:0]       charge;     // 0 and 3 any, 1 positive, 2 negative
    logic [7:0]       min_count;
    logic [PID_W-1:0] pid_thr;
    logic [QPT_W-1:0] qpt_limit;
    logic [15:0]      prescale;
  } tt_condition_t;

  typedef struct packed {
    logic [CFGID_W-1:0]                                                 cfg_id;
    logic [MAX_LINKS-1:0]                                               link_enable;
    logic [TIMER_W-1:0]                                                 timeout;
    logic [TIMER_W-1:0]                                                 event_limit;
    logic [TIME_W-1:0]                                                  budget;
    logic [MAX_LAYERS-1:0][CONST_W-1:0]                                 yproj_c;
    logic [MAX_LAYERS-1:0][CONST_W-1:0]                                 alpha_c;
    logic [MAX_LAYERS-1:0][WINDOW_W-1:0]                                dy;
    logic [MAX_LAYERS-1:0][WINDOW_W-1:0]                                da;
    tt_condition_t [NUM_CONDITIONS-1:0]                                 cond;
    tt_zsel_entry_t [MAX_LAYERS-1:0][NUM_PADROWS-1:0][MAX_CHANNELS-1:0] zsel;
  } tt_evcfg_t;

  // Direct (unbanked) settings
  typedef struct packed {
    logic [5:0] slot_thresh;   // busy while fewer buffer slots are free
    logic [6:0] queue_thresh;  // busy while fewer queue entries are free
  } tt_ctrl_t;

  // TABLE BUS
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } tt_tbl_req_t;

  typedef struct packed {
    logic        ready;  // completes the request in this cycle
    logic        error;  // no table at that address
    logic [31:0] rdata;
  } tt_tbl_rsp_t;

  // Fit coefficients of one layer mask
  typedef struct packed {
    logic signed [MAX_LAYERS-1:0][COEF_W-1:0] a;
    logic signed [MAX_LAYERS-1:0][COEF_W-1:0] b;
    logic signed [COEF_W-1:0]                 k;
    logic signed [COEF_W-1:0]                 c2;
  } tt_coef_t;

  // EVENT COUNTERS (increment pulses into the register file)
  typedef struct packed {
    logic pretrigger;
    logic not_processed;
    logic overflow;
    logic [QIDX_W:0] lost_l1;  // events rejected as lost at L1 in this cycle
    logic [QIDX_W:0] lost_l2;
    logic stray_l1;
    logic stray_l2;
    logic late;
    logic trigger;
    logic merger_drop;
    logic readout;
    logic queue_full;  // pretrigger dropped on a full event queue
    logic [TRACKS_W-1:0] ceded;  // tracks ceded to a neighbour in this cycle
    logic xchg_error;  // contribution word with xchg_error
  } tt_event_count_t;

  typedef struct packed {
    logic words;
    logic parity;
    logic framing;
    logic stray;
    logic capacity;
    logic timeout;
  } tt_link_count_t;

  // EVENT HAND-OVERS
  // Three bits per link (timeout, framing or capacity, parity)
  localparam int unsigned SUMMARY_W = 3 * MAX_LINKS;

  // Receive status of one side and event, bits +0 to +4 of the side status
  typedef struct packed {
    logic cut;      // a marker with truncated or deadline
    logic flagged;  // a marker with not_processed, disabled or another cfg_id
    logic timeout;
    logic missing;
    logic error;    // parity, framing, count or capacity
  } tt_xin_status_t;

  // Send status of one side and event, from the collector's xout_done: [0] edge words left out
  // past EDGE_SEGS, [1] closed at the deadline
  typedef logic [1:0] tt_xout_status_t;

  // Exchange status of one side and event, bits +0 to +6 of the side status in the DAQ trailer.
  // The sequencer clears the receive bits of a side whose input is disabled in the event's
  // configuration, the send bits of a side whose output is disabled, and all of them for a
  // not-processed event.
  typedef struct packed {
    tt_xout_status_t out;  // +6 closed at the deadline, +5 left out past EDGE_SEGS
    tt_xin_status_t  in;   // +4 to +0
  } tt_xside_status_t;

  // Decision request, issued in event order once the event's input has closed
  typedef struct packed {
    logic [QIDX_W-1:0]    qidx;
    logic [EVNUM_W-1:0]   evnum;
    logic [CFGID_W-1:0]   cfg_id;
    logic                 cfg_bank;
    logic                 processed;
    logic                 be_bank;
    logic                 slot_valid;
    logic [SLOT_W-1:0]    slot;
    logic                 link_error;
    logic                 timeout;
    tt_time_t             last_time;
    logic [SUMMARY_W-1:0] summary;
    tt_xside_status_t [1:0] xstatus;  // [side], final; any bit set gives xchg_error
  } tt_dec_req_t;

  // Formatter request, issued in event order with the contribution word
  typedef struct packed {
    logic                 processed;
    logic                 be_bank;
    logic                 slot_valid;
    logic [SLOT_W-1:0]    slot;
    logic [TRACKS_W-1:0]  tracks;
    tt_contrib_t          contrib;
    logic [SUMMARY_W-1:0] summary;
    tt_xside_status_t [1:0] xstatus;  // [side], for the DAQ trailer
  } tt_fmt_req_t;

  // Multievent buffer interfaces
  typedef struct packed {
    logic [EVNUM_W-1:0] evnum;
    logic               processed;
  } tt_meb_alloc_t;  // of an opened event, which takes the slot the buffer offers

  typedef enum logic [0:0] {
    MEB_FREE    = 1'b0,  // event rejected: free the slot once its writes are done
    MEB_READOUT = 1'b1   // event accepted at L2: read it out in order
  } tt_meb_op_e;

  typedef struct packed {
    tt_meb_op_e         op;
    logic               slot_valid;
    logic [SLOT_W-1:0]  slot;
    logic [EVNUM_W-1:0] evnum;
    logic [CFGID_W-1:0] cfg_id;
    logic               processed;
  } tt_meb_cmd_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CSLOT_W-1:0] index;
    tt_record_t         record;
  } tt_trk_wr_t;

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [TRACKS_W-1:0] count;
    tt_xside_status_t [1:0] xstatus;  // [side], trailer bits [54:48] and [61:55]
  } tt_trk_done_t;

  // SEGMENT EXCHANGE
  // One lane beat without its valid. Data beats carry the segment word with the sign of y cleared.
  typedef struct packed {
    logic        parity;  // odd over half and word
    logic        half;
    logic [31:0] word;
  } tt_xchg_beat_t;

  localparam int unsigned XCHG_CONTROL_BIT = 12;  // set on headers and markers

  typedef struct packed {
    logic        kind;      // 0
    logic [5:0]  zero;
    logic [11:0] evnum_hi;
    logic        control;
    logic [11:0] evnum_lo;
  } tt_xchg_header_t;

  typedef struct packed {
    logic       kind;           // 1
    logic       not_processed;
    logic       disabled;       // output disabled in the event's configuration
    logic       truncated;      // edge words past the capacity left out
    logic       deadline;       // closed at the deadline
    logic [5:0] zero_hi;
    logic [7:0] cfg_id;         // CFG_ID of the sender's event
    logic       control;
    logic [3:0] zero_lo;
    logic [7:0] count;          // data beats of the exchange event
  } tt_xchg_marker_t;

  // Exchange settings of one configuration bank
  typedef struct packed {
    logic [3:0]                              enable;    // in lower, in upper, out lower, out upper
    logic [TIMER_W-1:0]                      deadline;  // cycles after the pretrigger
    logic signed [MAX_LAYERS-1:0][13:0]      edge_lo;
    logic signed [MAX_LAYERS-1:0][13:0]      edge_hi;
    logic signed [1:0][MAX_LAYERS-1:0][13:0] xform_a;   // [side][layer]
    logic signed [1:0][MAX_LAYERS-1:0][15:0] xform_b;
    logic [1:0][MAX_LAYERS-1:0][3:0]         xform_k;
    logic signed [1:0][MAX_LAYERS-1:0][7:0]  xform_c;
  } tt_xchg_cfg_t;

  // Projected import of one layer, to the z-channel selector
  typedef struct packed {
    tt_source_e                source;
    logic [XIDX_W-1:0]         index;
    logic [PADROW_W-1:0]       padrow;
    logic signed [YPROJ_W-1:0] yproj;
    logic signed [ALPHA_W-1:0] alpha;
  } tt_import_t;

  // Import as kept in the import store for the fit
  typedef struct packed {
    logic signed [PROJ_Y_W-1:0] y;
    logic [PADROW_W-1:0]        padrow;
    logic [PID_W-1:0]           pid;
  } tt_stored_import_t;

  typedef struct packed {
    logic              valid;    // the fit uses the word
    logic              be_bank;
    logic [XIDX_W-1:0] index;
  } tt_import_rd_t;

  typedef struct packed {
    logic [QIDX_W-1:0] qidx;
    tt_xin_status_t    status;
  } tt_xin_close_t;

  // Increments of the exchange counters 0 to 10 and 14 of one side in one cycle, one per lane
  localparam int unsigned XCNT_INC_W = 4;

  typedef struct packed {
    logic [XCNT_INC_W-1:0] received;
    logic [XCNT_INC_W-1:0] parity;
    logic [XCNT_INC_W-1:0] framing;
    logic [XCNT_INC_W-1:0] count;
    logic [XCNT_INC_W-1:0] capacity;
    logic [XCNT_INC_W-1:0] stale;
    logic [XCNT_INC_W-1:0] newer;
    logic [XCNT_INC_W-1:0] unawaited;
    logic [XCNT_INC_W-1:0] missing;
    logic [XCNT_INC_W-1:0] timeout;
    logic [XCNT_INC_W-1:0] saturated;
    logic [XCNT_INC_W-1:0] mismatch;   // configuration mismatches
  } tt_xin_count_t;

  // SCHEDULED COMMIT
  typedef struct packed {
    logic               pending;  // a COMMIT_AT write waits for its pretrigger
    logic               any;      // the write was late, so the next pretrigger is due
    logic               overdue;  // the pretrigger has passed and the swap waits for the unlock
    logic [EVNUM_W-1:0] evnum;
  } tt_commit_at_t;

  typedef struct packed {
    logic               valid;
    logic [EVNUM_W-1:0] evnum;
  } tt_evnum_valid_t;

  // Event numbers wrap, so a number is at or after another within half the range
  function automatic logic tt_evnum_at_or_after(logic [EVNUM_W-1:0] number,
                                                logic [EVNUM_W-1:0] reference);
    logic [EVNUM_W-1:0] difference;
    difference = number - reference;
    return !difference[EVNUM_W-1];
  endfunction

  // ARITHMETIC HELPERS
  function automatic logic signed [15:0] tt_sat16(logic signed [63:0] value);
    if (value > 64'sd32767) return 16'sh7fff;
    if (value < -64'sd32768) return 16'sh8000;
    return value[15:0];
  endfunction

endpackage
