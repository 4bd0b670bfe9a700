`timescale 1ns / 1ps
module tb_ic_gear;
  localparam int MAXW = 8192;

  `include "ic_bench.svh"
  `include "ic_stream.svh"

  int runs;
  int run_words;
  int fd_gain;
  int current = -1;

  // gains and ready on every output word
  always @(posedge clk) begin
    if (current >= 0 && rst_n && ic_valid)
      $fdisplay(fd_gain, "%0d %0d %0d %0d", current, u_dut.ic_ready, u_dut.u_pol_x.pol_gain, u_dut.u_pol_y.pol_gain);
  end

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/cfg.txt"}, "r");
    void'($fscanf(fd, "%d %d", runs, run_words));
    $fclose(fd);
    nwords = runs * run_words;
    cfg_skew_int = '0;
    cfg_skew_frac = '0;
    cfg_dc_shift = 4'd10;
    cfg_agc_shift = 4'd10;
    cfg_gs_shift = 4'd10;
    read_adc();
    fd_gain = $fopen({vecdir, "/gain.txt"}, "w");
    repeat (3) @(posedge clk);
    rst_n <= 1;

    // each run starts from the loop reset values that run low restores
    for (int r = 0; r < runs; r++) begin
      repeat (4) @(posedge clk);
      if (u_dut.ic_ready !== 1'b0) begin
        $display("ic_ready %b before run %0d", u_dut.ic_ready, r);
        errors++;
      end
      current = r;
      run <= 1;
      for (int w = 0; w < run_words; w++) send_word(r * run_words + w);
      @(posedge clk);
      adc_valid <= 0;
      repeat (12) @(posedge clk);
      run <= 0;
      current = -1;
    end
    @(posedge clk);
    $fclose(fd_gain);
    if (errors == 0) $display("PASS ic_gear: %0d runs written for the numeric check", runs);
    else $display("FAIL ic_gear: %0d errors", errors);
    $finish;
  end
endmodule
