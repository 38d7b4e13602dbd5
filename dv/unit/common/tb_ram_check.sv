// Directed sweep and random accesses on one single-port RAM against an associative-array model.
module tb_ram_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic        clk_i,
    input  logic        enable_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned AddrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned RandomCycles = 6000;

  logic                        en;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [    WIDTH-1:0] wdata;
  logic        [    WIDTH-1:0] rdata;
  logic        [    WIDTH-1:0] model        [int unsigned];
  logic                        read_pending;
  logic        [AddrWidth-1:0] read_addr;
  int unsigned                 read_checks;

  tt_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (enable_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        chunk = $urandom();
      end
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // Reads are checked at the falling edge after their rising edge. Addresses
  // that were never written are skipped.
  task automatic access (logic enable, logic write, int unsigned address);
    @(negedge clk_i);
    if (read_pending && model.exists(int'(read_addr))) begin
      read_checks++;
      if (rdata !== model[int'(read_addr)]) begin
        $error("%0dx%0d: read %h at %0d, expected %h", WIDTH, DEPTH, rdata, read_addr,
               model[int'(read_addr)]);
        errors_o++;
      end
    end
    en = enable;
    we = write;
    addr = AddrWidth'(address);
    wdata = random_word();
    if (enable && write) begin
      model[address] = wdata;
    end
    read_pending = enable && !write;
    read_addr = addr;
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    read_checks = 0;
    read_pending = 1'b0;
    read_addr = '0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(posedge clk_i);
    if (enable_i) begin
      // Sweep: every word written, then read back in both directions.
      for (int unsigned a = 0; a < DEPTH; a++) begin
        access (1'b1, 1'b1, a);
      end
      for (int unsigned a = 0; a < DEPTH; a++) begin
        access (1'b1, 1'b0, a);
      end
      for (int unsigned a = DEPTH; a > 0; a--) begin
        access (1'b1, 1'b0, a - 1);
      end

      // Random: idle cycles, writes and reads in any order.
      repeat (RandomCycles) begin
        access ($urandom_range(99) < 80, $urandom_range(99) < 40, $urandom_range(DEPTH - 1));
      end
      access (1'b0, 1'b0, 0);
      if (read_checks < 2 * DEPTH) begin
        $error("%0dx%0d: only %0d reads checked", WIDTH, DEPTH, read_checks);
        errors_o++;
      end
    end
    done_o = 1'b1;
  end

endmodule
