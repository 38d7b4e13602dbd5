// Track records of the candidate slots in register files, one file per result port.
module tt_decision_records
  import tt_pkg::*;
#(
    parameter  int unsigned SLOTS     = 255,
    parameter  int unsigned PORTS     = 9,
    localparam int unsigned PortWidth = PORTS > 1 ? $clog2(PORTS) : 1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic       [        1:0][  SLOTS-1:0][PORTS-1:0] keep_i,
    input  logic       [  PORTS-1:0]                         write_bank_i,
    input  logic       [  PORTS-1:0][CSLOT_W-1:0]            write_slot_i,
    input  tt_record_t [  PORTS-1:0]                         write_record_i,
    input  logic                                             read_bank_i,
    input  logic       [CSLOT_W-1:0]                         read_slot_i,
    output tt_record_t                                       read_record_o
);

  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam int unsigned RecordWidth = $bits(tt_record_t);
  localparam int unsigned Depth = 2 * SLOTS;  // both banks, addressed by {slot, bank}

  typedef logic [SlotWidth:0] tt_address_t;

  // OWNER OF EACH SLOT
  // A register file has one write port, so every result port writes a file of its own and the
  // record of a slot lives in the file of the port that wrote it last.
  logic [    PORTS-1:0] write;
  logic [PortWidth-1:0] owner_q    [2][SLOTS];
  logic                 owner_write[2][SLOTS];
  logic [PortWidth-1:0] owner_next [2][SLOTS];

  always_comb begin
    write = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        write = write | keep_i[b][s];
        owner_write[b][s] = |keep_i[b][s];
        owner_next[b][s] = '0;
        for (int unsigned p = 0; p < PORTS; p++) begin
          owner_next[b][s] = owner_next[b][s] | (keep_i[b][s][p] ? PortWidth'(p) : '0);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          owner_q[b][s] <= '0;
        end
      end
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (owner_write[b][s]) begin
            owner_q[b][s] <= owner_next[b][s];
          end
        end
      end
    end
  end

  // READ ADDRESS COPIES
  // Every file takes the read address from a register of its own, and one more copy feeds the
  // owner look-up, so the address input of the unit drives only these registers. The copies are
  // equal, so they carry keep to stop synthesis from joining them. A record is therefore read in
  // the cycle after its address and returned in the cycle after that.
  (* keep *) logic               lookup_bank_q;
  (* keep *) logic [CSLOT_W-1:0] lookup_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_bank_q <= 1'b0;
      lookup_slot_q <= '0;
    end else begin
      lookup_bank_q <= read_bank_i;
      lookup_slot_q <= read_slot_i;
    end
  end

  // READ
  // A file that its port writes at the address being read gives no defined value, so it is not
  // read, and a slot that takes a result in the cycle of its read reads as zero. The formatter
  // reads only live slots after final, and those take no more results.
  logic [    PORTS-1:0]              clash;
  logic [    PORTS-1:0]              copy_bank;
  logic [    PORTS-1:0][CSLOT_W-1:0] copy_slot;
  logic [RecordWidth-1:0]            port_record[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    (* keep *) logic               port_bank_q;
    (* keep *) logic [CSLOT_W-1:0] port_slot_q;
    logic port_read;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_bank_q <= 1'b0;
        port_slot_q <= '0;
      end else begin
        port_bank_q <= read_bank_i;
        port_slot_q <= read_slot_i;
      end
    end

    assign copy_bank[p] = port_bank_q;
    assign copy_slot[p] = port_slot_q;
    assign clash[p] = write[p] && write_bank_i[p] == port_bank_q && write_slot_i[p] == port_slot_q;
    assign port_read = 32'(port_slot_q) < SLOTS && !clash[p];

    tt_ram_1r1w #(
        .WIDTH(RecordWidth),
        .DEPTH(Depth)
    ) u_records (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write[p]),
        .waddr_i({SlotWidth'(write_slot_i[p]), write_bank_i[p]}),
        .wdata_i(write_record_i[p]),
        .re_i   (port_read),
        .raddr_i(tt_address_t'({SlotWidth'(port_slot_q), port_bank_q})),
        .rdata_o(port_record[p])
    );
  end

  // OWNER LOOK-UP
  // The look-up runs in the cycle of the file read, on its own copy of the address, and registers
  // a one-hot pick of the file, so the record leaves through an AND-OR from flops. A result for the
  // slot in that cycle may change its owner, so the record then reads as zero whichever port
  // delivers it.
  logic [PortWidth-1:0] bank_owner[2];
  logic [PortWidth-1:0] lookup_owner;
  logic                 lookup_in_range;
  logic [    PORTS-1:0] pick_q;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_owner[b] = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        bank_owner[b] |= owner_q[b][s] & {PortWidth{SlotWidth'(lookup_slot_q) == SlotWidth'(s)}};
      end
    end
  end

  assign lookup_owner = bank_owner[lookup_bank_q];
  assign lookup_in_range = 32'(lookup_slot_q) < SLOTS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        pick_q[p] <= lookup_in_range && lookup_owner == PortWidth'(p) && clash == '0;
      end
    end
  end

  // READ SELECT
  logic [RecordWidth-1:0] read_word;

  always_comb begin
    read_word = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      read_word |= port_record[p] & {RecordWidth{pick_q[p]}};
    end
  end

  assign read_record_o = tt_record_t'(read_word);

  // ASSERTIONS
  for (genvar p = 0; p < PORTS; p++) begin : g_copy_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_bank[p] == lookup_bank_q && copy_slot[p] == lookup_slot_q)
    else $error("read address copy of port %0d differs from the look-up copy", p);
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_write_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write[p] |-> keep_i[write_bank_i[p]][SlotWidth'(write_slot_i[p])] == PORTS'(1) << p)
    else $error("record write of port %0d outside its slot, or shared with another port", p);
  end

endmodule
