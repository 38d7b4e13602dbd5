module tb_l4s32e8;
  tb_top #(
      .LAYERS(4),
      .SEGS_PER_LINK(32),
      .EVENTS(8)
  ) tb ();
endmodule
