`timescale 1ns / 1ps
module tb_ic_deskew;
  localparam int MAXW = 256;
  localparam int DSK_W = 13;

  `include "ic_bench.svh"
  `include "ic_stream.svh"

  logic [DSK_W*SPC-1:0] exp_mem[4*MAXW];
  bit exp_check[4*MAXW];
  logic [15:0] int_mem[MAXW];
  logic [31:0] frac_mem[MAXW];
  int compared = 0;
  int out_word = 0;

  wire dsk_valid = u_dut.ic_valid_pipe[2];
  wire [DSK_W*SPC-1:0] dsk_out[4];
  assign dsk_out[0] = u_dut.g_lane[0].ic_dsk_data;
  assign dsk_out[1] = u_dut.g_lane[1].ic_dsk_data;
  assign dsk_out[2] = u_dut.g_lane[2].ic_dsk_data;
  assign dsk_out[3] = u_dut.g_lane[3].ic_dsk_data;

  initial begin
    int fd, chk;
    cfg_skew_int = 0;
    cfg_skew_frac = 0;
    cfg_dc_shift = 4'd10;
    cfg_agc_shift = 4'd10;
    cfg_gs_shift = 4'd10;

    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/count.txt"}, "r");
    void'($fscanf(fd, "%d", nwords));
    $fclose(fd);
    read_adc();
    fd = $fopen({vecdir, "/cfg.hex"}, "r");
    for (int w = 0; w < nwords; w++) void'($fscanf(fd, "%h %h", int_mem[w], frac_mem[w]));
    $fclose(fd);
    fd = $fopen({vecdir, "/expect.hex"}, "r");
    for (int i = 0; i < 4 * nwords; i++) begin
      void'($fscanf(fd, "%d %h", chk, exp_mem[i]));
      exp_check[i] = chk != 0;
    end
    $fclose(fd);

    repeat (4) @(posedge clk);
    rst_n <= 1;
    run   <= 1;
    for (int w = 0; w < nwords; w++) begin
      send_word(w);
      cfg_skew_int  <= int_mem[w];
      cfg_skew_frac <= frac_mem[w];
    end
    @(posedge clk);
    adc_valid <= 0;
    repeat (20) @(posedge clk);
    if (out_word != nwords) begin
      $display("deskew words out %0d, expected %0d", out_word, nwords);
      errors++;
    end
    if (errors == 0 && compared > 0) $display("PASS ic_deskew: %0d lane words bit-exact", compared);
    else $display("FAIL ic_deskew: %0d errors in %0d compared", errors, compared);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && dsk_valid) begin
      for (int l = 0; l < 4; l++) begin
        if (exp_check[4*out_word+l]) begin
          compared++;
          if (dsk_out[l] !== exp_mem[4*out_word+l]) begin
            errors++;
            if (errors < 5)
              $display(
                  "word %0d lane %0d mismatch\n got %h\n exp %h",
                  out_word,
                  l,
                  dsk_out[l],
                  exp_mem[4*out_word+l]
              );
          end
        end
      end
      out_word++;
    end
  end
endmodule
