module tb_fft_large;

  localparam string NAME = "fft_large";
  localparam int DRIVERS = 2;

  `include "fft_bench.svh"

  fft_driver #(
      .NPTS(256),
      .INVERSE(1),
      .NAME("fft256_inv")
  ) u_fft256_inv (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[0]),
      .errors(errors[0])
  );

  fft_driver #(
      .NPTS(512),
      .INVERSE(0),
      .NAME("fft512_fwd")
  ) u_fft512_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[1]),
      .errors(errors[1])
  );

  initial reset_and_check();

endmodule
