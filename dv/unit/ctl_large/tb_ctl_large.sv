module tb_ctl_large;

  tb_ctl #(
      .S(128),
      .LOG2_S(7),
      .CD_MAX(5000),
      .SLOPE_LIMIT(2000)
  ) u_bench ();

endmodule
