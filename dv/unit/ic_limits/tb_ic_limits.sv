`timescale 1ns / 1ps
module tb_ic_limits;
  localparam int MAXW = 4096;

  `include "ic_bench.svh"
  `include "ic_stream.svh"

  logic [11:0] shift_mem[MAXW];

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/cfg.txt"}, "r");
    void'($fscanf(fd, "%d", nwords));
    $fclose(fd);
    $readmemh({vecdir, "/shift.hex"}, shift_mem);
    read_adc();
    cfg_skew_int = 0;
    cfg_skew_frac = 0;
    {cfg_gs_shift, cfg_agc_shift, cfg_dc_shift} = shift_mem[0];

    fd_out = $fopen({vecdir, "/out.hex"}, "w");
    recording = 1;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    run <= 1;

    // the shifts follow the stimulus phases word by word
    for (int w = 0; w < nwords; w++) begin
      send_word(w);
      {cfg_gs_shift, cfg_agc_shift, cfg_dc_shift} <= shift_mem[w];
    end
    @(posedge clk);
    adc_valid <= 0;
    traffic_done <= 1;
    repeat (12) @(posedge clk);
    run <= 0;
    $fclose(fd_out);

    if (out_words != nwords) begin
      $display("output words %0d, expected %0d", out_words, nwords);
      errors++;
    end
    if (underruns != 0) begin
      $display("underrun pulses %0d during traffic", underruns);
      errors++;
    end
    if (errors == 0) $display("PASS ic_limits: %0d words written for the limit check", out_words);
    else $display("FAIL ic_limits: %0d errors", errors);
    $finish;
  end
endmodule
