// AXI4-Stream register slice that registers both valid and ready at full throughput.
module tt_axis_slice #(
    parameter type T = logic [63:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic s_valid_i,
    output logic s_ready_o,
    input  T     s_data_i,

    output logic m_valid_o,
    input  logic m_ready_i,
    output T     m_data_o
);

  logic output_valid_q;
  T     output_data_q;
  logic skid_valid_q;
  T     skid_data_q;
  logic output_load;

  // The skid register takes the beat that arrives while the output stalls,
  // which lets ready come from a flop without losing a cycle.
  assign s_ready_o   = !skid_valid_q;
  assign m_valid_o   = output_valid_q;
  assign m_data_o    = output_data_q;
  assign output_load = m_ready_i || !output_valid_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_valid_q <= 1'b0;
      skid_valid_q   <= 1'b0;
    end else if (output_load) begin
      output_valid_q <= skid_valid_q || s_valid_i;
      skid_valid_q   <= 1'b0;
    end else if (s_valid_i && s_ready_o) begin
      skid_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (output_load) begin
      output_data_q <= skid_valid_q ? skid_data_q : s_data_i;
    end else if (s_valid_i && s_ready_o) begin
      skid_data_q <= s_data_i;
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (s_valid_i && !s_ready_o |=> s_valid_i)
  else $error("input valid dropped before ready");

  assert property (s_valid_i && !s_ready_o |=> $stable(s_data_i))
  else $error("input data changed while waiting");

  assert property (m_valid_o && !m_ready_i |=> m_valid_o)
  else $error("output valid dropped before ready");

  assert property (m_valid_o && !m_ready_i |=> $stable(m_data_o))
  else $error("output data changed while waiting");

  assert property (skid_valid_q |-> output_valid_q)
  else $error("skid register holds a beat ahead of the output");

endmodule
