module tb_ea_rate;
  localparam integer SYMS_PER_CLK = 8;
  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer GRAD_W = 24;
  localparam integer GEN_W = 4;
  localparam integer WORDS = 4 * NFFT * 2;
  localparam integer VEC_W = NFFT * 2 * FFT_W;
  localparam integer MAXC = 1024;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [4:0] cfg_mu = 5'd7;
  reg [4:0] cfg_nu = 5'd0;
  reg grad_valid = 1'b0;
  reg [WORDS*GRAD_W-1:0] grad = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [VEC_W-1:0] read_data;
  wire [4*NFFT*2*WM_W-1:0] taps;
  wire [GEN_W-1:0] generation;
  wire coef_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  always #1 clk = ~clk;

  kb_ea_coef #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .GRAD_W(GRAD_W),
      .GRAD_ALIGN(6),
      .GEN_W(GEN_W),
      .SEED_HOLD(63)
  ) u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mu(cfg_mu),
      .cfg_nu(cfg_nu),
      .freeze(1'b0),
      .seed(1'b0),
      .reseed(1'b0),
      .in_valid(grad_valid),
      .grad(grad),
      .read_set(3'd0),
      .read_data(read_data),
      .apply_valid(1'b0),
      .apply_set(3'd0),
      .apply_shift(5'd0),
      .apply_generation({GEN_W{1'b0}}),
      .apply_data({VEC_W{1'b0}}),
      .taps(taps),
      .generation(generation),
      .sat(coef_sat)
  );

  reg [10:0] in_ctl[MAXC];
  reg [WORDS*GRAD_W-1:0] in_grad[MAXC];
  integer clocks;
  integer fd;
  string dir;

  task automatic dump();
    for (int i = 0; i < WORDS; i++) $fwrite(fd, "%06x %07x\n", u_coef.ea_coef_w[i], u_coef.ea_coef_v[i]);
  endtask

  // the state is written after every clock, from the end of the seed hold on
  initial begin
    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/cfg.txt"}, "r");
    void'($fscanf(fd, "%d", clocks));
    $fclose(fd);
    $readmemh({dir, "/ctl.hex"}, in_ctl);
    $readmemh({dir, "/grad.hex"}, in_grad);
    fd = $fopen({dir, "/state.txt"}, "w");
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (70) @(negedge clk);
    dump();
    for (int c = 0; c < clocks; c++) begin
      grad_valid <= in_ctl[c][0];
      cfg_mu <= in_ctl[c][5:1];
      cfg_nu <= in_ctl[c][10:6];
      grad <= in_grad[c];
      @(negedge clk);
      dump();
    end
    $fclose(fd);
    $display("PASS %0d clocks run", clocks);
    $finish;
  end

endmodule
