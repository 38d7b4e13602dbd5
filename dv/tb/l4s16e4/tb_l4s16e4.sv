module tb_l4s16e4;
  tb_top #(
      .LAYERS(4),
      .SEGS_PER_LINK(16),
      .EVENTS(4)
  ) tb ();
endmodule
