// Single-port RAM held in flops when small and tiled from SRAM macros otherwise.
module tt_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni, // only qualifies the assertions, the array itself is not reset

    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Arrays above this size are not accepted as flops by the layout flow.
  localparam int unsigned FlopBitsMax = 4096;

  // MACRO TABLE
  // Single-port ASAP7 macros without write mask, with their footprint in um2.
  localparam int unsigned MacroCount = 4;
  localparam int unsigned MacroDepth[MacroCount] = '{128, 256, 256, 256};
  localparam int unsigned MacroWidth[MacroCount] = '{64, 64, 32, 128};
  localparam int unsigned MacroArea[MacroCount] = '{361, 702, 351, 1404};

  typedef enum int unsigned {
    Fakeram7_128x64 = 0,
    Fakeram_256x64  = 1,
    Fakeram7_256x32 = 2,
    Fakeram_256x128 = 3
  } macro_e;

  /* verilator coverage_off */  // constant functions run only at elaboration
  function automatic int unsigned tiles_needed(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // Least total area, then fewest macros, then the first in the table.
  function automatic macro_e choose_macro();
    int unsigned best = 0;
    int unsigned best_area = 0;
    int unsigned best_count = 0;
    for (int unsigned m = 0; m < MacroCount; m++) begin
      int unsigned count = tiles_needed(DEPTH, MacroDepth[m]) * tiles_needed(WIDTH, MacroWidth[m]);
      int unsigned area = count * MacroArea[m];
      if (m == 0 || area < best_area || (area == best_area && count < best_count)) begin
        best = m;
        best_area = area;
        best_count = count;
      end
    end
    return macro_e'(best);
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
        read_word |= storage_q[i] & {WIDTH{addr_i == AddrWidth'(i)}};
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        storage_q[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_q <= read_word;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    localparam macro_e Macro = choose_macro();
    localparam int unsigned TileDepth = MacroDepth[Macro];
    localparam int unsigned TileWidth = MacroWidth[Macro];
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = tiles_needed(DEPTH, TileDepth);
    localparam int unsigned Columns = tiles_needed(WIDTH, TileWidth);
    localparam int unsigned PaddedWidth = Columns * TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? AddrWidth - TileAddrWidth : 1;

    logic [TileAddrWidth-1:0]                  tile_addr;
    logic [  PaddedWidth-1:0]                  tile_wdata;
    logic [         Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [     RowWidth-1:0]                  row;

    // ADDRESS SPLIT
    assign tile_addr  = TileAddrWidth'(addr_i);
    assign tile_wdata = PaddedWidth'(wdata_i);

    if (Rows > 1) begin : gen_row
      assign row = addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : gen_single_row
      assign row = '0;
    end

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : gen_rows
      logic tile_enable;

      assign tile_enable = en_i && row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_columns
        logic [TileWidth-1:0] tile_wd;
        logic [TileWidth-1:0] tile_rd;

        assign tile_wd = tile_wdata[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rd;

        if (Macro == Fakeram7_128x64) begin : gen_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Macro == Fakeram_256x64) begin : gen_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Macro == Fakeram7_256x32) begin : gen_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else begin : gen_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end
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
        .read_i     (en_i && !we_i),
        .row_i      (row),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );

  end

  // ASSERTIONS
  if (WIDTH < 1 || DEPTH < 1) begin : gen_size_check
    $error("tt_ram_sp needs WIDTH and DEPTH of at least 1");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (en_i |-> !$isunknown(we_i) && int'(addr_i) < DEPTH)
  else $error("access with unknown control or address out of range");

endmodule
