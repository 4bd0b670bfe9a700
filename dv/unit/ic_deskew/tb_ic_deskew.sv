`timescale 1ns / 1ps
module tb_ic_deskew;
  localparam int S = 32;
  localparam int SPC = 2 * S;
  localparam int MAXW = 256;
  localparam int DSK_W = 13;

  logic clk = 0;
  logic rst_n = 0;
  logic run = 0;
  logic adc_valid = 0;
  logic [8*SPC-1:0] adc[4];
  logic [15:0] cfg_skew_int = 0;
  logic [31:0] cfg_skew_frac = 0;
  logic ic_valid;
  logic [2*12*SPC-1:0] ic_x, ic_y;
  logic ic_underrun, ic_sat;

  always #1.3 clk = ~clk;

  kb_ic #(
      .SYMS_PER_CLK(S)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .cfg_skew_int(cfg_skew_int),
      .cfg_skew_frac(cfg_skew_frac),
      .cfg_dc_shift(4'd10),
      .cfg_agc_shift(4'd10),
      .cfg_gs_shift(4'd10),
      .adc_valid(adc_valid),
      .adc_xi(adc[0]),
      .adc_xq(adc[1]),
      .adc_yi(adc[2]),
      .adc_yq(adc[3]),
      .ic_valid(ic_valid),
      .ic_x(ic_x),
      .ic_y(ic_y),
      .ic_underrun(ic_underrun),
      .ic_sat(ic_sat)
  );

  logic [8*SPC-1:0] adc_mem[4*MAXW];
  logic [DSK_W*SPC-1:0] exp_mem[4*MAXW];
  bit exp_check[4*MAXW];
  logic [15:0] int_mem[MAXW];
  logic [31:0] frac_mem[MAXW];
  int nwords;
  int errors = 0;
  int compared = 0;
  int out_word = 0;
  string vecdir;

  wire dsk_valid = u_dut.ic_valid_pipe[2];
  wire [DSK_W*SPC-1:0] dsk_out[4];
  assign dsk_out[0] = u_dut.g_lane[0].ic_dsk_data;
  assign dsk_out[1] = u_dut.g_lane[1].ic_dsk_data;
  assign dsk_out[2] = u_dut.g_lane[2].ic_dsk_data;
  assign dsk_out[3] = u_dut.g_lane[3].ic_dsk_data;

  initial begin
    int fd, chk;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/count.txt"}, "r");
    void'($fscanf(fd, "%d", nwords));
    $fclose(fd);
    if (nwords > MAXW) $fatal(1, "too many words");
    $readmemh({vecdir, "/adc.hex"}, adc_mem);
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
      @(posedge clk);
      adc_valid <= 1;
      for (int l = 0; l < 4; l++) adc[l] <= adc_mem[4*w+l];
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
