`timescale 1ns / 1ps
module tb_tr_slope #(
    parameter int S = 32
);
  localparam int N = 4 * S;
  localparam int BUS = 2 * 16 * N;
  localparam int PROD_W = 24;
  localparam int TONE_BUS = 4 * 2 * S * PROD_W;
  localparam int MAXB = 1024;
  localparam int MAXD = MAXB / 8;
  // clocks from the last block of a dump at the detector input to the new output
  localparam int LATENCY = 16;

  logic clk = 0;
  logic rst_n = 0;
  logic in_valid = 0;
  logic [BUS-1:0] in_x, in_y;
  logic det_valid;
  logic signed [32:0] det_re, det_im;
  logic signed [15:0] det_err;
  logic det_sat;
  logic tone_valid;
  logic [TONE_BUS-1:0] tone_re, tone_im;
  logic signed [31:0] slope_re, slope_im;
  logic slope_sat;

  always #1.3 clk = ~clk;

  kb_tr_detector #(
      .SYMS_PER_CLK(S),
      .BIN_W(16),
      .DET_W(33),
      .ERR_W(16),
      .PROD_W(PROD_W)
  ) u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_x(in_x),
      .in_y(in_y),
      .norm_shift(6'd0),
      .norm_recip(8'd128),
      .det_valid(det_valid),
      .det_re(det_re),
      .det_im(det_im),
      .det_err(det_err),
      .sat(det_sat),
      .tone_valid(tone_valid),
      .tone_re(tone_re),
      .tone_im(tone_im)
  );

  kb_tr_slope #(
      .SYMS_PER_CLK(S),
      .PROD_W(PROD_W),
      .OUT_W(32)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tone_valid(tone_valid),
      .tone_re(tone_re),
      .tone_im(tone_im),
      .slope_re(slope_re),
      .slope_im(slope_im),
      .sat(slope_sat)
  );

  logic [BUS-1:0] x_mem[MAXB], y_mem[MAXB];
  longint exp_re[MAXD], exp_im[MAXD];
  longint dump_clock[MAXD];
  longint clock_count = 0;
  int nblocks, ndumps, fd_out;
  int in_block = 0;
  int out_dump = 0;
  int errors = 0;
  int worst_latency = 0;
  string vecdir;

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/count.txt"}, "r");
    void'($fscanf(fd, "%d", nblocks));
    $fclose(fd);
    if (nblocks > MAXB) $fatal(1, "too many blocks");
    ndumps = nblocks / 8;
    fd = $fopen({vecdir, "/stim.hex"}, "r");
    for (int b = 0; b < nblocks; b++) void'($fscanf(fd, "%h %h", x_mem[b], y_mem[b]));
    $fclose(fd);
    fd = $fopen({vecdir, "/expect.txt"}, "r");
    for (int d = 0; d < ndumps; d++) void'($fscanf(fd, "%d %d", exp_re[d], exp_im[d]));
    $fclose(fd);
    fd_out = $fopen({vecdir, "/rtl.txt"}, "w");

    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    if (slope_re != 0 || slope_im != 0) begin
      $display("outputs not zero after reset");
      errors++;
    end
    for (int b = 0; b < nblocks; b++) begin
      @(posedge clk);
      in_valid <= 1;
      in_x <= x_mem[b];
      in_y <= y_mem[b];
      // idle clocks between some blocks, and a long gap inside one dump
      if (b % 7 == 3) begin
        @(posedge clk);
        in_valid <= 0;
      end
      if (b == 85) begin
        @(posedge clk);
        in_valid <= 0;
        repeat (20) @(posedge clk);
      end
    end
    @(posedge clk);
    in_valid <= 0;
    repeat (40) @(posedge clk);
    $fclose(fd_out);
    if (out_dump != ndumps) begin
      $display("updates %0d, expected %0d", out_dump, ndumps);
      errors++;
    end
    if (worst_latency > LATENCY) begin
      $display("latency %0d clocks, above %0d", worst_latency, LATENCY);
      errors++;
    end
    if (errors == 0)
      $display("PASS tr_slope: %0d updates bit-exact, latency %0d clocks", out_dump, worst_latency);
    else $display("FAIL tr_slope: %0d errors", errors);
    $finish;
  end

  // the clock of the last block of every dump
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (rst_n && in_valid) begin
      if (in_block % 8 == 7) dump_clock[in_block/8] <= clock_count;
      in_block <= in_block + 1;
    end
  end

  // every update, found by the internal strobe of the last group
  logic update_q = 0;
  always @(posedge clk) update_q <= rst_n && u_dut.slope_last;

  always @(posedge clk) begin
    if (update_q) begin
      if (slope_re != exp_re[out_dump] || slope_im != exp_im[out_dump]) begin
        errors++;
        if (errors < 5)
          $display(
              "dump %0d got %0d %0d expected %0d %0d",
              out_dump,
              slope_re,
              slope_im,
              exp_re[out_dump],
              exp_im[out_dump]
          );
      end
      if (int'(clock_count - dump_clock[out_dump]) > worst_latency)
        worst_latency <= int'(clock_count - dump_clock[out_dump]);
      $fdisplay(fd_out, "%0d %0d %0d", slope_re, slope_im, slope_sat);
      out_dump <= out_dump + 1;
    end
  end
endmodule
