// Random valid and ready on the stream slice, with a throughput check at full rate.
module tb_axis_check (
    input  logic        clk_i,
    input  logic        enable_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned RateCycles = 500;

  typedef struct packed {
    logic [63:0] data;
    logic        last;
  } beat_t;

  logic        rst_n;
  logic        s_valid;
  logic        s_ready;
  beat_t       s_data;
  logic        m_valid;
  logic        m_ready;
  beat_t       m_data;
  beat_t       model_q      [$];
  int unsigned beats_out;
  logic        source_taken;

  tt_axis_slice #(
      .T(beat_t)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .s_valid_i(s_valid),
      .s_ready_o(s_ready),
      .s_data_i (s_data),
      .m_valid_o(m_valid),
      .m_ready_i(m_ready),
      .m_data_o (m_data)
  );

  function automatic beat_t random_beat();
    return '{data: {$urandom(), $urandom()}, last: 1'($urandom())};
  endfunction

  // The source keeps a beat until it is taken, as the protocol requires.
  task automatic run_phase(int unsigned valid_percent, int unsigned ready_percent,
                           int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      if (m_valid && (model_q.size() == 0 || m_data != model_q[0])) begin
        $error("beat %h, expected %h", m_data, model_q.size() > 0 ? model_q[0] : '0);
        errors_o++;
      end
      if (model_q.size() > 2) begin
        $error("%0d beats inside the slice", model_q.size());
        errors_o++;
      end
      if (!s_valid || source_taken) begin
        s_valid = $urandom_range(99) < valid_percent;
        s_data  = random_beat();
      end
      m_ready = $urandom_range(99) < ready_percent;
      if (m_valid && m_ready) begin
        void'(model_q.pop_front());
        beats_out++;
      end
      source_taken = s_valid && s_ready;
      if (source_taken) begin
        model_q.push_back(s_data);
      end
    end
  endtask

  initial begin
    int unsigned beats_before;

    done_o = 1'b0;
    errors_o = 0;
    beats_out = 0;
    source_taken = 1'b0;
    // The flops start random, so the reset must fall to act on them.
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    s_valid = 1'b0;
    s_data  = '0;
    m_ready = 1'b0;
    @(posedge clk_i);
    if (enable_i) begin
      repeat (3) @(negedge clk_i);
      rst_n = 1'b1;
      run_phase(50, 50, PhaseCycles);
      run_phase(90, 30, PhaseCycles);
      run_phase(30, 90, PhaseCycles);
      run_phase(100, 0, 20);

      // Full rate: one beat a cycle once the slice has drained its backlog.
      run_phase(100, 100, 4);
      beats_before = beats_out;
      run_phase(100, 100, RateCycles);
      if (beats_out - beats_before != RateCycles) begin
        $error("%0d beats in %0d cycles at full rate", beats_out - beats_before, RateCycles);
        errors_o++;
      end
      run_phase(0, 100, 10);
      if (model_q.size() != 0 || m_valid) begin
        $error("slice not empty after draining");
        errors_o++;
      end
    end
    done_o = 1'b1;
  end

endmodule
