module tb_cpr_slip;
  cpr_bench #(
      .S(32),
      .CASES(5)
  ) bench ();
endmodule
