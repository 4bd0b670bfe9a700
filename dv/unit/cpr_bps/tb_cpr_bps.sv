module tb_cpr_bps;
  cpr_bench #(
      .S(32),
      .CASES(4)
  ) bench ();
endmodule
