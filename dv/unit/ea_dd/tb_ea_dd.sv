module tb_ea_dd;

  parameter integer FORMAT = 0;
  localparam integer MAX_BLOCKS = 4096;
  `include "ea_bench.svh"

  localparam integer MAX_RETURN = 63;
  localparam integer WINDOW = 256;
  localparam real POWER_TOL = 0.05;
  localparam real PHASE_BOUND = 0.05;
  localparam real SCALE = real'(1 << SYM_FRAC);

  real mse[0:MAX_BLOCKS-1];
  real power[0:MAX_BLOCKS-1];
  integer out_count = 0;
  integer dd_return = 49;

  // decision words on their way back, one slot per clock
  reg [MAX_RETURN-1:0] ret_valid = '0;
  reg [SYM_BUS_W-1:0] ret_x[0:MAX_RETURN-1];
  reg [SYM_BUS_W-1:0] ret_y[0:MAX_RETURN-1];

  function automatic logic [SYM_W-1:0] to_word(input real v);
    integer q;
    q = $rtoi($floor(v * SCALE + 0.5));
    if (q > (1 << (SYM_W - 1)) - 1) q = (1 << (SYM_W - 1)) - 1;
    if (q < -(1 << (SYM_W - 1))) q = -(1 << (SYM_W - 1));
    return q[SYM_W-1:0];
  endfunction

  real pi = 3.14159265358979;
  real reference[2];
  bit have_reference = 0;
  real phase_step = 0.0;
  real offset[0:MAX_BLOCKS-1][2];

  function automatic real symbol(input logic [SYM_BUS_W-1:0] y, input integer i,
                                 input integer part);
    return real'($signed(y[2*SYM_W*i+SYM_W*part+:SYM_W])) / SCALE;
  endfunction

  // phase of the fourth power, a quarter turn wide
  function automatic real block_phase(input logic [SYM_BUS_W-1:0] y);
    real acc_re;
    real acc_im;
    acc_re = 0.0;
    acc_im = 0.0;
    for (int i = 0; i < S; i++) begin
      real a2;
      real b2;
      a2 = symbol(y, i, 0) ** 2 - symbol(y, i, 1) ** 2;
      b2 = 2.0 * symbol(y, i, 0) * symbol(y, i, 1);
      acc_re -= a2 * a2 - b2 * b2;
      acc_im -= 2.0 * a2 * b2;
    end
    return $atan2(acc_im, acc_re) / 4.0;
  endfunction

  function automatic real wrap_quarter(input real a);
    real r;
    r = a + pi / 4.0;
    r = r - (pi / 2.0) * $floor(r / (pi / 2.0));
    return r - pi / 4.0;
  endfunction

  // nearest level of one rotated component, QPSK or 16QAM
  function automatic real level(input real v);
    real q;
    if (FORMAT == FMT_QAM16) begin
      q = 2.0 * $floor(v * $sqrt(10.0) / 2.0) + 1.0;
      if (q > 3.0) q = 3.0;
      if (q < -3.0) q = -3.0;
      return q / $sqrt(10.0);
    end
    return (v >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
  endfunction

  // decisions with the carrier phase put back
  task automatic decide(input logic [SYM_BUS_W-1:0] y, input real theta,
                        output logic [SYM_BUS_W-1:0] d, inout real err, inout real pwr);
    for (int i = 0; i < S; i++) begin
      real c;
      real s;
      real re;
      real im;
      real dr;
      real di;
      real out_re;
      real out_im;
      c = $cos(theta);
      s = $sin(theta);
      re = symbol(y, i, 0);
      im = symbol(y, i, 1);
      dr = level(re * c + im * s);
      di = level(im * c - re * s);
      out_re = dr * c - di * s;
      out_im = di * c + dr * s;
      d[2*SYM_W*i+:SYM_W] = to_word(out_re);
      d[2*SYM_W*i+SYM_W+:SYM_W] = to_word(out_im);
      err += (re - out_re) ** 2 + (im - out_im) ** 2;
      pwr += re * re + im * im;
    end
  endtask

  integer cma_blocks = 0;

  always @(posedge clk) begin
    for (int i = 0; i < MAX_RETURN - 1; i++) begin
      ret_x[i] <= ret_x[i+1];
      ret_y[i] <= ret_y[i+1];
    end
    if (rst_n && eq_valid) begin
      logic [SYM_BUS_W-1:0] dx;
      logic [SYM_BUS_W-1:0] dy;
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
      ret_x[dd_return-1] <= dx;
      ret_y[dd_return-1] <= dy;
    end
    ret_valid <= (ret_valid >> 1) | ((rst_n && eq_valid) ? (MAX_RETURN'(1) << (dd_return - 1)) : '0);
  end

  always @(*) begin
    fs_dd_valid = ret_valid[0];
    fs_dd_x = ret_x[0];
    fs_dd_y = ret_y[0];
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
