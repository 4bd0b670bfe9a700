`timescale 1ns / 1ps
module tb_tr_det;
  localparam int S = 32;
  localparam int N = 4 * S;
  localparam int BUS = 2 * 16 * N;
  localparam int MAXB = 1024;

  logic clk = 0;
  logic rst_n = 0;
  logic in_valid = 0;
  logic [BUS-1:0] in_x, in_y;
  logic [5:0] norm_shift;
  logic [7:0] norm_recip;
  logic det_valid;
  logic signed [32:0] det_re, det_im;
  logic signed [15:0] det_err;
  logic sat;

  always #1.3 clk = ~clk;

  kb_tr_detector #(
      .SYMS_PER_CLK(S),
      .BIN_W(16),
      .DET_W(33),
      .ERR_W(16)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_x(in_x),
      .in_y(in_y),
      .norm_shift(norm_shift),
      .norm_recip(norm_recip),
      .det_valid(det_valid),
      .det_re(det_re),
      .det_im(det_im),
      .det_err(det_err),
      .sat(sat)
  );

  logic [BUS-1:0] x_mem[MAXB], y_mem[MAXB];
  longint exp_re[MAXB], exp_im[MAXB], exp_err[MAXB];
  int shift_mem[MAXB], recip_mem[MAXB];
  int nblocks, fd_out;
  int norm_block = 0;
  int errors = 0;
  int out_block = 0;
  int sat_count = 0;
  string vecdir;

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/count.txt"}, "r");
    void'($fscanf(fd, "%d", nblocks));
    $fclose(fd);
    if (nblocks > MAXB) $fatal(1, "too many blocks");
    fd = $fopen({vecdir, "/norm.txt"}, "r");
    for (int b = 0; b < nblocks; b++) begin
      int frac;
      void'($fscanf(fd, "%d %d %d", shift_mem[b], recip_mem[b], frac));
    end
    $fclose(fd);
    fd = $fopen({vecdir, "/stim.hex"}, "r");
    for (int b = 0; b < nblocks; b++) void'($fscanf(fd, "%h %h", x_mem[b], y_mem[b]));
    $fclose(fd);
    fd = $fopen({vecdir, "/expect.txt"}, "r");
    for (int b = 0; b < nblocks; b++)
    void'($fscanf(fd, "%d %d %d", exp_re[b], exp_im[b], exp_err[b]));
    $fclose(fd);
    fd_out = $fopen({vecdir, "/rtl.txt"}, "w");

    repeat (3) @(posedge clk);
    rst_n <= 1;
    for (int b = 0; b < nblocks; b++) begin
      @(posedge clk);
      in_valid <= 1;
      in_x <= x_mem[b];
      in_y <= y_mem[b];
      // idle clocks between some blocks
      if (b % 7 == 3) begin
        @(posedge clk);
        in_valid <= 0;
      end
    end
    @(posedge clk);
    in_valid <= 0;
    repeat (20) @(posedge clk);
    $fclose(fd_out);
    if (out_block != nblocks) begin
      $display("blocks out %0d, expected %0d", out_block, nblocks);
      errors++;
    end
    if (sat_count != 0) begin
      $display("unexpected saturation on %0d blocks", sat_count);
      errors++;
    end
    if (errors == 0) $display("PASS tr_det: %0d blocks bit-exact", out_block);
    else $display("FAIL tr_det: %0d errors", errors);
    $finish;
  end

  // the scale of each block is applied on the clock before its det_valid, as kb_tr_loop holds it
  wire norm_take = u_dut.det_valid_pipe[u_dut.LATENCY-2];
  assign norm_shift = 6'(shift_mem[norm_block]);
  assign norm_recip = 8'(recip_mem[norm_block]);

  always @(posedge clk) begin
    if (rst_n && norm_take && norm_block < nblocks - 1) norm_block <= norm_block + 1;
  end

  always @(posedge clk) begin
    if (rst_n && sat) sat_count++;
    if (rst_n && det_valid) begin
      if (det_re != exp_re[out_block] || det_im != exp_im[out_block] || det_err != exp_err[out_block]) begin
        errors++;
        if (errors < 5)
          $display(
              "block %0d got %0d %0d %0d expected %0d %0d %0d",
              out_block,
              det_re,
              det_im,
              det_err,
              exp_re[out_block],
              exp_im[out_block],
              exp_err[out_block]
          );
      end
      $fdisplay(fd_out, "%0d %0d %0d", det_re, det_im, det_err);
      out_block++;
    end
  end
endmodule
