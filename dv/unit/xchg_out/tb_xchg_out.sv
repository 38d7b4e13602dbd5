// Testbench of the exchange collector at four, six and eight layers, one build per run.
module tb_xchg_out;
  import tt_pkg::*;

  // The shipped builds l4s32e8 and large
  localparam tt_build_t Build4 = '{
      layers: 4,
      channels: 3,
      segs_per_link: 32,
      events: 8,
      min_layers: 4
  };
  localparam tt_build_t Build8 = '{
      layers: 8,
      channels: 3,
      segs_per_link: 128,
      events: 32,
      min_layers: 4
  };

  string build_name;
  logic  enable_l4 = 1'b0;
  logic  enable_l6 = 1'b0;
  logic  enable_l8 = 1'b0;

  initial begin
    if (!$value$plusargs("build=%s", build_name)) build_name = "l6";
    if (!(build_name inside {"l4", "l6", "l8"})) $fatal(1, "unknown build %s", build_name);
    enable_l4 = build_name == "l4";
    enable_l6 = build_name == "l6";
    enable_l8 = build_name == "l8";
  end

  tb_xchg_out_env #(.BUILD(Build4)) u_l4 (.enable_i(enable_l4));

  tb_xchg_out_env #(.BUILD(TT_BUILD_DEFAULT)) u_l6 (.enable_i(enable_l6));

  tb_xchg_out_env #(.BUILD(Build8)) u_l8 (.enable_i(enable_l8));

endmodule
