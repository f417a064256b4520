module tb_flo_regs_small;

  tb_flo_regs #(
      .MOD_PORTS  (2),
      .CENTERS    (4),
      .MODULES    (2),
      .CLASSES    (3),
      .GROUPS     (16),
      .ERR_SOURCES(3),
      .NAME       ("tb_flo_regs_small")
  ) tb ();

endmodule
