`timescale 1ns / 1ps
module tb_tr_noise;
  localparam int S = 32;
  `include "tr_bench.svh"

  real scen_snr[MAXS];

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/scenarios.txt"}, "r");
    void'($fscanf(fd, "%d %d %d", nscen, nblocks, nnoise));
    if (nscen > MAXS || nblocks > MAXB || nnoise > MAXNB) $fatal(1, "too many scenarios or blocks");
    for (int s = 0; s < nscen; s++) void'($fscanf(fd, "%d %f %f", scen_ppm[s], scen_dgd[s], scen_snr[s]));
    $fclose(fd);
    fd = $fopen({vecdir, "/spectra.txt"}, "r");
    for (int s = 0; s < nscen; s++) begin
      read_signal(fd, s);
      read_noise(fd, s);
    end
    $fclose(fd);

    for (scen = 0; scen < nscen; scen++) begin
      restart();
      run_scenario($sformatf("%0d ppm dgd %.1f samples Es/N0 %.1f dB", scen_ppm[scen], scen_dgd[scen], scen_snr[scen]),
                   1);
    end

    lose_signal();

    // noise alone at the unit power that the conditioner delivers: no lock
    silent = 0;
    noise_alone = 1;
    noise_gain = $sqrt(10.0 ** (scen_snr[scen] / 10.0));
    restart();
    repeat (OFF_CLOCKS) @(posedge clk);
    seq_tr_en <= 1;
    begin
      int lock_clocks, lock_at;
      lock_clocks = 0;
      lock_at = -1;
      for (int c = 0; c < RUN_CLOCKS; c++) begin
        @(posedge clk);
        if (tr_lock) lock_clocks++;
        if (tr_lock && lock_at < 0) lock_at = c;
      end
      $display("noise alone: tone %0d, locked %0d of %0d clocks, first lock at clock %0d", tr_tone, lock_clocks,
               RUN_CLOCKS, lock_at);
      if (lock_clocks != 0) fail("timing lock on noise alone");
    end

    if (errors == 0) $display("PASS tr_noise: %0d scenarios settled", nscen);
    else $display("FAIL tr_noise: %0d errors", errors);
    $finish;
  end
endmodule
