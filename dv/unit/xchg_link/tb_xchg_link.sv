// Link inputs and exchange collectors at every layer count, each against the exchange model.
module tb_xchg_link;

  localparam int Builds = 5;  // 4 to 8 layers

  logic [Builds-1:0] finished;
  int errors[Builds];

  for (genvar b = 0; b < Builds; b++) begin : g_build
    tb_xchg_link_pair #(
        .LAYERS(4 + b)
    ) u_pair (
        .done_o  (finished[b]),
        .errors_o(errors[b])
    );
  end

  initial begin
    int total;
    wait (&finished);
    total = 0;
    foreach (errors[b]) total += errors[b];
    if (total == 0) $display("TEST PASSED");
    else $display("%%Error: %0d mismatches", total);
    $finish;
  end

endmodule
