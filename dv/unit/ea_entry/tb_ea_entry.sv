module tb_ea_entry;

  localparam integer MAX_BLOCKS = 4096;
  `include "ea_bench.svh"

  localparam integer MAX_RETURN = 63;
  localparam integer WINDOW = 256;
  localparam real SCALE = real'(1 << SYM_FRAC);

  real mse[0:MAX_BLOCKS-1];
  integer out_count = 0;
  integer cma_blocks = 0;
  integer dd_return = 49;

  // decision words on their way back, one slot per clock
  reg [MAX_RETURN-1:0] ret_valid = '0;
  reg [SYM_BUS_W-1:0] ret_x[0:MAX_RETURN-1];
  reg [SYM_BUS_W-1:0] ret_y[0:MAX_RETURN-1];

  real reference[2];
  bit have_reference = 0;

  function automatic logic [SYM_W-1:0] to_word(input real v);
    integer q;
    q = $rtoi($floor(v * SCALE + 0.5));
    if (q > (1 << (SYM_W - 1)) - 1) q = (1 << (SYM_W - 1)) - 1;
    if (q < -(1 << (SYM_W - 1))) q = -(1 << (SYM_W - 1));
    return q[SYM_W-1:0];
  endfunction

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

  // QPSK decisions with the carrier phase put back
  task automatic decide(input logic [SYM_BUS_W-1:0] y, input real theta,
                        output logic [SYM_BUS_W-1:0] d, inout real err);
    for (int i = 0; i < S; i++) begin
      real re;
      real im;
      real dr;
      real di;
      real out_re;
      real out_im;
      re = symbol(y, i, 0);
      im = symbol(y, i, 1);
      dr = ((re * $cos(theta) + im * $sin(theta)) >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
      di = ((im * $cos(theta) - re * $sin(theta)) >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
      out_re = dr * $cos(theta) - di * $sin(theta);
      out_im = di * $cos(theta) + dr * $sin(theta);
      d[2*SYM_W*i+:SYM_W] = to_word(out_re);
      d[2*SYM_W*i+SYM_W+:SYM_W] = to_word(out_im);
      err += (re - out_re) ** 2 + (im - out_im) ** 2;
    end
  endtask

  // the decision phase is held from the switch on, so DD must take out the phase itself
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
      theta[0] = block_phase(eq_x);
      theta[1] = block_phase(eq_y);
      if (out_count == cma_blocks - 1) begin
        reference[0]   = theta[0];
        reference[1]   = theta[1];
        have_reference = 1;
      end
      err = 0.0;
      decide(eq_x, have_reference ? reference[0] : theta[0], dx, err);
      decide(eq_y, have_reference ? reference[1] : theta[1], dy, err);
      mse[out_count] = err / (2 * S);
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
    real model_cma_db;
    real model_dd_db;
    real need_db;
    real allowance_db;
    real mse_cma;
    real mse_dd;
    real snr_cma;
    real snr_dd;
    bit ok;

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
        model_cma_db,
        model_dd_db,
        need_db,
        allowance_db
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
    mse_dd  = 0.0;
    for (int n = 0; n < WINDOW; n++) begin
      mse_cma += mse[cma_blocks-WINDOW+n] / WINDOW;
      mse_dd += mse[out_count-WINDOW+n] / WINDOW;
    end
    snr_cma = -10.0 * $log10(mse_cma);
    snr_dd  = -10.0 * $log10(mse_dd);
    $display(
        "decision SNR over %0d blocks: end of CMA %.2f dB (model %.2f), after %0d blocks of DD %.2f dB",
        WINDOW, snr_cma, model_cma_db, blocks - cma_blocks, snr_dd);
    $display("model %.2f dB, bound %.2f dB (model less %.1f dB, at least %.2f dB), ea_conv %0b",
             model_dd_db,
             (model_dd_db - allowance_db > need_db) ? model_dd_db - allowance_db : need_db,
             allowance_db, need_db, ea_conv);

    ok = (out_count == blocks) && (snr_dd >= need_db) && (snr_dd >= model_dd_db - allowance_db);
    if (ok) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
