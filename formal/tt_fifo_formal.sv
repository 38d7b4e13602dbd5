// Formal harness of tt_fifo that follows one tracked word from its push to its pop.
module tt_fifo_formal #(
    parameter int unsigned DEPTH  = 3,
    parameter int unsigned DATA_W = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_valid_i,
    input logic [DATA_W-1:0] push_data_i,
    input logic              pop_ready_i,
    input logic [       3:0] tracked_index_i  // which push is followed, held for the whole run
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic                  push_ready;
  logic                  pop_valid;
  logic [    DATA_W-1:0] pop_data;
  logic [CountWidth-1:0] count;

  tt_fifo #(
      .T    (logic [DATA_W-1:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // SCOREBOARD
  // Pushes and pops are numbered modulo 16. DEPTH is well below 16, so the number of the tracked
  // word cannot come round again while the word is occupancy.
  logic              push;
  logic              pop;
  logic [       3:0] push_number_q;
  logic [       3:0] pop_number_q;
  logic              tracked_inside_q;
  logic [DATA_W-1:0] tracked_data_q;
  logic              tracked_push;
  logic              tracked_pop;
  logic [       3:0] occupancy;

  assign push = push_valid_i && push_ready;
  assign pop = pop_valid && pop_ready_i;
  assign tracked_push = push && push_number_q == tracked_index_i;
  assign tracked_pop = pop && pop_number_q == tracked_index_i;
  assign occupancy = push_number_q - pop_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_number_q    <= '0;
      pop_number_q     <= '0;
      tracked_inside_q <= 1'b0;
      tracked_data_q   <= '0;
    end else begin
      if (push) begin
        push_number_q <= push_number_q + 1'b1;
      end
      if (pop) begin
        pop_number_q <= pop_number_q + 1'b1;
      end
      if (tracked_push) begin
        tracked_inside_q <= 1'b1;
        tracked_data_q   <= push_data_i;
      end else if (tracked_pop) begin
        tracked_inside_q <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  /* verilator lint_off PROCASSINIT */  // the initial value marks the first cycle of the proof
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    if (past_valid_q) begin
      assume (tracked_index_i == $past(tracked_index_i));
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Occupancy equals pushes minus pops, never above DEPTH
      assert (4'(count) == occupancy);
      assert (int'(count) <= int'(DEPTH));
      assert (push_ready == (int'(count) != int'(DEPTH)));
      assert (pop_valid == (count != '0));

      // The tracked word leaves at its own number, with its own data
      if (tracked_pop) begin
        assert (tracked_inside_q);
        assert (pop_data == tracked_data_q);
      end

      // A word occupancy is never lost
      if (tracked_inside_q) begin
        assert (pop_valid);
        assert (4'(tracked_index_i - pop_number_q) < occupancy);
      end
    end
  end

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (4'(count) == occupancy)
  else $error("occupancy differs from pushes minus pops");

  assert property (tracked_pop |-> tracked_inside_q && pop_data == tracked_data_q)
  else $error("tracked word popped out of order or changed");

  assert property (tracked_inside_q |-> pop_valid)
  else $error("tracked word occupancy while the output is empty");

  assert property (pop_valid && !pop_ready_i |=> pop_valid && $stable(pop_data))
  else $error("output changed while waiting");
`endif

endmodule
