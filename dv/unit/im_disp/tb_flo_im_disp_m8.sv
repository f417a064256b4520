module tb_flo_im_disp_m8;

  tb_flo_im_disp #(
      .MOD_PORTS(8),
      .CENTERS  (8),
      .MODULES  (8)
  ) u_tb ();

endmodule
