// Comparison of one multiplier width against the product of the simulator.
module tb_mult_csa_check #(
    parameter int unsigned A_W        = 8,
    parameter int unsigned B_W        = 8,
    parameter int unsigned OUT_W      = A_W + B_W,
    parameter bit          EXHAUSTIVE = 1'b0,       // every pair of operands
    parameter int unsigned RANDOM     = 0           // random triples after the fixed ones
) (
    input  logic        start_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned ADDENDS = 4;  // addends per pair in the exhaustive sweep

  logic signed [  A_W-1:0] a;
  logic signed [  B_W-1:0] b;
  logic        [OUT_W-1:0] addend;
  logic        [OUT_W-1:0] sum;
  logic        [OUT_W-1:0] carry;

  tt_mult_csa #(
      .A_W  (A_W),
      .B_W  (B_W),
      .OUT_W(OUT_W)
  ) u_dut (
      .a_i     (a),
      .b_i     (b),
      .addend_i(addend),
      .sum_o   (sum),
      .carry_o (carry)
  );

  // REFERENCE
  // The expected value is the simulator's own signed product in 64 bits, cut to OUT_W.
  task automatic check(input logic signed [A_W-1:0] a_value, input logic signed [B_W-1:0] b_value,
                       input logic [OUT_W-1:0] addend_value);
    logic signed [63:0] product;
    logic [OUT_W-1:0] expected;
    logic [OUT_W-1:0] got;

    a = a_value;
    b = b_value;
    addend = addend_value;
    #1;
    product = 64'(a_value) * 64'(b_value);
    expected = OUT_W'(product + 64'(addend_value));
    got = sum + carry;
    checks_o++;
    if (got !== expected) begin
      errors_o++;
      if (errors_o <= 10) begin
        $error("%0dx%0d to %0d bits: %0d * %0d + %h gave %h + %h = %h, expected %h", A_W, B_W,
               OUT_W, a_value, b_value, addend_value, sum, carry, got, expected);
      end
    end
  endtask

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Extreme operands, each crossed with every other
  function automatic logic [63:0] corner(int unsigned index, int unsigned width);
    case (index)
      0: return 64'(0);
      1: return 64'(1);
      2: return {64{1'b1}};
      3: return 64'((64'(1) << (width - 1)) - 1);
      4: return -(64'(1) << (width - 1));
      5: return 64'(64'h5555_5555_5555_5555);
      default: return 64'(64'haaaa_aaaa_aaaa_aaaa);
    endcase
  endfunction

  localparam int unsigned CORNERS = 7;

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    checks_o = 0;
    a        = '0;
    b        = '0;
    addend   = '0;
    wait (start_i);

    for (int unsigned i = 0; i < CORNERS; i++) begin
      for (int unsigned j = 0; j < CORNERS; j++) begin
        for (int unsigned k = 0; k < CORNERS; k++) begin
          check(A_W'(corner(i, A_W)), B_W'(corner(j, B_W)), OUT_W'(corner(k, OUT_W)));
        end
      end
    end

    if (EXHAUSTIVE) begin
      for (longint unsigned a_index = 0; a_index < (longint'(1) << A_W); a_index++) begin
        for (longint unsigned b_index = 0; b_index < (longint'(1) << B_W); b_index++) begin
          for (int unsigned k = 0; k < ADDENDS; k++) begin
            check(A_W'(a_index), B_W'(b_index), k == 0 ? '0 : k == 1 ? '1 : OUT_W'(random_word()));
          end
        end
      end
    end

    repeat (RANDOM) begin
      check(A_W'(random_word()), B_W'(random_word()), OUT_W'(random_word()));
    end

    done_o = 1'b1;
  end

endmodule
