// Testbench of the common cells: FIFO, single-port RAM, stream slice and reset synchronizer.
module tb_common;

  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned CheckCount = 14;

  logic                         clk;
  string                        test_name;
  logic                         enable_fifo;
  logic                         enable_ram;
  logic                         enable_axis;
  logic                         enable_reset;
  logic        [CheckCount-1:0] done;
  int unsigned                  errors       [CheckCount];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // TEST SELECTION
  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    enable_fifo  = test_name inside {"all", "fifo"};
    enable_ram   = test_name inside {"all", "ram"};
    enable_axis  = test_name inside {"all", "axis"};
    enable_reset = test_name inside {"all", "reset"};
    if (!(test_name inside {"all", "fifo", "ram", "axis", "reset"})) begin
      $fatal(1, "unknown test %s", test_name);
    end
  end

  // FIFOS
  tb_fifo_check #(
      .DEPTH(1)
  ) u_fifo_depth1 (
      .clk_i   (clk),
      .enable_i(enable_fifo),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_fifo_check #(
      .DEPTH(4)
  ) u_fifo_depth4 (
      .clk_i   (clk),
      .enable_i(enable_fifo),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_fifo_check #(
      .DEPTH(5)
  ) u_fifo_depth5 (
      .clk_i   (clk),
      .enable_i(enable_fifo),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // RAMS IN FLOPS
  tb_ram_check #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_ram_32x64 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_ram_check #(
      .WIDTH(20),
      .DEPTH(48)
  ) u_ram_20x48 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // RAMS IN MACROS
  tb_ram_check #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_ram_64x128 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_ram_check #(
      .WIDTH(64),
      .DEPTH(512)
  ) u_ram_64x512 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  tb_ram_check #(
      .WIDTH(64),
      .DEPTH(1536)
  ) u_ram_64x1536 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  tb_ram_check #(
      .WIDTH(72),
      .DEPTH(64)
  ) u_ram_72x64 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  tb_ram_check #(
      .WIDTH(100),
      .DEPTH(256)
  ) u_ram_100x256 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[9]),
      .errors_o(errors[9])
  );

  tb_ram_check #(
      .WIDTH(32),
      .DEPTH(1024)
  ) u_ram_32x1024 (
      .clk_i   (clk),
      .enable_i(enable_ram),
      .done_o  (done[10]),
      .errors_o(errors[10])
  );

  // STREAM SLICE
  tb_axis_check u_axis (
      .clk_i   (clk),
      .enable_i(enable_axis),
      .done_o  (done[11]),
      .errors_o(errors[11])
  );

  // RESET SYNCHRONIZERS
  tb_reset_check #(
      .STAGES(2)
  ) u_reset_2 (
      .clk_i   (clk),
      .enable_i(enable_reset),
      .done_o  (done[12]),
      .errors_o(errors[12])
  );

  tb_reset_check #(
      .STAGES(3)
  ) u_reset_3 (
      .clk_i   (clk),
      .enable_i(enable_reset),
      .done_o  (done[13]),
      .errors_o(errors[13])
  );

  // END OF TEST
  initial begin
    int unsigned total;

    // The checks clear their done flags at time zero, before the first edge.
    @(posedge clk);
    wait (&done);
    total = 0;
    for (int i = 0; i < CheckCount; i++) begin
      total += errors[i];
    end
    if (total != 0) begin
      $fatal(1, "%0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
