module tb_fft;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // watchdog
  always @(posedge clk) begin
    if (cycle > 20000) begin
      $display("FAIL fft: watchdog expired");
      $finish;
    end
  end

  wire [3:0] done;
  int errors[4];

  fft_driver #(
      .NPTS(64),
      .INVERSE(0),
      .NAME("fft64_fwd")
  ) u_fft64_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[0]),
      .errors(errors[0])
  );

  fft_driver #(
      .NPTS(64),
      .INVERSE(1),
      .NAME("fft64_inv")
  ) u_fft64_inv (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[1]),
      .errors(errors[1])
  );

  fft_driver #(
      .NPTS(128),
      .INVERSE(0),
      .NAME("fft128_fwd")
  ) u_fft128_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[2]),
      .errors(errors[2])
  );

  fft_driver #(
      .NPTS(128),
      .INVERSE(1),
      .NAME("fft128_inv")
  ) u_fft128_inv (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[3]),
      .errors(errors[3])
  );

  initial begin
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
    if (total == 0) $display("PASS fft: latency, valid, reset and sat checks");
    else $display("FAIL fft: %0d errors", total);
    $finish;
  end

endmodule
