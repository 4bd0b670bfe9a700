module tb_ea_rde;

  parameter integer SYMS_PER_CLK = 32;
  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"

  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;
  localparam integer MAX_BLOCKS = 4096;
  localparam integer WINDOW = 256;
  localparam real COST_BOUND = 0.01;
  localparam real POWER_TOL = 0.05;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg cd_valid = 1'b0;
  reg [SPEC_BUS_W-1:0] cd_x = '0;
  reg [SPEC_BUS_W-1:0] cd_y = '0;
  reg [4:0] cfg_mu = 5'd7;
  reg [1:0] seq_ea_mode = EA_MODE_CMA;
  wire [W_BUS_W-1:0] ea_w;
  wire eq_valid;
  wire [SYM_BUS_W-1:0] eq_x;
  wire [SYM_BUS_W-1:0] eq_y;
  wire eq_sat;
  wire ea_conv;
  wire ea_singular;
  wire ea_sat;

  always #1 clk = ~clk;

  kb_eq #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_fft_inv(9'h055),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .ea_w(ea_w),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .eq_sat(eq_sat)
  );

  kb_ea #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ea (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_format(FMT_QAM16),
      .cfg_eq_taps(6'd32),
      .cfg_mu(cfg_mu),
      .cfg_mu_dd(cfg_mu),
      .cfg_nu(5'd0),
      .cfg_cma_conv(16'd8192),
      .cfg_cons_period(8'd16),
      .cfg_fft_err(9'h055),
      .cfg_fft_cons(9'h0AA),
      .cfg_sing_thresh(8'd32),
      .cfg_center_win(6'd16),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(1'b0),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .fs_dd_valid(1'b0),
      .fs_dd_x('0),
      .fs_dd_y('0),
      .fs_lock(1'b1),
      .ea_w(ea_w),
      .ea_conv(ea_conv),
      .ea_singular(ea_singular),
      .ea_center_fault(),
      .ea_dgd(),
      .ea_sat(ea_sat)
  );

  reg [SPEC_BUS_W-1:0] spec_x[0:MAX_BLOCKS-1];
  reg [SPEC_BUS_W-1:0] spec_y[0:MAX_BLOCKS-1];
  real cost[0:MAX_BLOCKS-1];
  real power[0:MAX_BLOCKS-1];
  integer out_count = 0;
  integer sat_count = 0;

  // per-block distance of |y|^2 from the nearest 16QAM ring, and power
  always @(posedge clk) begin
    if (rst_n && eq_valid) begin
      real c;
      real p;
      c = 0.0;
      p = 0.0;
      for (int i = 0; i < 2 * S; i++) begin
        logic signed [SYM_W-1:0] re;
        logic signed [SYM_W-1:0] im;
        real m;
        if (i < S) begin
          re = eq_x[2*SYM_W*i+:SYM_W];
          im = eq_x[2*SYM_W*i+SYM_W+:SYM_W];
        end else begin
          re = eq_y[2*SYM_W*(i-S)+:SYM_W];
          im = eq_y[2*SYM_W*(i-S)+SYM_W+:SYM_W];
        end
        m = (real'(re) ** 2 + real'(im) ** 2) / real'(1 << (2 * SYM_FRAC));
        c += (m - (m < 0.6 ? 0.2 : (m < 1.4 ? 1.0 : 1.8))) ** 2;
        p += m;
      end
      cost[out_count]  = c / (2 * S);
      power[out_count] = p / (2 * S);
      out_count++;
    end
    if (rst_n && ea_sat) sat_count++;
  end

  bit conv_cma = 0;

  initial begin
    string dir;
    integer fd;
    integer blocks;
    integer cma_blocks;
    integer mu_shift;
    real model_first;
    real model_last;
    real c_first;
    real c_last;
    real p_last;
    bit ok;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/model.txt"}, "r");
    if ($fscanf(fd, "%d %d %d %f %f", blocks, cma_blocks, mu_shift, model_first, model_last) != 5)
      $fatal(1, "bad model.txt");
    $fclose(fd);
    $readmemh({dir, "/spec_x.hex"}, spec_x, 0, blocks - 1);
    $readmemh({dir, "/spec_y.hex"}, spec_y, 0, blocks - 1);
    cfg_mu = mu_shift[4:0];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < blocks; n++) begin
      if (n == cma_blocks) begin
        conv_cma = ea_conv;
        seq_ea_mode <= EA_MODE_RDE;
      end
      cd_valid <= 1'b1;
      cd_x <= spec_x[n];
      cd_y <= spec_y[n];
      @(posedge clk);
    end
    cd_valid <= 1'b0;
    repeat (80) @(posedge clk);

    c_first = 0.0;
    c_last  = 0.0;
    p_last  = 0.0;
    for (int n = 0; n < WINDOW; n++) begin
      c_first += cost[cma_blocks-WINDOW+n] / WINDOW;
      c_last += cost[out_count-WINDOW+n] / WINDOW;
      p_last += power[out_count-WINDOW+n] / WINDOW;
    end

    $display("blocks %0d, CMA up to block %0d, mu 2^-%0d", out_count, cma_blocks, mu_shift);
    $display(
        "ring cost over %0d blocks: end of CMA %.5f (model %.5f), end of RDE %.5f (model %.5f, bound %.3f)",
        WINDOW, c_first, model_first, c_last, model_last, COST_BOUND);
    $display("output power at the end of RDE %.4f (1 +- %.2f), ea_conv %0b", p_last, POWER_TOL,
             ea_conv);
    $display("ea_sat pulses %0d", sat_count);
    $display("ea_conv at the end of CMA with CMA_CONV at 8192 %0b", conv_cma);

    ok = 1;
    if (out_count != blocks) begin
      $display("error: %0d output blocks for %0d input blocks", out_count, blocks);
      ok = 0;
    end
    if (!(c_last < COST_BOUND)) ok = 0;
    if (p_last < 1.0 - POWER_TOL || p_last > 1.0 + POWER_TOL) ok = 0;
    if (!ea_conv) ok = 0;
    if (!conv_cma) ok = 0;
    if (ea_singular) ok = 0;
    if (ok) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
