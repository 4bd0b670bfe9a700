module tb_ea_rde;

  localparam integer MAX_BLOCKS = 4096;
  `include "ea_bench.svh"

  localparam integer WINDOW = 256;
  localparam real COST_BOUND = 0.01;
  localparam real POWER_TOL = 0.05;

  real cost[0:MAX_BLOCKS-1];
  real power[0:MAX_BLOCKS-1];
  integer out_count = 0;
  integer sat_count = 0;

  // per-block distance of |y|^2 from the nearest 16QAM ring, and power
  always @(posedge clk) begin
    if (rst_n && eq_valid) begin
      real c;
      real p;
      c = 0.0;
      p = 0.0;
      for (int i = 0; i < 2 * S; i++) begin
        real m;
        m = symbol_power(i);
        c += (m - (m < 0.6 ? 0.2 : (m < 1.4 ? 1.0 : 1.8))) ** 2;
        p += m;
      end
      cost[out_count]  = c / (2 * S);
      power[out_count] = p / (2 * S);
      out_count++;
    end
    if (rst_n && ea_sat) sat_count++;
  end

  bit conv_cma = 0;

  initial begin
    string dir;
    integer fd;
    integer blocks;
    integer cma_blocks;
    integer mu_shift;
    real model_first;
    real model_last;
    real c_first;
    real c_last;
    real p_last;
    bit ok;

    cfg_format = FMT_QAM16;
    cfg_eq_taps = 6'd32;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/model.txt"}, "r");
    if ($fscanf(fd, "%d %d %d %f %f", blocks, cma_blocks, mu_shift, model_first, model_last) != 5)
      $fatal(1, "bad model.txt");
    $fclose(fd);
    read_spectra(dir, blocks);
    cfg_mu = mu_shift[4:0];
    cfg_mu_dd = mu_shift[4:0];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < blocks; n++) begin
      if (n == cma_blocks) begin
        conv_cma = ea_conv;
        seq_ea_mode <= EA_MODE_RDE;
      end
      send_block(n);
    end
    cd_valid <= 1'b0;
    repeat (80) @(posedge clk);

    c_first = 0.0;
    c_last  = 0.0;
    p_last  = 0.0;
    for (int n = 0; n < WINDOW; n++) begin
      c_first += cost[cma_blocks-WINDOW+n] / WINDOW;
      c_last += cost[out_count-WINDOW+n] / WINDOW;
      p_last += power[out_count-WINDOW+n] / WINDOW;
    end

    $display("blocks %0d, CMA up to block %0d, mu 2^-%0d", out_count, cma_blocks, mu_shift);
    $display(
        "ring cost over %0d blocks: end of CMA %.5f (model %.5f), end of RDE %.5f (model %.5f, bound %.3f)",
        WINDOW, c_first, model_first, c_last, model_last, COST_BOUND);
    $display("output power at the end of RDE %.4f (1 +- %.2f), ea_conv %0b", p_last, POWER_TOL,
             ea_conv);
    $display("ea_sat pulses %0d", sat_count);
    $display("ea_conv at the end of CMA with CMA_CONV at 8192 %0b", conv_cma);

    ok = 1;
    if (out_count != blocks) begin
      $display("error: %0d output blocks for %0d input blocks", out_count, blocks);
      ok = 0;
    end
    if (!(c_last < COST_BOUND)) ok = 0;
    if (p_last < 1.0 - POWER_TOL || p_last > 1.0 + POWER_TOL) ok = 0;
    if (!ea_conv) ok = 0;
    if (!conv_cma) ok = 0;
    if (ea_singular) ok = 0;
    if (ok) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
