module tb_xlat_l4s32e8;
  tb_xlat #(
      .LAYERS(4),
      .SEGS_PER_LINK(32),
      .EVENTS(8)
  ) tb ();
endmodule
