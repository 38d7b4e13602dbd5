module tb_l5s32e8;
  tb_top #(
      .LAYERS(5),
      .SEGS_PER_LINK(32),
      .EVENTS(8)
  ) tb ();
endmodule
