// Random push and pop on one FIFO against a queue model, with a reset in mid-traffic.
module tb_fifo_check #(
    parameter int unsigned DEPTH = 4
) (
    input  logic        clk_i,
    input  logic        enable_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned PhaseCycles = 1500;

  typedef struct packed {
    logic [11:0] tag;
    logic [3:0]  kind;
  } word_t;

  logic                              rst_n;
  logic                              push_valid;
  logic                              push_ready;
  word_t                             push_data;
  logic                              pop_valid;
  logic                              pop_ready;
  word_t                             pop_data;
  logic        [$clog2(DEPTH+1)-1:0] count;
  word_t                             model_q    [$];
  int unsigned                       pops;

  tt_fifo #(
      .T    (word_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  task automatic check_outputs();
    if (int'(count) != model_q.size()) begin
      $error("depth %0d: count %0d, expected %0d", DEPTH, count, model_q.size());
      errors_o++;
    end
    if (push_ready != (model_q.size() < DEPTH) || pop_valid != (model_q.size() > 0)) begin
      $error("depth %0d: ready %b valid %b with %0d words", DEPTH, push_ready, pop_valid,
             model_q.size());
      errors_o++;
    end
    if (pop_valid && model_q.size() > 0 && pop_data != model_q[0]) begin
      $error("depth %0d: popped %h, expected %h", DEPTH, pop_data, model_q[0]);
      errors_o++;
    end
  endtask

  // Inputs change at the falling edge. The outputs depend on state only, so the
  // transfers of the next rising edge are known here.
  task automatic run_phase(int unsigned push_percent, int unsigned pop_percent);
    repeat (PhaseCycles) begin
      @(negedge clk_i);
      check_outputs();
      push_valid = $urandom_range(99) < push_percent;
      push_data  = word_t'(16'($urandom()));
      pop_ready  = $urandom_range(99) < pop_percent;
      if (pop_valid && pop_ready) begin
        void'(model_q.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model_q.push_back(push_data);
      end
    end
  endtask

  task automatic apply_reset();
    @(negedge clk_i);
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    model_q.delete();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    pops = 0;
    // The flops start random, so the reset must fall to act on them.
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    push_valid = 1'b0;
    push_data  = '0;
    pop_ready  = 1'b0;
    @(posedge clk_i);
    if (enable_i) begin
      apply_reset();
      run_phase(90, 20);
      run_phase(20, 90);
      run_phase(60, 60);
      apply_reset();
      run_phase(100, 100);
      run_phase(50, 100);
      run_phase(100, 50);
      @(negedge clk_i);
      check_outputs();
      if (pops < PhaseCycles) begin
        $error("depth %0d: only %0d words popped", DEPTH, pops);
        errors_o++;
      end
    end
    done_o = 1'b1;
  end

endmodule
