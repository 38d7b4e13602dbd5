// Formal harness of tt_axis_slice that checks the stream rules and follows one tracked beat.
module tt_axis_slice_formal #(
    parameter int unsigned DATA_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s_valid_i,
    input logic [DATA_W-1:0] s_data_i,
    input logic m_ready_i,
    input logic [3:0] tracked_index_i  // which input beat is followed, held for the whole run
);

  logic              s_ready;
  logic              m_valid;
  logic [DATA_W-1:0] m_data;

  tt_axis_slice #(
      .T(logic [DATA_W-1:0])
  ) u_slice (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready),
      .s_data_i (s_data_i),
      .m_valid_o(m_valid),
      .m_ready_i(m_ready_i),
      .m_data_o (m_data)
  );

  // SCOREBOARD
  logic              beat_in;
  logic              beat_out;
  logic [       3:0] in_number_q;
  logic [       3:0] out_number_q;
  logic              tracked_inside_q;
  logic [DATA_W-1:0] tracked_data_q;
  logic              tracked_in;
  logic              tracked_out;
  logic [       3:0] occupancy;

  assign beat_in = s_valid_i && s_ready;
  assign beat_out = m_valid && m_ready_i;
  assign tracked_in = beat_in && in_number_q == tracked_index_i;
  assign tracked_out = beat_out && out_number_q == tracked_index_i;
  assign occupancy = in_number_q - out_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_number_q      <= '0;
      out_number_q     <= '0;
      tracked_inside_q <= 1'b0;
      tracked_data_q   <= '0;
    end else begin
      if (beat_in) begin
        in_number_q <= in_number_q + 1'b1;
      end
      if (beat_out) begin
        out_number_q <= out_number_q + 1'b1;
      end
      if (tracked_in) begin
        tracked_inside_q <= 1'b1;
        tracked_data_q   <= s_data_i;
      end else if (tracked_out) begin
        tracked_inside_q <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // The source keeps to the stream rules: valid and data hold until the beat is taken.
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
      if ($past(rst_ni) && rst_ni && $past(s_valid_i && !s_ready)) begin
        assume (s_valid_i);
        assume (s_data_i == $past(s_data_i));
      end
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // At most two beats occupancy, and ready is high whenever the skid register is free
      assert (occupancy <= 4'd2);
      assert (m_valid == (occupancy != '0));
      assert (s_ready == (occupancy != 4'd2));

      // Output follows the stream rules
      if (past_valid_q && $past(rst_ni) && $past(m_valid && !m_ready_i)) begin
        assert (m_valid);
        assert (m_data == $past(m_data));
      end

      // The tracked beat leaves at its own number, with its own data
      if (tracked_out) begin
        assert (tracked_inside_q);
        assert (m_data == tracked_data_q);
      end
      if (tracked_inside_q) begin
        assert (m_valid);
      end
    end
  end

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (occupancy <= 4'd2 && m_valid == (occupancy != '0))
  else $error("beats occupancy the slice out of range");

  assert property (m_valid && !m_ready_i |=> m_valid && $stable(m_data))
  else $error("output valid or data changed while waiting");

  assert property (tracked_out |-> tracked_inside_q && m_data == tracked_data_q)
  else $error("tracked beat left out of order or changed");

  assert property (tracked_inside_q |-> m_valid)
  else $error("tracked beat occupancy while the output is empty");
`endif

endmodule
