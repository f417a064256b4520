module tb_flo_im_disp_odd;

  tb_flo_im_disp #(
      .MOD_PORTS(3),
      .CENTERS  (3),
      .MODULES  (3),
      .CLASSES  (3)
  ) u_tb ();

endmodule
