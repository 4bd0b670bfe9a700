module build_pair_verdict #(
    parameter string NAME = "",
    parameter string ITEMS = "words",
    parameter longint LIMIT = 10000000
) (
    input logic large_done,
    input logic small_done,
    input int large_errors,
    input int small_errors,
    input int large_checks,
    input int small_checks
);

  initial begin
    wait (large_done && small_done);
    if (large_errors == 0 && small_errors == 0 && large_checks > 0 && small_checks > 0)
      $display("PASS %s: %0d %s at 128 lanes, %0d at 32 lanes", NAME, large_checks, ITEMS,
               small_checks);
    else
      $display("FAIL %s: %0d of %0d %s wrong at 128 lanes, %0d of %0d at 32 lanes", NAME,
               large_errors, large_checks, ITEMS, small_errors, small_checks);
    $finish;
  end

  initial begin
    #(LIMIT);
    $display("FAIL %s: time limit", NAME);
    $finish;
  end

endmodule
