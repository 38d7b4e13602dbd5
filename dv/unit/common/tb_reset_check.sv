// Asynchronous assertion and counted release of one reset synchronizer.
module tb_reset_check #(
    parameter int unsigned STAGES = 2
) (
    input  logic        clk_i,
    input  logic        enable_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned Trials = 20;

  logic rst_n;
  logic rst_sync_n;

  tt_reset_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    int unsigned edges;

    done_o = 1'b0;
    errors_o = 0;
    // The flops start random, so the reset must fall to act on them.
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    @(posedge clk_i);
    if (enable_i) begin
      repeat (Trials) begin
        // Release between edges, then count edges until the output follows.
        #0.3 rst_n = 1'b1;
        edges = 0;
        while (!rst_sync_n && edges <= STAGES) begin
          @(posedge clk_i);
          #0.1 edges++;
        end
        if (edges != STAGES) begin
          $error("%0d stages: released after %0d edges", STAGES, edges);
          errors_o++;
        end
        repeat ($urandom_range(4)) @(posedge clk_i);

        // Assertion between edges acts at once.
        #0.7 rst_n = 1'b0;
        #0.1;
        if (rst_sync_n) begin
          $error("%0d stages: output still released during reset", STAGES);
          errors_o++;
        end
        repeat ($urandom_range(3)) @(posedge clk_i);
      end
    end
    done_o = 1'b1;
  end

endmodule
