// Read data select over the macro rows of a tiled RAM.
module tt_ram_row_select #(
    parameter int unsigned ROWS = 2,
    parameter int unsigned ROW_WIDTH = 64,
    parameter int unsigned WIDTH = ROW_WIDTH,
    localparam int unsigned RowIndexWidth = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input logic clk_i,
    input logic rst_ni, // only qualifies the assertions

    input  logic                                    read_i,
    input  logic [RowIndexWidth-1:0]                row_i,
    input  logic [         ROWS-1:0][ROW_WIDTH-1:0] row_rdata_i,
    output logic [        WIDTH-1:0]                rdata_o
);

  logic [RowIndexWidth-1:0] read_row_q;
  logic [    ROW_WIDTH-1:0] read_word;

  // ROW OF THE LAST READ
  if (ROWS > 1) begin : gen_row
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= row_i;
      end
    end
  end else begin : gen_single_row
    logic unused_row;

    assign read_row_q = '0;
    assign unused_row = ^row_i;
  end

  // READ SELECT
  always_comb begin
    read_word = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      read_word |= row_rdata_i[r] & {ROW_WIDTH{read_row_q == RowIndexWidth'(r)}};
    end
  end

  assign rdata_o = read_word[WIDTH-1:0];

  if (ROW_WIDTH > WIDTH) begin : gen_padding
    logic unused_padding;

    assign unused_padding = ^read_word[ROW_WIDTH-1:WIDTH];
  end

  // ASSERTIONS
  if (ROWS < 1 || WIDTH < 1 || WIDTH > ROW_WIDTH) begin : gen_size_check
    $error("tt_ram_row_select needs at least one row and WIDTH between 1 and ROW_WIDTH");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (read_i |-> !$isunknown(row_i) && int'(row_i) < ROWS)
  else $error("read row unknown or out of range");

endmodule
