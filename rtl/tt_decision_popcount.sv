// Three-stage population count over several bit vectors of equal width.
module tt_decision_popcount #(
    parameter int unsigned WIDTH = 196,
    parameter int unsigned COUNTS = 1,
    localparam int unsigned CountWidth = $clog2(WIDTH + 1)
) (
    input  logic                              clk_i,
    input  logic [COUNTS-1:0][     WIDTH-1:0] bits_i,
    output logic [COUNTS-1:0][CountWidth-1:0] count_o
);

  localparam int unsigned FirstGroups = (WIDTH + 7) / 8;
  localparam int unsigned SecondGroups = (FirstGroups + 7) / 8;

  logic [COUNTS-1:0][FirstGroups-1:0][3:0] first_d;
  logic [COUNTS-1:0][FirstGroups-1:0][3:0] first_q;
  logic [COUNTS-1:0][SecondGroups-1:0][6:0] second_d;
  logic [COUNTS-1:0][SecondGroups-1:0][6:0] second_q;
  logic [COUNTS-1:0][CountWidth-1:0] total_d;

  // BYTES
  always_comb begin
    for (int unsigned c = 0; c < COUNTS; c++) begin
      for (int unsigned g = 0; g < FirstGroups; g++) begin
        first_d[c][g] = '0;
        for (int unsigned i = 0; i < 8; i++) begin
          if (8 * g + i < WIDTH) first_d[c][g] += 4'(bits_i[c][8*g+i]);
        end
      end
    end
  end

  // GROUPS OF BYTES
  always_comb begin
    for (int unsigned c = 0; c < COUNTS; c++) begin
      for (int unsigned g = 0; g < SecondGroups; g++) begin
        second_d[c][g] = '0;
        for (int unsigned i = 0; i < 8; i++) begin
          if (8 * g + i < FirstGroups) second_d[c][g] += 7'(first_q[c][8*g+i]);
        end
      end
    end
  end

  // TOTAL
  always_comb begin
    for (int unsigned c = 0; c < COUNTS; c++) begin
      total_d[c] = '0;
      for (int unsigned g = 0; g < SecondGroups; g++) begin
        total_d[c] += CountWidth'(second_q[c][g]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    first_q  <= first_d;
    second_q <= second_d;
    count_o  <= total_d;
  end

endmodule
