// Multievent buffer and DAQ readout.
module tt_meb
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD = TT_BUILD_DEFAULT,
    localparam int unsigned LINKS = tt_links(BUILD)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       slot_avail_o,
    output logic          [SLOT_W-1:0] slot_next_o,
    output logic          [  SLOT_W:0] slots_free_o,
    input  logic                       alloc_valid_i,
    input  tt_meb_alloc_t              alloc_i,
    input  logic          [ LINKS-1:0] raw_valid_i,
    input  tt_raw_wr_t    [ LINKS-1:0] raw_i,
    input  logic          [ LINKS-1:0] close_valid_i,
    input  tt_close_t     [ LINKS-1:0] close_i,
    input  logic                       trk_wr_valid_i,
    input  tt_trk_wr_t                 trk_wr_i,
    input  logic                       trk_done_valid_i,
    input  tt_trk_done_t               trk_done_i,
    input  logic                       free_valid_i,
    input  logic          [SLOT_W-1:0] free_slot_i,
    input  logic                       readout_cmd_valid_i,
    input  tt_meb_cmd_t                readout_cmd_i,
    output logic                       readout_cmd_ready_o,
    output logic                       daq_tvalid_o,
    input  logic                       daq_tready_i,
    output logic          [WORD_W-1:0] daq_tdata_o,
    output logic                       daq_tlast_o,
    output logic                       readout_o
);

  localparam int unsigned EVENTS = BUILD.events;
  localparam int unsigned SEGS = BUILD.segs_per_link;
  localparam int unsigned SEG_ROWS = SEGS / 4;  // rows per slot in each segment bank
  localparam int unsigned SEG_DEPTH = EVENTS * SEG_ROWS;
  localparam int unsigned SEG_ADDR_W = $clog2(SEG_DEPTH);
  localparam int unsigned SLOTS_PER_EVENT = 2 * ((tt_cand_slots(BUILD) + 1) / 2);
  localparam int unsigned TRK_ROWS = SLOTS_PER_EVENT / 2;
  localparam int unsigned TRK_DEPTH = EVENTS * TRK_ROWS;
  localparam int unsigned TRK_ADDR_W = $clog2(TRK_DEPTH);
  localparam int unsigned BLOCKS = LINKS + 1;  // link blocks, then the track block
  localparam int unsigned BLOCK_W = $clog2(BLOCKS + 1);
  localparam int unsigned BEAT_W = TRACKS_W;  // word index within a block
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned READOUT_DEPTH = EVENTS;

  typedef logic [SEG_ADDR_W-1:0] seg_addr_t;
  typedef logic [TRK_ADDR_W-1:0] trk_addr_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [BEAT_W-1:0] beat_t;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_HELD,
    SLOT_READOUT_PENDING,
    SLOT_READING
  } slot_state_e;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_HEADER,
    OUT_LINK_HEADER,
    OUT_LINK_DATA,
    OUT_TRACK_HEADER,
    OUT_TRACK_DATA,
    OUT_TRAILER
  } out_state_e;

  typedef struct packed {
    logic [EVNUM_W-1:0]     evnum;
    logic                   processed;
    logic [LINKS-1:0]       closed;
    logic                   trk_done;
    logic [TRACKS_W-1:0]    tracks;
    tt_xside_status_t [1:0] xstatus;    // [side], trailer bits [61:48]
  } descriptor_t;

  // SLOT ALLOCATION
  slot_state_e [EVENTS-1:0] state_q;
  descriptor_t [EVENTS-1:0] desc_q;
  logic [EVENTS-1:0][LINKS-1:0][COUNT_W-1:0] link_count_q;
  tt_link_err_t [EVENTS-1:0][LINKS-1:0] link_err_q;
  logic [SLOT_W-1:0] last_alloc_q;
  logic allocation;
  logic [EVENTS-1:0] free_mask;
  logic [EVENTS-1:0] complete;
  logic [SLOT_W:0] free_total;

  for (genvar slot = 0; slot < EVENTS; slot++) begin : g_slot_flags
    assign free_mask[slot] = state_q[slot] == SLOT_FREE;
    assign complete[slot]  = &desc_q[slot].closed && desc_q[slot].trk_done;
  end

  // Every event open takes the offered slot, if there is one. The offer comes from flops only,
  // because the top puts it into the tag of the event that opens in the same cycle. An allocation
  // is out of the offer from the next cycle on.
  always_comb begin
    logic found_above;
    logic found_any;
    logic [SLOT_W-1:0] first_above;
    logic [SLOT_W-1:0] first_any;
    found_above = 1'b0;
    found_any   = 1'b0;
    first_above = '0;
    first_any   = '0;
    for (int slot = EVENTS - 1; slot >= 0; slot--) begin
      if (free_mask[slot]) begin
        found_any = 1'b1;
        first_any = SLOT_W'(slot);
        if (SLOT_W'(slot) > last_alloc_q) begin
          found_above = 1'b1;
          first_above = SLOT_W'(slot);
        end
      end
    end
    slot_avail_o = found_any;
    slot_next_o  = found_above ? first_above : first_any;
  end

  always_comb begin
    free_total = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      free_total += (SLOT_W + 1)'(free_mask[slot]);
    end
  end

  assign slots_free_o = free_total;
  assign allocation   = alloc_valid_i && slot_avail_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_alloc_q <= SLOT_W'(EVENTS - 1);
    end else if (allocation) begin
      last_alloc_q <= slot_next_o;
    end
  end

  // COMMANDS
  // A free goes to its slot's state at once. Readouts wait in event order for the output sequence.
  logic readout_push_ready;
  logic readout_valid;
  tt_meb_cmd_t readout_head;
  logic readout_pop;
  logic cmd_free;
  logic cmd_readout;
  logic [$clog2(READOUT_DEPTH+1)-1:0] readout_count;

  assign readout_cmd_ready_o = readout_push_ready;
  assign cmd_free = free_valid_i;
  assign cmd_readout = readout_cmd_valid_i && readout_push_ready && readout_cmd_i.slot_valid;

  tt_fifo #(
      .T    (tt_meb_cmd_t),
      .DEPTH(READOUT_DEPTH)
  ) u_readout_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(readout_cmd_valid_i),
      .push_ready_o(readout_push_ready),
      .push_data_i (readout_cmd_i),
      .pop_valid_o (readout_valid),
      .pop_ready_i (readout_pop),
      .pop_data_o  (readout_head),
      .count_o     (readout_count)
  );

  // SLOT STATE
  logic read_start;
  logic read_finish;
  logic [SLOT_W-1:0] read_slot_q;
  logic [EVENTS-1:0] release_q;  // freed on reject, waiting for its writes

  for (genvar slot = 0; slot < EVENTS; slot++) begin : g_slot
    logic allocate;
    logic free_command;
    logic readout_command;
    logic release_slot;

    assign allocate = allocation && slot_next_o == SLOT_W'(slot);
    assign free_command = cmd_free && free_slot_i == SLOT_W'(slot);
    assign readout_command = cmd_readout && readout_cmd_i.slot == SLOT_W'(slot);

    assign release_slot = state_q[slot] == SLOT_FILLING && complete[slot]
        && (release_q[slot] || free_command) && !readout_command
        || state_q[slot] == SLOT_HELD && free_command && !readout_command
        || state_q[slot] == SLOT_READING && read_finish && read_slot_q == SLOT_W'(slot);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[slot]   <= SLOT_FREE;
        release_q[slot] <= 1'b0;
      end else begin
        unique case (state_q[slot])
          SLOT_FREE: begin
            if (allocate) begin
              state_q[slot]   <= SLOT_FILLING;
              release_q[slot] <= 1'b0;
            end
          end
          SLOT_FILLING: begin
            if (readout_command) begin
              state_q[slot] <= SLOT_READOUT_PENDING;
            end else if (complete[slot] && (release_q[slot] || free_command)) begin
              state_q[slot] <= SLOT_FREE;
            end else if (free_command) begin
              release_q[slot] <= 1'b1;
            end else if (complete[slot]) begin
              state_q[slot] <= SLOT_HELD;
            end
          end
          SLOT_HELD: begin
            if (readout_command) begin
              state_q[slot] <= SLOT_READOUT_PENDING;
            end else if (free_command) begin
              state_q[slot] <= SLOT_FREE;
            end
          end
          SLOT_READOUT_PENDING: begin
            if (read_start && readout_head.slot == SLOT_W'(slot)) begin
              state_q[slot] <= SLOT_READING;
            end
          end
          SLOT_READING: begin
            if (read_finish && read_slot_q == SLOT_W'(slot)) begin
              state_q[slot] <= SLOT_FREE;
            end
          end
          default: state_q[slot] <= SLOT_FREE;
        endcase
      end
    end

    // Descriptor
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        desc_q[slot]       <= '0;
        link_count_q[slot] <= '0;
        link_err_q[slot]   <= '0;
      end else if (allocate) begin
        desc_q[slot].evnum     <= alloc_i.evnum;
        desc_q[slot].processed <= alloc_i.processed;
        desc_q[slot].closed    <= '0;
        desc_q[slot].trk_done  <= 1'b0;
        desc_q[slot].tracks    <= '0;
        desc_q[slot].xstatus   <= '0;
        link_count_q[slot]     <= '0;
        link_err_q[slot]       <= '0;
      end else begin
        for (int link = 0; link < LINKS; link++) begin
          if (close_valid_i[link] && close_i[link].slot_valid
              && close_i[link].slot == SLOT_W'(slot)) begin
            desc_q[slot].closed[link] <= 1'b1;
            link_count_q[slot][link]  <= close_i[link].count;
            link_err_q[slot][link]    <= close_i[link].err;
          end
        end
        if (trk_done_valid_i && trk_done_i.slot == SLOT_W'(slot)) begin
          desc_q[slot].trk_done <= 1'b1;
          desc_q[slot].tracks   <= trk_done_i.count;
          desc_q[slot].xstatus  <= trk_done_i.xstatus;
        end
      end
    end
  end

  // SEGMENT RINGS
  logic [LINKS-1:0][1:0] seg_written;
  logic [LINKS-1:0] hold_valid;
  logic [LINKS-1:0][SLOT_W-1:0] hold_slot;
  logic [LINKS-1:0][1:0][63:0] seg_rdata;
  seg_addr_t [1:0] seg_read_addr;

  // TRACK WRITES
  logic trk_wr_valid_q;
  logic trk_wr_bank_q;
  logic [SLOT_W-1:0] trk_wr_slot_q;
  trk_addr_t trk_wr_addr_q;
  tt_record_t trk_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_wr_valid_q <= 1'b0;
    end else begin
      trk_wr_valid_q <= trk_wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_wr_valid_i) begin
      trk_wr_bank_q <= trk_wr_i.index[0];
      trk_wr_slot_q <= trk_wr_i.slot;
      trk_wr_addr_q <= TRK_ADDR_W'(trk_wr_i.slot * TRK_ROWS) + TRK_ADDR_W'(trk_wr_i.index >> 1);
      trk_wr_data_q <= trk_wr_i.record;
    end
  end

  // READOUT DESCRIPTOR
  // The head slot's descriptor is copied at the start so the output and fetch logic read flops.
  // The configuration number of the header comes with the readout command.
  out_state_e out_state_q;
  descriptor_t read_desc_q;
  logic [CFGID_W-1:0] read_cfg_id_q;
  logic [LINKS-1:0][COUNT_W-1:0] read_count_q;
  tt_link_err_t [LINKS-1:0] read_err_q;
  logic [BLOCKS-1:0][BEAT_W-1:0] block_words_q;  // 64-bit words per block
  seg_addr_t seg_base_q;
  trk_addr_t trk_base_q;
  logic head_ready;

  logic head_pending;
  descriptor_t head_desc;
  logic [LINKS-1:0][COUNT_W-1:0] head_count;
  tt_link_err_t [LINKS-1:0] head_err;

  // Selects by comparison, so a slot number past the last slot reads nothing
  always_comb begin
    head_pending = 1'b0;
    head_desc    = '0;
    head_count   = '0;
    head_err     = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      if (readout_head.slot == SLOT_W'(slot)) begin
        head_pending = state_q[slot] == SLOT_READOUT_PENDING && complete[slot];
        head_desc    = desc_q[slot];
        head_count   = link_count_q[slot];
        head_err     = link_err_q[slot];
      end
    end
  end

  assign head_ready = readout_valid && readout_head.slot_valid && head_pending;
  assign read_start = out_state_q == OUT_IDLE && head_ready;

  always_ff @(posedge clk_i) begin
    if (read_start) begin
      read_desc_q   <= head_desc;
      read_cfg_id_q <= readout_head.cfg_id;
      read_count_q  <= head_count;
      read_err_q    <= head_err;
      for (int link = 0; link < LINKS; link++) begin
        block_words_q[link] <= (BEAT_W'(head_count[link]) + 1'b1) >> 1;
      end
      block_words_q[LINKS] <= BEAT_W'(head_desc.tracks);
      seg_base_q <= SEG_ADDR_W'(readout_head.slot * SEG_ROWS);
      trk_base_q <= TRK_ADDR_W'(readout_head.slot * TRK_ROWS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
    end else if (read_start) begin
      read_slot_q <= readout_head.slot;
    end
  end

  // FETCH
  // Each bank runs its own cursor over its half of the words, so a write that takes one bank
  // only delays the reads of that bank and the readout keeps one beat per cycle.
  logic fetch_active_q;
  block_t [1:0] fetch_block_q;
  beat_t [1:0] fetch_word_q;
  logic [1:0] fetch_issue;
  logic [1:0] fetch_inflight_q;
  block_t [1:0] fetch_source_q;
  logic [1:0][FETCH_COUNT_W-1:0] fetch_count;
  logic [1:0][63:0] fetch_data;
  logic [1:0] fetch_push;
  logic [1:0] fetch_valid;
  logic [1:0][63:0] fetch_head;
  logic [1:0] fetch_pop;
  logic [1:0] fetch_take;  // output takes the bank's next word
  logic [1:0] fetch_direct;  // word taken straight from the read
  logic [1:0] word_valid;
  logic [1:0][63:0] word_head;
  logic [1:0] fetch_push_ready;
  logic [1:0][63:0] trk_rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_fetch
    logic  in_range;
    logic  at_end;
    logic  bank_written;
    logic  has_credit;

    beat_t block_words;

    assign at_end   = int'(fetch_block_q[bank]) >= BLOCKS;
    assign in_range = !at_end && fetch_word_q[bank] < block_words;

    always_comb begin
      block_words  = '0;
      bank_written = 1'b0;
      for (int block = 0; block < BLOCKS; block++) begin
        if (fetch_block_q[bank] == BLOCK_W'(block)) begin
          block_words = block_words_q[block];
          if (block < LINKS) begin
            bank_written = seg_written[block][bank];
          end else begin
            bank_written = trk_wr_valid_q && trk_wr_bank_q == 1'(bank);
          end
        end
      end
    end

    assign has_credit = 32'(fetch_count[bank]) + 32'(fetch_inflight_q[bank]) < 32'(FETCH_DEPTH);
    assign fetch_issue[bank] = fetch_active_q && in_range && has_credit && !bank_written;
    assign seg_read_addr[bank] = seg_base_q + SEG_ADDR_W'(fetch_word_q[bank] >> 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_block_q[bank]    <= '0;
        fetch_word_q[bank]     <= '0;
        fetch_inflight_q[bank] <= 1'b0;
        fetch_source_q[bank]   <= '0;
      end else begin
        fetch_inflight_q[bank] <= fetch_issue[bank];
        fetch_source_q[bank]   <= fetch_block_q[bank];
        if (read_start) begin
          fetch_block_q[bank] <= '0;
          fetch_word_q[bank]  <= BEAT_W'(bank);
        end else if (fetch_issue[bank]) begin
          fetch_word_q[bank] <= fetch_word_q[bank] + BEAT_W'(2);
        end else if (fetch_active_q && !in_range && !at_end) begin
          fetch_block_q[bank] <= fetch_block_q[bank] + 1'b1;
          fetch_word_q[bank]  <= BEAT_W'(bank);
        end
      end
    end

    // Read data is only defined in the cycle after the read. A word that finds its queue empty goes
    // straight to the output, so the first read of a packet or block can wait one cycle for a write.
    always_comb begin
      fetch_data[bank] = trk_rdata[bank];
      for (int link = 0; link < LINKS; link++) begin
        if (fetch_source_q[bank] == BLOCK_W'(link)) begin
          fetch_data[bank] = seg_rdata[link][bank];
        end
      end
    end

    assign fetch_direct[bank] = fetch_take[bank] && fetch_inflight_q[bank] && !fetch_valid[bank];
    assign fetch_push[bank] = fetch_inflight_q[bank] && !fetch_direct[bank];
    assign fetch_pop[bank] = fetch_take[bank] && fetch_valid[bank];
    assign word_valid[bank] = fetch_valid[bank] || fetch_inflight_q[bank];
    assign word_head[bank] = fetch_valid[bank] ? fetch_head[bank] : fetch_data[bank];

    tt_fifo #(
        .T    (logic [63:0]),
        .DEPTH(FETCH_DEPTH)
    ) u_fetch_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(fetch_push[bank]),
        .push_ready_o(fetch_push_ready[bank]),
        .push_data_i (fetch_data[bank]),
        .pop_valid_o (fetch_valid[bank]),
        .pop_ready_i (fetch_pop[bank]),
        .pop_data_o  (fetch_head[bank]),
        .count_o     (fetch_count[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
    end else if (read_start) begin
      fetch_active_q <= 1'b1;
    end else if (read_finish) begin
      fetch_active_q <= 1'b0;
    end
  end

  // SEGMENT RING INSTANCES
  for (genvar link = 0; link < LINKS; link++) begin : g_seg_ring
    logic [1:0] read;

    for (genvar bank = 0; bank < 2; bank++) begin : g_read
      assign read[bank] = fetch_issue[bank] && fetch_block_q[bank] == BLOCK_W'(link);
    end

    tt_meb_seg_ring #(
        .BUILD(BUILD)
    ) u_seg_ring (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .raw_valid_i   (raw_valid_i[link]),
        .raw_i         (raw_i[link]),
        .close_valid_i (close_valid_i[link] && close_i[link].slot_valid),
        .close_slot_i  (close_i[link].slot),
        .read_i        (read),
        .read_addr_i   (seg_read_addr),
        .bank_written_o(seg_written[link]),
        .rdata_o       (seg_rdata[link]),
        .hold_valid_o  (hold_valid[link]),
        .hold_slot_o   (hold_slot[link])
    );
  end

  // TRACK RING
  for (genvar bank = 0; bank < 2; bank++) begin : g_trk_ring
    logic write;
    logic read;

    assign write = trk_wr_valid_q && trk_wr_bank_q == 1'(bank);
    assign read  = fetch_issue[bank] && int'(fetch_block_q[bank]) == LINKS;

    tt_ram_sp #(
        .WIDTH(64),
        .DEPTH(TRK_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (write ? trk_wr_addr_q : trk_base_q + TRK_ADDR_W'(fetch_word_q[bank] >> 1)),
        .wdata_i(trk_wr_data_q),
        .rdata_o(trk_rdata[bank])
    );
  end

  // OUTPUT SEQUENCE
  logic [LINK_W-1:0] out_link_q;
  beat_t out_word_q;
  logic beat_valid;
  logic beat_ready;
  logic beat_last;
  logic [63:0] beat_data;
  logic beat_fire;
  logic overflow_header;
  logic [1:0] word_bank;
  logic [63:0] word_data;
  logic [SUMMARY_W-1:0] summary;
  logic [COUNT_W-1:0] out_count;
  beat_t out_words;
  tt_link_err_t out_err;
  logic out_last_link;

  assign overflow_header = out_state_q == OUT_IDLE && readout_valid && !readout_head.slot_valid;
  always_comb begin
    out_count = '0;
    out_words = '0;
    out_err   = '0;
    for (int link = 0; link < LINKS; link++) begin
      if (out_link_q == LINK_W'(link)) begin
        out_count = read_count_q[link];
        out_words = block_words_q[link];
        out_err   = read_err_q[link];
      end
    end
  end
  assign out_last_link = int'(out_link_q) == LINKS - 1;
  assign word_bank = {out_word_q[0], !out_word_q[0]};
  assign word_data = out_word_q[0] ? word_head[1] : word_head[0];

  always_comb begin
    summary = '0;
    for (int link = 0; link < LINKS; link++) begin
      summary[3*link+2] = read_err_q[link].timeout;
      summary[3*link+1] = read_err_q[link].framing || read_err_q[link].capacity;
      summary[3*link]   = read_err_q[link].parity;
    end
  end

  always_comb begin
    beat_valid = 1'b0;
    beat_last  = 1'b0;
    beat_data  = '0;
    fetch_take = '0;
    unique case (out_state_q)
      OUT_IDLE: begin
        if (overflow_header) begin
          beat_valid       = 1'b1;
          beat_last        = 1'b1;
          beat_data[63:62] = KIND_HEADER;
          beat_data[61]    = 1'b1;
          beat_data[60]    = !readout_head.processed;
          beat_data[31:24] = readout_head.cfg_id;
          beat_data[23:0]  = readout_head.evnum;
        end
      end
      OUT_HEADER: begin
        beat_valid       = 1'b1;
        beat_data[63:62] = KIND_HEADER;
        beat_data[60]    = !read_desc_q.processed;
        beat_data[59:50] = read_desc_q.tracks;
        beat_data[31:24] = read_cfg_id_q;
        beat_data[23:0]  = read_desc_q.evnum;
      end
      OUT_LINK_HEADER: begin
        beat_valid       = 1'b1;
        beat_data[63:62] = 2'b00;
        beat_data[61:58] = out_link_q;
        beat_data[57:54] = out_err;
        beat_data[7:0]   = out_count;
      end
      OUT_LINK_DATA: begin
        beat_valid = |(word_valid & word_bank);
        fetch_take = word_bank & {2{beat_ready}};
        beat_data  = word_data;
        // An odd count leaves the upper half of the last word empty
        if (out_count[0] && out_word_q == out_words - 1'b1) begin
          beat_data[63:32] = '0;
        end
      end
      OUT_TRACK_HEADER: begin
        beat_valid       = 1'b1;
        beat_data[63:62] = KIND_TRACK;
        beat_data[9:0]   = read_desc_q.tracks;
      end
      OUT_TRACK_DATA: begin
        beat_valid = |(word_valid & word_bank);
        fetch_take = word_bank & {2{beat_ready}};
        beat_data  = word_data;
      end
      OUT_TRAILER: begin
        beat_valid               = 1'b1;
        beat_last                = 1'b1;
        beat_data[63:62]         = KIND_TRAILER;
        beat_data[61:48]         = read_desc_q.xstatus;
        beat_data[SUMMARY_W-1:0] = summary;
      end
      default: beat_valid = 1'b0;
    endcase
  end

  assign beat_fire   = beat_valid && beat_ready;
  assign read_finish = out_state_q == OUT_TRAILER && beat_fire;
  assign readout_pop = read_finish || (overflow_header && beat_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OUT_IDLE;
      out_link_q  <= '0;
      out_word_q  <= '0;
      readout_o   <= 1'b0;
    end else begin
      readout_o <= readout_pop;
      unique case (out_state_q)
        OUT_IDLE: begin
          if (read_start) begin
            out_state_q <= OUT_HEADER;
          end
        end
        OUT_HEADER: begin
          if (beat_fire) begin
            out_state_q <= OUT_LINK_HEADER;
            out_link_q  <= '0;
          end
        end
        OUT_LINK_HEADER: begin
          if (beat_fire) begin
            out_word_q <= '0;
            if (out_words != '0) begin
              out_state_q <= OUT_LINK_DATA;
            end else if (out_last_link) begin
              out_state_q <= OUT_TRACK_HEADER;
            end else begin
              out_link_q <= out_link_q + 1'b1;
            end
          end
        end
        OUT_LINK_DATA: begin
          if (beat_fire) begin
            out_word_q <= out_word_q + 1'b1;
            if (out_word_q == out_words - 1'b1) begin
              if (out_last_link) begin
                out_state_q <= OUT_TRACK_HEADER;
              end else begin
                out_state_q <= OUT_LINK_HEADER;
                out_link_q  <= out_link_q + 1'b1;
              end
            end
          end
        end
        OUT_TRACK_HEADER: begin
          if (beat_fire) begin
            out_word_q  <= '0;
            out_state_q <= read_desc_q.tracks != '0 ? OUT_TRACK_DATA : OUT_TRAILER;
          end
        end
        OUT_TRACK_DATA: begin
          if (beat_fire) begin
            out_word_q <= out_word_q + 1'b1;
            if (out_word_q == BEAT_W'(read_desc_q.tracks) - 1'b1) begin
              out_state_q <= OUT_TRAILER;
            end
          end
        end
        OUT_TRAILER: begin
          if (beat_fire) begin
            out_state_q <= OUT_IDLE;
          end
        end
        default: out_state_q <= OUT_IDLE;
      endcase
    end
  end

  // DAQ STREAM
  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } daq_beat_t;

  daq_beat_t daq_beat;

  tt_axis_slice #(
      .T(daq_beat_t)
  ) u_daq_slice (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(beat_valid),
      .s_ready_o(beat_ready),
      .s_data_i ({beat_last, beat_data}),
      .m_valid_o(daq_tvalid_o),
      .m_ready_i(daq_tready_i),
      .m_data_o (daq_beat)
  );

  assign daq_tdata_o = daq_beat.data;
  assign daq_tlast_o = daq_beat.last;

  logic unused_signals;
  assign unused_signals = ^{read_desc_q.closed, read_desc_q.trk_done, readout_head.op, readout_count,
                            fetch_push_ready};

  // ASSERTIONS
  if (SEGS % 4 != 0) begin : g_segs_check
    $error("tt_meb needs SEGS_PER_LINK to be a multiple of four");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (allocation |-> state_q[slot_next_o] == SLOT_FREE)
  else $error("slot allocated twice");

  assert property (allocation |-> int'(slot_next_o) < EVENTS)
  else $error("slot out of range");

  for (genvar link = 0; link < LINKS; link++) begin : g_link_assert
    assert property (raw_valid_i[link] |-> state_q[raw_i[link].slot] != SLOT_FREE
        && !desc_q[raw_i[link].slot].closed[link])
    else $error("segment written to a free or closed slot");
  end

  for (genvar slot = 0; slot < EVENTS; slot++) begin : g_slot_assert
    logic pending_write;

    always_comb begin
      pending_write = trk_wr_valid_q && trk_wr_slot_q == SLOT_W'(slot);
      for (int link = 0; link < LINKS; link++) begin
        if (hold_valid[link] && hold_slot[link] == SLOT_W'(slot)) begin
          pending_write = 1'b1;
        end
      end
    end

    assert property (g_slot[slot].release_slot |-> complete[slot] && !pending_write)
    else $error("slot freed while writes are outstanding");
  end

  assert property (trk_done_valid_i |-> state_q[trk_done_i.slot] != SLOT_FREE
      && int'(trk_done_i.count) <= SLOTS_PER_EVENT)
  else $error("track count for a free slot or over the ring");

  assert property (trk_wr_valid_i |-> state_q[trk_wr_i.slot] != SLOT_FREE
      && int'(trk_wr_i.index) < SLOTS_PER_EVENT)
  else $error("track record for a free slot or over the ring");

  assert property (free_valid_i |-> int'(free_slot_i) < EVENTS
      && state_q[free_slot_i] inside {SLOT_FILLING, SLOT_HELD}
      && (release_q & (EVENTS'(1) << free_slot_i)) == '0)
  else $error("free for a slot that is not filling or held, or freed twice");

  assert property (cmd_readout |-> state_q[readout_cmd_i.slot] inside {SLOT_FILLING, SLOT_HELD})
  else $error("readout command for a slot that is not filled or held");

  assert property (free_valid_i && cmd_readout |-> free_slot_i != readout_cmd_i.slot)
  else $error("free and readout for one slot in one cycle");

  assert property (readout_cmd_valid_i && !readout_cmd_ready_o
      |=> readout_cmd_valid_i && $stable(readout_cmd_i))
  else $error("readout command changed while waiting");

  assert property (read_start |-> desc_q[readout_head.slot].evnum == readout_head.evnum)
  else $error("readout command does not match the slot's event");

  assert property (fetch_push[0] |-> int'(fetch_count[0]) < FETCH_DEPTH)
  else $error("fetch queue overrun on the even bank");

  assert property (fetch_push[1] |-> int'(fetch_count[1]) < FETCH_DEPTH)
  else $error("fetch queue overrun on the odd bank");

  assert property (out_state_q == OUT_IDLE
      |-> fetch_count[0] == '0 && fetch_count[1] == '0 && fetch_inflight_q == '0)
  else $error("fetched words left after the packet");

  assert property (daq_tvalid_o && !daq_tready_i |=> daq_tvalid_o && $stable(daq_beat))
  else $error("DAQ beat changed while stalled");

endmodule
