// Two-port RAM, in flops when small and tiled from register files otherwise.
module tt_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned AddrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni, // only qualifies the assertions, the array itself is not reset

    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    WIDTH-1:0] wdata_i,

    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Arrays above this size are not accepted as flops by the layout flow.
  localparam int unsigned FlopBitsMax = 4096;

  // Tile of the ASAP7 register file fakeregfile_128x64
  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddrWidth = 7;

  /* verilator coverage_off */  // constant function runs only at elaboration
  function automatic int unsigned tiles_needed(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction
  /* verilator coverage_on */

  localparam bit UseFlops = WIDTH * DEPTH <= FlopBitsMax;

  if (UseFlops) begin : gen_flops

    logic [WIDTH-1:0] storage_q [DEPTH];
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] rdata_q;

    // An AND-OR select keeps the read inside the array when DEPTH is not a power of two.
    always_comb begin
      read_word = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        read_word |= storage_q[i] & {WIDTH{raddr_i == AddrWidth'(i)}};
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= read_word;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    localparam int unsigned Rows = tiles_needed(DEPTH, TileDepth);
    localparam int unsigned Columns = tiles_needed(WIDTH, TileWidth);
    localparam int unsigned PaddedWidth = Columns * TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? AddrWidth - TileAddrWidth : 1;

    logic [TileAddrWidth-1:0]                  tile_waddr;
    logic [TileAddrWidth-1:0]                  tile_raddr;
    logic [  PaddedWidth-1:0]                  tile_wdata;
    logic [         Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [     RowWidth-1:0]                  write_row;
    logic [     RowWidth-1:0]                  read_row;

    // ADDRESS SPLIT
    assign tile_waddr = TileAddrWidth'(waddr_i);
    assign tile_raddr = TileAddrWidth'(raddr_i);
    assign tile_wdata = PaddedWidth'(wdata_i);

    if (Rows > 1) begin : gen_row
      assign write_row = waddr_i[AddrWidth-1:TileAddrWidth];
      assign read_row  = raddr_i[AddrWidth-1:TileAddrWidth];
    end else begin : gen_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // TILES
    // The write mask is tied high because every write is a whole word.
    for (genvar r = 0; r < Rows; r++) begin : gen_rows
      logic tile_write;
      logic tile_read;

      assign tile_write = we_i && write_row == RowWidth'(r);
      assign tile_read  = re_i && read_row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_columns
        logic [TileWidth-1:0] tile_wd;
        logic [TileWidth-1:0] tile_rd;

        assign tile_wd = tile_wdata[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rd;

        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (tile_read),
            .wen_in   (tile_write),
            .raddr_in (tile_raddr),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wd),
            .wmask_in ('1),
            .rdata_out(tile_rd)
        );
      end
    end

    // READ SELECT
    tt_ram_row_select #(
        .ROWS     (Rows),
        .ROW_WIDTH(PaddedWidth),
        .WIDTH    (WIDTH)
    ) u_row_select (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .read_i     (re_i),
        .row_i      (read_row),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );

  end

  // ASSERTIONS
  if (WIDTH < 1 || DEPTH < 1) begin : gen_size_check
    $error("tt_ram_1r1w needs WIDTH and DEPTH of at least 1");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (!$isunknown(we_i) && !$isunknown(re_i))
  else $error("unknown write or read enable");

  assert property (we_i |-> int'(waddr_i) < DEPTH)
  else $error("write address out of range");

  assert property (re_i |-> int'(raddr_i) < DEPTH)
  else $error("read address out of range");

  // The register file gives no defined value when one address is read and written in one cycle.
  assert property (!(we_i && re_i && waddr_i == raddr_i))
  else $error("read and write of one address in the same cycle");

endmodule
