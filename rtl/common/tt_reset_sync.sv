// Reset synchronizer that asserts asynchronously and releases on the clock.
module tt_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ASSERTIONS
  if (STAGES < 2 || STAGES > 3) begin : gen_stages_check
    $error("tt_reset_sync needs 2 or 3 stages");
  end

  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("reset not asserted with its input");

  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, STAGES - 1))
  else $error("reset released early");

endmodule
