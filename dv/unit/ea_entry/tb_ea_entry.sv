module tb_ea_entry;

  localparam integer FORMAT = 0;
  localparam integer MAX_BLOCKS = 4096;
  `include "ea_bench.svh"
  `include "ea_decide.svh"

  localparam integer WINDOW = 256;

  real mse[0:MAX_BLOCKS-1];
  integer out_count = 0;
  integer cma_blocks = 0;

  real reference[2];
  bit have_reference = 0;

  // the decision phase is held from the switch on, so DD must take out the phase itself
  always @(posedge clk) begin
    logic [SYM_BUS_W-1:0] dx;
    logic [SYM_BUS_W-1:0] dy;
    if (rst_n && eq_valid) begin
      real theta[2];
      real err;
      real pwr;
      theta[0] = block_phase(eq_x);
      theta[1] = block_phase(eq_y);
      if (out_count == cma_blocks - 1) begin
        reference[0]   = theta[0];
        reference[1]   = theta[1];
        have_reference = 1;
      end
      err = 0.0;
      pwr = 0.0;
      decide(eq_x, have_reference ? reference[0] : theta[0], dx, err, pwr);
      decide(eq_y, have_reference ? reference[1] : theta[1], dy, err, pwr);
      mse[out_count] = err / (2 * S);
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
