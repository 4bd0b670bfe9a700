module tb_cpr_bps;
  cpr_bench #(
      .S(32),
      .CASES(6)
  ) bench ();
endmodule
