module tb_cpr_bps;
  cpr_bench #(
      .S(32),
      .CASES(5)
  ) bench ();
endmodule
