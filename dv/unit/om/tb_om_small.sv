module tb_om_small;

  tb_om #(
      .MOD_PORTS   (2),
      .CENTERS     (3),
      .MODULES     (4),
      .CLASSES     (2),
      .MODULE_INDEX(1)
  ) tb ();

endmodule
