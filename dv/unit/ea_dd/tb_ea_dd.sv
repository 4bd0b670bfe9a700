module tb_ea_dd;

  parameter integer FORMAT = 0;
  localparam integer MAX_BLOCKS = 4096;
  `include "ea_bench.svh"
  `include "ea_decide.svh"

  localparam integer WINDOW = 256;
  localparam real POWER_TOL = 0.05;
  localparam real PHASE_BOUND = 0.05;

  real mse[0:MAX_BLOCKS-1];
  real power[0:MAX_BLOCKS-1];
  integer out_count = 0;

  real pi = 3.14159265358979;
  real reference[2];
  bit have_reference = 0;
  real phase_step = 0.0;
  real offset[0:MAX_BLOCKS-1][2];

  function automatic real wrap_quarter(input real a);
    real r;
    r = a + pi / 4.0;
    r = r - (pi / 2.0) * $floor(r / (pi / 2.0));
    return r - pi / 4.0;
  endfunction

  integer cma_blocks = 0;

  always @(posedge clk) begin
    logic [SYM_BUS_W-1:0] dx;
    logic [SYM_BUS_W-1:0] dy;
    if (rst_n && eq_valid) begin
      real theta[2];
      real err;
      real pwr;
      theta[0] = block_phase(eq_x);
      theta[1] = block_phase(eq_y);
      // from the switch on, the decisions keep the last CMA phase plus a step
      if (out_count == cma_blocks - 1) begin
        reference[0]   = theta[0] + phase_step;
        reference[1]   = theta[1] + phase_step;
        have_reference = 1;
      end
      err = 0.0;
      pwr = 0.0;
      decide(eq_x, have_reference ? reference[0] : theta[0], dx, err, pwr);
      decide(eq_y, have_reference ? reference[1] : theta[1], dy, err, pwr);
      if (have_reference) begin
        offset[out_count][0] = wrap_quarter(theta[0] - reference[0]);
        offset[out_count][1] = wrap_quarter(theta[1] - reference[1]);
      end
      mse[out_count]   = err / (2 * S);
      power[out_count] = pwr / (2 * S);
      out_count++;
    end
    return_step(rst_n && eq_valid, dx, dy);
  end

  initial begin
    string dir;
    integer fd;
    integer blocks;
    integer count;
    integer mu_shift;
    integer mu_dd_shift;
    real mse_bound;
    real model_cma;
    real model_dd;
    real mse_cma;
    real mse_dd;
    real p_dd;
    real left[2];
    bit ok;

    cfg_format = FORMAT[1:0];
    cfg_eq_taps = 6'd32;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/model.txt"}, "r");
    count = $fscanf(
        fd,
        "%d %d %d %d %d %f %f %f %f",
        blocks,
        cma_blocks,
        mu_shift,
        mu_dd_shift,
        dd_return,
        model_cma,
        model_dd,
        phase_step,
        mse_bound
    );
    if (count != 9) $fatal(1, "bad model.txt");
    $fclose(fd);
    read_spectra(dir, blocks);
    cfg_mu = mu_shift[4:0];
    cfg_mu_dd = mu_dd_shift[4:0];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < blocks; n++) begin
      if (n == cma_blocks) seq_ea_mode <= EA_MODE_DD;
      send_block(n);
    end
    cd_valid <= 1'b0;
    repeat (100) @(posedge clk);

    mse_cma = 0.0;
    mse_dd = 0.0;
    p_dd = 0.0;
    left[0] = 0.0;
    left[1] = 0.0;
    for (int n = 0; n < WINDOW; n++) begin
      left[0] += offset[out_count-WINDOW+n][0] / WINDOW;
      left[1] += offset[out_count-WINDOW+n][1] / WINDOW;
      mse_cma += mse[cma_blocks-WINDOW+n] / WINDOW;
      mse_dd += mse[out_count-WINDOW+n] / WINDOW;
      p_dd += power[out_count-WINDOW+n] / WINDOW;
    end
    $display(
        "decision MSE over %0d blocks: end of CMA %.5f (model %.5f), end of DD %.5f (model %.5f, bound %.3f)",
        WINDOW, mse_cma, model_cma, mse_dd, model_dd, mse_bound);
    $display("output power at the end of DD %.4f (1 +- %.2f), ea_conv %0b", p_dd, POWER_TOL,
             ea_conv);
    $display("phase left of the %.2f rad decision step: X %.4f, Y %.4f rad (bound %.2f)",
             phase_step, left[0], left[1], PHASE_BOUND);

    ok = (out_count == blocks) && (mse_dd < mse_bound) && (p_dd > 1.0 - POWER_TOL) && (p_dd < 1.0 + POWER_TOL) &&
        ea_conv && (left[0] < PHASE_BOUND) && (left[0] > -PHASE_BOUND) && (left[1] < PHASE_BOUND) &&
        (left[1] > -PHASE_BOUND);
    if (ok) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
