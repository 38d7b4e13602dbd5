module tb_l8s128e32;
  tb_top #(
      .LAYERS(8),
      .SEGS_PER_LINK(128),
      .EVENTS(32)
  ) tb ();
endmodule
