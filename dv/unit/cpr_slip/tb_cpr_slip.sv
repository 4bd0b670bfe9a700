module tb_cpr_slip;
  cpr_bench #(
      .S(32),
      .CASES(6)
  ) bench ();
endmodule
