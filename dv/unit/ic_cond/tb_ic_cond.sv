`timescale 1ns / 1ps
module tb_ic_cond;
  localparam int MAXW = 4096;

  `include "ic_bench.svh"
  `include "ic_stream.svh"

  initial begin
    int fd;

    // largest loop gains of the field range
    cfg_dc_shift = 4'd4;
    cfg_agc_shift = 4'd4;
    cfg_gs_shift = 4'd4;

    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/cfg.txt"}, "r");
    void'($fscanf(fd, "%d %h %h", nwords, cfg_skew_int, cfg_skew_frac));
    $fclose(fd);
    record("ic_cond");
  end
endmodule
