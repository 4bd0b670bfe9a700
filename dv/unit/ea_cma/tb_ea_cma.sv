module tb_ea_cma;

  localparam integer MAX_BLOCKS = 8192;
  `include "ea_bench.svh"

  localparam integer WINDOW = 256;
  localparam real COST_BOUND = 0.02;
  localparam real POWER_TOL = 0.05;
  localparam integer CONV_QUIET = 64;

  real cost[0:MAX_BLOCKS-1];
  real power[0:MAX_BLOCKS-1];
  integer out_count = 0;
  integer sat_count = 0;
  integer conv_early = 0;
  integer conv_first = -1;

  // per-block CMA cost and power of the equalizer output
  always @(posedge clk) begin
    if (rst_n && eq_valid) begin
      real c;
      real p;
      c = 0.0;
      p = 0.0;
      for (int i = 0; i < 2 * S; i++) begin
        real m;
        m = symbol_power(i);
        c += (m - 1.0) ** 2;
        p += m;
      end
      cost[out_count]  = c / (2 * S);
      power[out_count] = p / (2 * S);
      out_count++;
    end
    if (rst_n && ea_sat) sat_count++;
    if (rst_n && ea_conv && out_count < CONV_QUIET) conv_early++;
    if (rst_n && ea_conv && conv_first < 0) conv_first = out_count;
  end

  initial begin
    string dir;
    integer fd;
    integer blocks;
    integer mu_shift;
    real model_first;
    real model_last;
    real c_first;
    real c_last;
    real p_last;
    bit ok;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/model.txt"}, "r");
    if ($fscanf(fd, "%d %d %f %f", blocks, mu_shift, model_first, model_last) != 4)
      $fatal(1, "bad model.txt");
    $fclose(fd);
    read_spectra(dir, blocks);
    cfg_mu = mu_shift[4:0];
    cfg_mu_dd = mu_shift[4:0];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < blocks; n++) send_block(n);
    cd_valid <= 1'b0;
    repeat (80) @(posedge clk);

    c_first = 0.0;
    for (int n = 0; n < 64; n++) c_first += cost[n] / 64;
    c_last = 0.0;
    p_last = 0.0;
    for (int n = out_count - WINDOW; n < out_count; n++) begin
      c_last += cost[n] / WINDOW;
      p_last += power[n] / WINDOW;
    end

    $display("blocks %0d, mu 2^-%0d", out_count, mu_shift);
    $display(
        "CMA cost: first 64 blocks %.4f (model %.4f), last %0d blocks %.4f (model %.4f, bound %.3f)",
        c_first, model_first, WINDOW, c_last, model_last, COST_BOUND);
    $display("output power over the last %0d blocks %.4f (1 +- %.2f)", WINDOW, p_last, POWER_TOL);
    $display(
        "ea_conv first high after %0d blocks, high in the first %0d blocks %0d times, at the end %0b",
        conv_first, CONV_QUIET, conv_early, ea_conv);
    $display("ea_sat pulses %0d", sat_count);

    ok = 1;
    if (out_count != blocks) begin
      $display("error: %0d output blocks for %0d input blocks", out_count, blocks);
      ok = 0;
    end
    if (!(c_last < COST_BOUND)) ok = 0;
    if (p_last < 1.0 - POWER_TOL || p_last > 1.0 + POWER_TOL) ok = 0;
    if (conv_early != 0 || !ea_conv) ok = 0;
    if (ea_singular) ok = 0;
    if (ok) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
