// Signed multiplier that leaves the product plus an addend in carry-save form.
module tt_mult_csa #(
    parameter int unsigned A_W   = 16,
    parameter int unsigned B_W   = 16,
    parameter int unsigned OUT_W = A_W + B_W
) (
    input  logic signed [  A_W-1:0] a_i,
    input  logic signed [  B_W-1:0] b_i,       // Booth-recoded, best the earlier operand
    input  logic        [OUT_W-1:0] addend_i,
    output logic        [OUT_W-1:0] sum_o,     // sum_o + carry_o = a_i * b_i + addend_i
    output logic        [OUT_W-1:0] carry_o
);

  localparam int unsigned DIGITS = (B_W + 1) / 2;  // radix-4 digits of b_i
  localparam int unsigned ROWS = DIGITS + 2;  // digit rows, negation bits and the addend
  localparam int unsigned LEVELS = tree_levels(ROWS);

  typedef logic [OUT_W-1:0] row_t;
  typedef logic signed [A_W:0] multiple_t;  // a_i or 2 * a_i

  // Each level adds every group of three rows into two and passes the rest on.
  function automatic int unsigned rows_after(int unsigned rows);
    return rows - rows / 3;
  endfunction

  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned levels = 0;
    for (int unsigned count = rows; count > 2; count = rows_after(count)) begin
      levels++;
    end
    return levels;
  endfunction

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count = ROWS;
    for (int unsigned step = 0; step < level; step++) begin
      count = rows_after(count);
    end
    return count;
  endfunction

  // BOOTH ROWS
  // A negative digit takes the complement of its multiple, and the +1 that completes the negation
  // goes into a row of its own at the digit's lowest bit, where no other negation bit lies.
  logic [2*DIGITS:0] b_window;  // b_i sign-extended to whole digits, with a zero below bit 0
  row_t              rows                                                                    [ROWS];

  assign b_window = {(2 * DIGITS)'(b_i), 1'b0};

  always_comb begin
    rows[DIGITS] = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      logic      [2:0] code;
      logic            one;
      logic            two;
      logic            negative;
      multiple_t       multiple;

      code     = b_window[2*digit+:3];
      one      = code[1] ^ code[0];
      two      = code == 3'b011 || code == 3'b100;
      negative = code[2];
      multiple = '0;
      if (one) multiple = (A_W + 1)'(a_i);
      if (two) multiple = {a_i, 1'b0};
      if (negative) multiple = ~multiple;

      rows[digit] = row_t'(OUT_W'(multiple)) << (2 * digit);
      rows[DIGITS] |= row_t'(negative) << (2 * digit);
    end
    rows[DIGITS+1] = addend_i;
  end

  // CARRY-SAVE TREE
  row_t tree[LEVELS+1][ROWS];

  always_comb begin
    tree[0] = rows;
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        tree[level][row] = '0;
      end
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned group = 0; group < rows_at(level) / 3; group++) begin
        row_t x;
        row_t y;
        row_t z;

        x = tree[level][3*group];
        y = tree[level][3*group+1];
        z = tree[level][3*group+2];
        tree[level+1][2*group] = x ^ y ^ z;
        tree[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (int unsigned rest = 3 * (rows_at(level) / 3); rest < rows_at(level); rest++) begin
        tree[level+1][rest-rows_at(level)/3] = tree[level][rest];
      end
    end
  end

  assign sum_o   = tree[LEVELS][0];
  assign carry_o = tree[LEVELS][1];

endmodule
