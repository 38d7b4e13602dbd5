// Segment ring of one link in the multievent buffer.
module tt_meb_seg_ring
  import tt_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT,
    localparam int unsigned SEG_ROWS = BUILD.segs_per_link / 4,
    localparam int unsigned SEG_DEPTH = BUILD.events * SEG_ROWS,
    localparam int unsigned SEG_ADDR_W = $clog2(SEG_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic raw_valid_i,
    input tt_raw_wr_t raw_i,
    input logic close_valid_i,
    input logic [SLOT_W-1:0] close_slot_i,  // slot of a slotted event's close
    input logic [1:0] read_i,
    input logic [1:0][SEG_ADDR_W-1:0] read_addr_i,
    output logic [1:0] bank_written_o,
    output logic [1:0][63:0] rdata_o,
    output logic hold_valid_o,
    output logic [SLOT_W-1:0] hold_slot_o
);

  typedef logic [SEG_ADDR_W-1:0] seg_addr_t;

  function automatic seg_addr_t seg_row(logic [SLOT_W-1:0] slot, logic [INDEX_W-1:0] index);
    return SEG_ADDR_W'(slot * SEG_ROWS) + SEG_ADDR_W'(index >> 2);
  endfunction

  // WORD PAIRING
  // The macros have no write mask, so the even segment waits in a register for its odd partner
  // or for the close of its event and then goes out as one 64-bit word.
  logic wr_valid_q;
  logic wr_bank_q;
  seg_addr_t wr_addr_q;
  logic [63:0] wr_data_q;
  logic hold_valid_q;
  logic [SLOT_W-1:0] hold_slot_q;
  logic [INDEX_W-1:0] hold_index_q;
  logic [31:0] hold_word_q;
  logic even;
  logic odd;
  logic close_with_raw;
  logic hold_closes;
  logic hold_take;

  assign even = raw_valid_i && !raw_i.index[0];
  assign odd = raw_valid_i && raw_i.index[0];
  assign close_with_raw = close_valid_i && raw_valid_i && close_slot_i == raw_i.slot;
  assign hold_closes = hold_valid_q && close_valid_i && close_slot_i == hold_slot_q;
  assign hold_take = even && !close_with_raw;

  // The link reports a close a few cycles after its last word, so the close of the held slot can
  // meet index 0 of the next event. The new even word must stay held while the old one is flushed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q   <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= odd || (even && (close_with_raw || hold_valid_q)) || hold_closes;
      if (hold_take) begin
        hold_valid_q <= 1'b1;
      end else if (odd || even || hold_closes) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // WRITE STAGE
  always_ff @(posedge clk_i) begin
    if (odd) begin
      wr_bank_q <= raw_i.index[1];
      wr_addr_q <= seg_row(raw_i.slot, raw_i.index);
      wr_data_q <= {raw_i.word, hold_word_q};
    end else if (even && close_with_raw) begin
      wr_bank_q <= raw_i.index[1];
      wr_addr_q <= seg_row(raw_i.slot, raw_i.index);
      wr_data_q <= {32'd0, raw_i.word};
    end else begin
      wr_bank_q <= hold_index_q[1];
      wr_addr_q <= seg_row(hold_slot_q, hold_index_q);
      wr_data_q <= {32'd0, hold_word_q};
    end
    if (hold_take) begin
      hold_slot_q  <= raw_i.slot;
      hold_index_q <= raw_i.index;
      hold_word_q  <= raw_i.word;
    end
  end

  assign hold_valid_o = hold_valid_q;
  assign hold_slot_o  = hold_slot_q;

  // BANKS
  // Writes win, the reader sees the bank as taken and retries
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write;

    assign write = wr_valid_q && wr_bank_q == 1'(bank);
    assign bank_written_o[bank] = write;

    tt_ram_sp #(
        .WIDTH(64),
        .DEPTH(SEG_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (write || read_i[bank]),
        .we_i   (write),
        .addr_i (write ? wr_addr_q : read_addr_i[bank]),
        .wdata_i(wr_data_q),
        .rdata_o(rdata_o[bank])
    );
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_valid_i && raw_i.index[0] |-> hold_valid_q && hold_slot_q == raw_i.slot
      && hold_index_q + 1'b1 == raw_i.index)
  else $error("odd segment without its even partner");

  assert property (@(posedge clk_i) disable iff (!rst_ni) even && close_with_raw |-> !hold_valid_q)
  else $error("two segment flushes in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_valid_i |-> int'(raw_i.index) < BUILD.segs_per_link)
  else $error("segment index over the capacity");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i[0] |-> !bank_written_o[0])
  else $error("read issued on the even bank while it is written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i[1] |-> !bank_written_o[1])
  else $error("read issued on the odd bank while it is written");

endmodule
