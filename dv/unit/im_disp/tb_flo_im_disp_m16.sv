module tb_flo_im_disp_m16;

  tb_flo_im_disp #(
      .MOD_PORTS(8),
      .CENTERS  (16),
      .MODULES  (8)
  ) u_tb ();

endmodule
