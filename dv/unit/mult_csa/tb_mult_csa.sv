// Unit testbench of the carry-save multiplier against the simulator's product.
module tb_mult_csa;

  localparam int unsigned CHECKERS = 7;

  logic                       start;
  logic        [CHECKERS-1:0] done;
  int unsigned                errors[CHECKERS];
  int unsigned                checks[CHECKERS];

  // WIDTHS
  // Small widths are swept in full, with an odd B_W, a B_W of one digit and a cut output among them.
  // The widths of the fit and the receiver are checked at their corners and at random.
  tb_mult_csa_check #(
      .A_W(6),
      .B_W(6),
      .OUT_W(12),
      .EXHAUSTIVE(1'b1)
  ) u_check_6x6 (
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_mult_csa_check #(
      .A_W(5),
      .B_W(7),
      .OUT_W(12),
      .EXHAUSTIVE(1'b1)
  ) u_check_5x7 (
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  tb_mult_csa_check #(
      .A_W(7),
      .B_W(2),
      .OUT_W(6),
      .EXHAUSTIVE(1'b1)
  ) u_check_7x2_cut (
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  tb_mult_csa_check #(
      .A_W(8),
      .B_W(8),
      .OUT_W(16),
      .EXHAUSTIVE(1'b1)
  ) u_check_8x8 (
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  tb_mult_csa_check #(
      .A_W(16),
      .B_W(14),
      .OUT_W(30),
      .RANDOM(200_000)
  ) u_check_fit (
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  tb_mult_csa_check #(
      .A_W(13),
      .B_W(16),
      .OUT_W(30),
      .RANDOM(200_000)
  ) u_check_transform (
      .start_i (start),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  tb_mult_csa_check #(
      .A_W(16),
      .B_W(16),
      .OUT_W(32),
      .RANDOM(200_000)
  ) u_check_16x16 (
      .start_i (start),
      .done_o  (done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  // RESULT
  initial begin
    int unsigned total_errors;
    int unsigned total_checks;

    start = 1'b0;
    #1 start = 1'b1;
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int unsigned index = 0; index < CHECKERS; index++) begin
      total_errors += errors[index];
      total_checks += checks[index];
    end
    $display("%0d products checked, %0d wrong", total_checks, total_errors);
    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", total_errors);
    end
  end

endmodule
