module tb_cpr_slip;
  cpr_bench #(
      .S(32),
      .CASES(3)
  ) bench ();
endmodule
