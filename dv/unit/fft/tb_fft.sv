module tb_fft;

  localparam string NAME = "fft";
  localparam int DRIVERS = 6;

  `include "fft_bench.svh"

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

  // the equalizer engine of the small build, which counts the last stage of its kept outputs only
  fft_driver #(
      .NPTS(64),
      .INVERSE(1),
      .NAME("fft64_inv_keep"),
      .KEEP_FIRST(16),
      .KEEP_COUNT(32)
  ) u_fft64_inv_keep (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[4]),
      .errors(errors[4])
  );

  // the size of the routed engine of the layout flow
  fft_driver #(
      .NPTS(8),
      .INVERSE(0),
      .NAME("fft8_fwd")
  ) u_fft8_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(done[5]),
      .errors(errors[5])
  );

  initial reset_and_check();

endmodule
