// Output formatter for the sector merger stream.
module tt_outfmt
  import tt_pkg::*;
#(
    parameter  tt_build_t   BUILD = TT_BUILD_DEFAULT,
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
    output tt_trk_done_t                          trk_done_o,
    output logic                                  be_release_o,
    output logic                                  be_release_bank_o,
    output logic                                  merger_drop_o
);

  localparam int unsigned RequestDepth = 4;
  localparam int unsigned OutDepth = tt_merger_depth(BUILD);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned GroupWidth = 16;
  localparam int unsigned GroupIndexWidth = $clog2(GroupWidth);
  localparam int unsigned Groups = (SLOTS + GroupWidth - 1) / GroupWidth;
  localparam int unsigned GroupSelectWidth = Groups > 1 ? $clog2(Groups) : 1;

  typedef struct packed {
    logic              last;
    logic [WORD_W-1:0] data;
  } tt_merger_beat_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateHeader,
    StateWalk,
    StateContrib,
    StateSummary
  } tt_outfmt_state_e;

  // REQUEST QUEUE
  logic        request_valid;
  logic        request_pop;
  tt_fmt_req_t request;

  tt_fifo #(
      .T    (tt_fmt_req_t),
      .DEPTH(RequestDepth)
  ) u_request_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fmt_valid_i),
      .push_ready_o(fmt_ready_o),
      .push_data_i (fmt_i),
      .pop_valid_o (request_valid),
      .pop_ready_i (request_pop),
      .pop_data_o  (request),
      /* verilator lint_off PINCONNECTEMPTY */  // the request count is not needed
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // PACKET STATE
  tt_outfmt_state_e                     state_q;
  tt_fmt_req_t                          current_q;
  logic                                 drop_q;
  logic             [              7:0] dropped_q;
  logic             [      CSLOT_W-1:0] track_index_q;
  logic                                 walk_busy;
  logic                                 read_valid_q;
  logic                                 record_valid_q;
  logic                                 out_push;
  logic                                 out_ready;
  tt_merger_beat_t                      out_beat;
  logic             [OutCountWidth-1:0] out_count;
  logic                                 room;

  assign request_pop = state_q == StateIdle && request_valid;
  assign room = 32'(out_count) + 32'(request.tracks) + 3 <= OutDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StateIdle;
      drop_q    <= 1'b0;
      dropped_q <= '0;
    end else begin
      case (state_q)
        StateIdle: begin
          if (request_valid) begin
            drop_q  <= !room;
            state_q <= StateHeader;
            if (!room && dropped_q != 8'hff) begin
              dropped_q <= dropped_q + 8'd1;
            end
          end
        end
        StateHeader: begin
          if (!drop_q) begin
            dropped_q <= '0;
          end
          state_q <= StateWalk;
        end
        StateWalk: begin
          if (!walk_busy && !read_valid_q && !record_valid_q) begin
            state_q <= StateContrib;
          end
        end
        StateContrib: state_q <= StateSummary;
        StateSummary: state_q <= StateIdle;
        default: state_q <= StateIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_pop) begin
      current_q <= request;
    end
  end

  // SLOT WALK
  // The walk takes one group of slots into a local register while the previous group
  // still drains, so a find-first over a group and one over the group flags fit a cycle.
  // Ceded survivors are left out of the walk, so they reach neither the merger nor the ring.
  logic [          Groups-1:0][GroupWidth-1:0] pending_q;
  logic [          Groups-1:0]                 group_nonempty;
  logic [GroupSelectWidth-1:0]                 next_group;
  logic [          Groups-1:0]                 next_onehot;
  logic [      GroupWidth-1:0]                 next_bits;
  logic [      GroupWidth-1:0]                 local_q;
  logic [GroupSelectWidth-1:0]                 local_group_q;
  logic [ GroupIndexWidth-1:0]                 local_first;
  logic [      GroupWidth-1:0]                 local_rest;
  logic                                        walk_start;
  logic [           SLOTS-1:0]                 kept_slots;
  logic                                        next_load;
  logic                                        emit;
  logic [         CSLOT_W-1:0]                 emit_slot;

  assign walk_start = state_q == StateHeader && current_q.processed;
  assign kept_slots = live_i[current_q.be_bank] & ~ceded_i[current_q.be_bank];

  always_comb begin
    next_group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      group_nonempty[g] = |pending_q[g];
      if (group_nonempty[g]) next_group = GroupSelectWidth'(g);
    end
    next_onehot = group_nonempty & ~(group_nonempty - 1'b1);
    next_bits   = '0;
    for (int g = 0; g < Groups; g++) begin
      next_bits |= pending_q[g] & {GroupWidth{next_onehot[g]}};
    end
  end

  always_comb begin
    local_first = '0;
    for (int i = GroupWidth - 1; i >= 0; i--) begin
      if (local_q[i]) local_first = GroupIndexWidth'(i);
    end
    local_rest = local_q & (local_q - 1'b1);
  end

  assign emit = |local_q;
  assign emit_slot = CSLOT_W'({local_group_q, local_first});
  assign walk_busy = emit || |group_nonempty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      local_q       <= '0;
      local_group_q <= '0;
    end else if (walk_start) begin
      pending_q <= (Groups * GroupWidth)'(kept_slots);
      local_q   <= '0;
    end else if (next_load) begin
      local_q       <= next_bits;
      local_group_q <= next_group;
      for (int g = 0; g < Groups; g++) begin
        if (next_onehot[g]) pending_q[g] <= '0;
      end
    end else begin
      local_q <= local_rest;
    end
  end

  // RECORD READ
  // The decision registers the address before its record files, so the address leaves here in the
  // cycle of the emit and the record returns two cycles later. The address register is set from
  // the next state of the walk and holds while no slot is emitted.
  logic [GroupIndexWidth-1:0] next_first;
  logic [GroupIndexWidth-1:0] rest_first;
  logic                       next_emit;

  always_comb begin
    next_first = '0;
    rest_first = '0;
    for (int i = GroupWidth - 1; i >= 0; i--) begin
      if (next_bits[i]) next_first = GroupIndexWidth'(i);
      if (local_rest[i]) rest_first = GroupIndexWidth'(i);
    end
  end

  assign next_load = local_rest == '0 && |group_nonempty;
  assign next_emit = !walk_start && (next_load || local_rest != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      record_valid_q <= 1'b0;
      rec_rd_bank_o  <= 1'b0;
      rec_rd_slot_o  <= '0;
    end else begin
      read_valid_q   <= emit;
      record_valid_q <= read_valid_q;
      if (request_pop) begin
        rec_rd_bank_o <= request.be_bank;
      end
      if (next_emit && next_load) begin
        rec_rd_slot_o <= CSLOT_W'({next_group, next_first});
      end else if (next_emit) begin
        rec_rd_slot_o <= CSLOT_W'({local_group_q, rest_first});
      end
    end
  end

  // TRACK RING AND RELEASE
  logic packet_end;

  assign packet_end = state_q == StateSummary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_index_q     <= '0;
      trk_wr_valid_o    <= 1'b0;
      trk_done_valid_o  <= 1'b0;
      be_release_o      <= 1'b0;
      be_release_bank_o <= 1'b0;
      merger_drop_o     <= 1'b0;
    end else begin
      trk_wr_valid_o   <= record_valid_q && current_q.slot_valid;
      trk_done_valid_o <= packet_end && current_q.slot_valid;
      be_release_o     <= packet_end && current_q.processed;
      merger_drop_o    <= request_pop && !room;
      if (packet_end) begin
        be_release_bank_o <= current_q.be_bank;
      end
      if (request_pop) begin
        track_index_q <= '0;
      end else if (record_valid_q) begin
        track_index_q <= track_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_valid_q) begin
      trk_wr_o.slot   <= current_q.slot;
      trk_wr_o.index  <= track_index_q;
      trk_wr_o.record <= rec_rd_i;
    end
    if (packet_end) begin
      trk_done_o.slot    <= current_q.slot;
      trk_done_o.count   <= TRACKS_W'(track_index_q);
      trk_done_o.xstatus <= current_q.xstatus;
    end
  end

  // MERGER BEATS
  always_comb begin
    out_push = 1'b0;
    out_beat = '0;
    case (state_q)
      StateHeader: begin
        out_push = !drop_q;
        out_beat.data = {
          KIND_HEADER,
          dropped_q,
          current_q.tracks,
          12'd0,
          current_q.contrib.cfg_id,
          current_q.contrib.evnum
        };
      end
      StateWalk: begin
        out_push      = record_valid_q && !drop_q;
        out_beat.data = rec_rd_i;
      end
      StateContrib: begin
        out_push      = !drop_q;
        out_beat.data = current_q.contrib;
      end
      StateSummary: begin
        out_push      = !drop_q;
        out_beat.last = 1'b1;
        out_beat.data = {KIND_TRAILER, 14'd0, current_q.summary};
      end
      default: ;
    endcase
  end

  // OUTPUT QUEUE
  // The queue behaves as a flop FIFO of OutDepth beats, with the same count and the same cycle
  // of the first offer. The beats wait in a two-port register file. The head sits in a two-entry
  // stage or on the register file output, and a beat pushed while the register file is empty and
  // the stage has room skips the register file, so it is offered in the next cycle.
  localparam int unsigned RamAddrWidth = $clog2(OutDepth);
  localparam logic [RamAddrWidth-1:0] RamLast = RamAddrWidth'(OutDepth - 1);
  localparam int unsigned StageDepth = 2;
  localparam int unsigned Sources = StageDepth + 2;

  logic                                out_accept;
  logic                                out_pop;
  logic            [OutCountWidth-1:0] out_count_q;
  logic            [ RamAddrWidth-1:0] write_ptr_q;
  logic            [ RamAddrWidth-1:0] read_ptr_q;
  logic                                ram_empty;
  logic                                ram_write;
  logic                                ram_read;
  logic                                ram_read_q;
  logic            [       WORD_W-1:0] ram_data;
  logic                                ram_last;
  tt_merger_beat_t                     ram_beat;
  tt_merger_beat_t                     stage_q        [StageDepth];
  tt_merger_beat_t                     stage_next     [StageDepth];
  logic            [              1:0] stage_count_q;
  logic            [              1:0] stage_fill;
  logic            [              1:0] held_after_pop;
  logic                                bypass;
  logic            [      Sources-1:0] source_valid;
  tt_merger_beat_t                     source_beat    [   Sources];
  logic                                skip;
  logic                                slice_valid;
  logic                                slice_ready;
  tt_merger_beat_t                     slice_beat;
  tt_merger_beat_t                     merger_beat;

  assign out_ready      = out_count_q != OutCountWidth'(OutDepth);
  assign out_count      = out_count_q;
  assign out_accept     = out_push && out_ready;

  assign ram_beat       = '{last: ram_last, data: ram_data};
  assign slice_valid    = stage_count_q != '0 || ram_read_q;
  assign slice_beat     = stage_count_q != '0 ? stage_q[0] : ram_beat;
  assign out_pop        = slice_valid && slice_ready;

  // Beats held in the stage or on the way to it once the head has left
  assign held_after_pop = stage_count_q + 2'(ram_read_q) - 2'(out_pop);

  // Equal pointers mean empty, because the head beat is never in the register file, so it holds
  // at most OutDepth - 1 beats.
  assign ram_empty      = write_ptr_q == read_ptr_q;
  assign bypass         = out_accept && ram_empty && held_after_pop < 2'(StageDepth);
  assign ram_write      = out_accept && !bypass;
  assign ram_read       = !ram_empty && held_after_pop < 2'(StageDepth);

  // The stage takes, oldest first, what is left of its own beats, the register file output and
  // the bypassed beat after the head has left.
  always_comb begin
    source_valid[0] = stage_count_q != '0;
    source_beat[0]  = stage_q[0];
    source_valid[1] = stage_count_q == 2'd2;
    source_beat[1]  = stage_q[1];
    source_valid[2] = ram_read_q;
    source_beat[2]  = ram_beat;
    source_valid[3] = bypass;
    source_beat[3]  = out_beat;
  end

  always_comb begin
    stage_next = stage_q;
    stage_fill = '0;
    skip       = out_pop;
    for (int source = 0; source < Sources; source++) begin
      if (source_valid[source]) begin
        if (skip) begin
          skip = 1'b0;
        end else begin
          for (int entry = 0; entry < StageDepth; entry++) begin
            if (stage_fill == 2'(entry)) stage_next[entry] = source_beat[source];
          end
          stage_fill = stage_fill + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q   <= '0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      ram_read_q    <= 1'b0;
      stage_count_q <= '0;
    end else begin
      if (out_accept && !out_pop) begin
        out_count_q <= out_count_q + 1'b1;
      end else if (out_pop && !out_accept) begin
        out_count_q <= out_count_q - 1'b1;
      end
      if (ram_write) begin
        write_ptr_q <= write_ptr_q == RamLast ? '0 : write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q == RamLast ? '0 : read_ptr_q + 1'b1;
      end
      ram_read_q    <= ram_read;
      stage_count_q <= stage_fill;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q <= stage_next;
  end

  // The last flag stays in flops, which keeps the data at the width of one register file.
  tt_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(OutDepth)
  ) u_out_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wdata_i(out_beat.data),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_data)
  );

  tt_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(OutDepth)
  ) u_out_last (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wdata_i(out_beat.last),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_last)
  );

  tt_axis_slice #(
      .T(tt_merger_beat_t)
  ) u_merger_slice (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(slice_valid),
      .s_ready_o(slice_ready),
      .s_data_i (slice_beat),
      .m_valid_o(merger_tvalid_o),
      .m_ready_i(merger_tready_i),
      .m_data_o (merger_beat)
  );

  assign merger_tdata_o = merger_beat.data;
  assign merger_tlast_o = merger_beat.last;

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (out_push |-> out_ready)
  else $error("merger beat pushed without room");

  assert property (fmt_valid_i && !fmt_ready_o |=> fmt_valid_i && $stable(fmt_i))
  else $error("formatter request changed while waiting");

  assert property (merger_tvalid_o && !merger_tready_i |=> merger_tvalid_o && $stable(merger_beat))
  else $error("merger beat changed while stalled");

  assert property (emit |-> 32'(emit_slot) < SLOTS)
  else $error("walk emitted a slot out of range");

  assert property (emit |-> rec_rd_slot_o == emit_slot && rec_rd_bank_o == current_q.be_bank)
  else $error("record read address differs from the emitted slot");

  assert property (packet_end |-> track_index_q == CSLOT_W'(current_q.tracks))
  else $error("records copied differ from the survivor count");

  assert property (record_valid_q |-> state_q == StateWalk)
  else $error("record returned outside the walk");

  assert property (emit |-> state_q == StateWalk)
  else $error("walk running outside its state");

  assert property (slice_valid == (out_count_q != '0))
  else $error("output queue head missing while beats are queued");

  assert property (int'(stage_count_q) + int'(ram_read_q) <= StageDepth)
  else $error("output stage overbooked");

  assert property (int'(stage_fill) <= StageDepth)
  else $error("output stage overflow");

  assert property (ram_empty |-> int'(stage_count_q) + int'(ram_read_q) == int'(out_count_q))
  else $error("output queue count disagrees with the stage");

`ifndef SYNTHESIS
  // Order check against a queue of the accepted beats
  tt_merger_beat_t expected_q[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
    end else begin
      if (out_pop) begin
        assert (expected_q.size() != 0 && slice_beat == expected_q[0])
        else $error("output queue beat out of order");
        if (expected_q.size() != 0) begin
          void'(expected_q.pop_front());
        end
      end
      if (out_accept) begin
        expected_q.push_back(out_beat);
      end
    end
  end
`endif

endmodule
