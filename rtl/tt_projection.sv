// Projection of one segment to the common plane.
module tt_projection
  import tt_pkg::*;
#(
    parameter type T = logic  // carried with the segment, unchanged
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Segment and the constants of its layer
    input  logic                          seg_valid_i,
    input  logic signed [   PROJ_Y_W-1:0] seg_y_i,
    input  logic signed [PROJ_DEFL_W-1:0] seg_defl_i,
    input  T                              seg_tag_i,
    input  logic signed [    CONST_W-1:0] yproj_c_i,
    input  logic signed [    CONST_W-1:0] alpha_c_i,
    // Projected segment, two cycles later
    output logic                          proj_valid_o,
    output logic signed [    YPROJ_W-1:0] proj_yproj_o,
    output logic signed [    ALPHA_W-1:0] proj_alpha_o,
    output T                              proj_tag_o
);

  localparam int unsigned YPROD_W = CONST_W + PROJ_DEFL_W;
  localparam int unsigned APROD_W = CONST_W + PROJ_Y_W;
  localparam int unsigned YSUM_W = YPROJ_W + 1;
  localparam int unsigned ASUM_W = ALPHA_W + 3;
  localparam int YPROJ_MAX = 2 ** (YPROJ_W - 1) - 1;
  localparam int ALPHA_MAX = 2 ** (ALPHA_W - 1) - 1;

  // PRODUCTS
  logic                          sum_valid_q;
  logic signed [   PROJ_Y_W-1:0] sum_y_q;
  logic signed [PROJ_DEFL_W-1:0] sum_defl_q;
  T                              sum_tag_q;
  logic signed [    YPROD_W-1:0] sum_yproj_prod_q;
  logic signed [    APROD_W-1:0] sum_alpha_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= seg_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_y_q          <= seg_y_i;
    sum_defl_q       <= seg_defl_i;
    sum_tag_q        <= seg_tag_i;
    sum_yproj_prod_q <= yproj_c_i * seg_defl_i;
    sum_alpha_prod_q <= alpha_c_i * seg_y_i;
  end

  // ROUND, ADD AND SATURATE
  logic signed [  YPROD_W:0] yproj_round;
  logic signed [  APROD_W:0] alpha_round;
  logic signed [ YSUM_W-1:0] yproj_sum;
  logic signed [ ASUM_W-1:0] alpha_sum;
  logic signed [YPROJ_W-1:0] yproj_sat;
  logic signed [ALPHA_W-1:0] alpha_sat;

  assign yproj_round = YPROD_W'(sum_yproj_prod_q) + (YPROD_W + 1)'(32);
  assign alpha_round = APROD_W'(sum_alpha_prod_q) + (APROD_W + 1)'(2048);
  assign yproj_sum   = YSUM_W'(yproj_round >>> 6) + YSUM_W'(sum_y_q);
  assign alpha_sum   = ASUM_W'(alpha_round >>> 12) + ASUM_W'(sum_defl_q);

  // Local segments never reach the yproj limits, only imports can.
  always_comb begin
    if (yproj_sum > YSUM_W'(YPROJ_MAX)) begin
      yproj_sat = YPROJ_W'(YPROJ_MAX);
    end else if (yproj_sum < -YSUM_W'(YPROJ_MAX + 1)) begin
      yproj_sat = YPROJ_W'(-YPROJ_MAX - 1);
    end else begin
      yproj_sat = yproj_sum[YPROJ_W-1:0];
    end
  end

  always_comb begin
    if (alpha_sum > ASUM_W'(ALPHA_MAX)) begin
      alpha_sat = ALPHA_W'(ALPHA_MAX);
    end else if (alpha_sum < -ASUM_W'(ALPHA_MAX + 1)) begin
      alpha_sat = ALPHA_W'(-ALPHA_MAX - 1);
    end else begin
      alpha_sat = alpha_sum[ALPHA_W-1:0];
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proj_valid_o <= 1'b0;
    end else begin
      proj_valid_o <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    proj_yproj_o <= yproj_sat;
    proj_alpha_o <= alpha_sat;
    proj_tag_o   <= sum_tag_q;
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (seg_valid_i |-> ##2 proj_valid_o)
  else $error("projection: segment lost in the pipeline");

  assert property (!$isunknown(proj_valid_o))
  else $error("projection: unknown valid");

endmodule
