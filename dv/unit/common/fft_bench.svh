  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  wire [DRIVERS-1:0] done;
  int errors[DRIVERS];

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // watchdog
  always @(posedge clk) begin
    if (cycle > 20000) begin
      $display("FAIL %s: watchdog expired", NAME);
      $finish;
    end
  end

  task automatic reset_and_check();
    int total;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // reset in mid-cycle while blocks are in flight
    repeat (12) @(negedge clk);
    #0.4 rst_n = 1'b0;
    repeat (2) @(posedge clk);

    // release between edges, so that the drivers offer a block on the first clock
    #0.2 rst_n = 1'b1;

    wait (&done);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (total == 0) $display("PASS %s: latency, valid, reset and sat checks", NAME);
    else $display("FAIL %s: %0d errors", NAME, total);
    $finish;
  endtask
