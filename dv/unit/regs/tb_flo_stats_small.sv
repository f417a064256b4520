module tb_flo_stats_small;

  tb_flo_stats #(
      .MOD_PORTS(2),
      .CENTERS  (4),
      .MODULES  (2),
      .CLASSES  (3),
      .CYCLES   (20000),
      .NAME     ("tb_flo_stats_small")
  ) tb ();

endmodule
