`timescale 1ns / 1ps
module tb_tr_loop #(
    parameter int S = 32
);
  `include "tr_bench.svh"

  int scen_gains[MAXS];
  int scen_extra[MAXS];

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/scenarios.txt"}, "r");
    void'($fscanf(fd, "%d %d", nscen, nblocks));
    if (nscen > MAXS || nblocks > MAXB) $fatal(1, "too many scenarios or blocks");
    for (int s = 0; s < nscen; s++)
    void'($fscanf(fd, "%d %f %d %d", scen_ppm[s], scen_dgd[s], scen_gains[s], scen_extra[s]));
    $fclose(fd);
    fd = $fopen({vecdir, "/spectra.txt"}, "r");
    for (int s = 0; s < nscen; s++) read_signal(fd, s);
    $fclose(fd);

    // the register defaults, every tracking shift at its minimum of 2, no acquisition gains, or every
    // shift at its minimum with the acquisition gains
    for (scen = 0; scen < nscen; scen++) begin
      restart();
      tr_kp = 5'd2;
      tr_ki = scen_gains[scen] inside {1, 3} ? 5'd2 : 5'd24;
      syn_kp = 5'd2;
      syn_ki = scen_gains[scen] inside {1, 3} ? 5'd2 : 5'd3;
      acq_en = scen_gains[scen] != 2;
      tr_kp_acq = 5'd1;
      syn_kp_acq = 5'd1;
      syn_ki_acq = scen_gains[scen] == 3 ? 5'd1 : 5'd4;
      extra = scen_extra[scen];
      run_scenario($sformatf("%0d ppm dgd %.1f samples shifts %0d %0d %0d %0d acquisition %0s %0d %0d %0d plant delay +%0d",
                             scen_ppm[scen], scen_dgd[scen], tr_kp, tr_ki, syn_kp, syn_ki, acq_en ? "on" : "off",
                             tr_kp_acq, syn_kp_acq, syn_ki_acq, extra), 0);
    end

    lose_signal();
    if (errors == 0) $display("PASS tr_loop at S = %0d: %0d scenarios settled", S, nscen);
    else $display("FAIL tr_loop at S = %0d: %0d errors", S, errors);
    $finish;
  end
endmodule
