module tb_ctl_scan;

  logic clk = 0;
  initial forever #1302 clk = ~clk;

  bit small_done;
  bit large_done;
  int small_errors;
  int large_errors;

  scan_bench #(
      .S(32),
      .CD_MAX(12000),
      .READY_MIN(146),
      .READY_MAX(158),
      .RATE_SQUARED(1.0)
  ) u_small (
      .clk(clk),
      .done(small_done),
      .errors(small_errors)
  );

  scan_bench #(
      .S(128),
      .CD_MAX(5000),
      .READY_MIN(530),
      .READY_MAX(542),
      .RATE_SQUARED(16.0)
  ) u_large (
      .clk(clk),
      .done(large_done),
      .errors(large_errors)
  );

  initial begin
    wait (small_done && large_done);
    if (small_errors == 0 && large_errors == 0) $display("PASS ctl_scan: both builds");
    else $display("FAIL ctl_scan: %0d errors at S = 32, %0d at S = 128", small_errors, large_errors);
    $finish;
  end

endmodule
