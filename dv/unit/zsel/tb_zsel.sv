// Testbench of the z-channel selector at four, six and eight layers, one build per run.
module tb_zsel;
  import tt_pkg::*;

  localparam tt_build_t Build4 = '{
      layers: 4,
      channels: 3,
      segs_per_link: 16,
      events: 4,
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
  logic  enable_l4;
  logic  enable_l6;
  logic  enable_l8;

  initial begin
    if (!$value$plusargs("build=%s", build_name)) build_name = "l6";
    enable_l4 = build_name == "l4";
    enable_l6 = build_name == "l6";
    enable_l8 = build_name == "l8";
    if (!(build_name inside {"l4", "l6", "l8"})) begin
      $fatal(1, "unknown build %s", build_name);
    end
  end

  tb_zsel_env #(
      .BUILD(Build4),
      .LAYER(1)
  ) u_l4 (
      .enable_i(enable_l4)
  );

  tb_zsel_env #(
      .BUILD(TT_BUILD_DEFAULT),
      .LAYER(2)
  ) u_l6 (
      .enable_i(enable_l6)
  );

  tb_zsel_env #(
      .BUILD(Build8),
      .LAYER(7)
  ) u_l8 (
      .enable_i(enable_l8)
  );

endmodule
