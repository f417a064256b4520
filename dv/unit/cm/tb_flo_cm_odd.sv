module tb_flo_cm_odd;

  tb_flo_cm #(
      .MOD_PORTS(2),
      .CENTERS  (2),
      .MODULES  (3),
      .CLASSES  (3)
  ) tb ();

endmodule
