module tb_l7s32e8;
  tb_top #(
      .LAYERS(7),
      .SEGS_PER_LINK(32),
      .EVENTS(8)
  ) tb ();
endmodule
