module tb_xlat_l8s32e8;
  tb_xlat #(
      .LAYERS(8),
      .SEGS_PER_LINK(32),
      .EVENTS(8)
  ) tb ();
endmodule
