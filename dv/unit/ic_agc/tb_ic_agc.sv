`timescale 1ns / 1ps
module tb_ic_agc;
  localparam int MAXW = 16384;

  `include "ic_bench.svh"
  `include "ic_stream.svh"

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/cfg.txt"}, "r");
    void'($fscanf(fd, "%d %h %h %d %d %d", nwords, cfg_skew_int, cfg_skew_frac, cfg_dc_shift, cfg_agc_shift,
                  cfg_gs_shift));
    $fclose(fd);
    record("ic_agc");
  end
endmodule
