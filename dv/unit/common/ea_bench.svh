  parameter integer SYMS_PER_CLK = 32;
  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"

  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg cd_valid = 1'b0;
  reg [SPEC_BUS_W-1:0] cd_x = '0;
  reg [SPEC_BUS_W-1:0] cd_y = '0;
  reg [1:0] cfg_format = FMT_QPSK;
  reg [5:0] cfg_eq_taps = 6'd16;
  reg [4:0] cfg_mu = 5'd7;
  reg [4:0] cfg_mu_dd = 5'd7;
  reg [4:0] cfg_nu = 5'd0;
  reg [8:0] cfg_fft_err = 9'h055;
  reg [7:0] cfg_sing_thresh = 8'd32;
  reg [1:0] seq_ea_mode = EA_MODE_CMA;
  reg seq_ea_seed = 1'b0;
  reg fs_dd_valid = 1'b0;
  reg [SYM_BUS_W-1:0] fs_dd_x = '0;
  reg [SYM_BUS_W-1:0] fs_dd_y = '0;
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
      .cfg_format(cfg_format),
      .cfg_eq_taps(cfg_eq_taps),
      .cfg_mu(cfg_mu),
      .cfg_mu_dd(cfg_mu_dd),
      .cfg_nu(cfg_nu),
      .cfg_cma_conv(16'd8192),
      .cfg_cons_period(8'd16),
      .cfg_fft_err(cfg_fft_err),
      .cfg_fft_cons(9'h0AA),
      .cfg_sing_thresh(cfg_sing_thresh),
      .cfg_center_win(6'd16),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(seq_ea_seed),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .fs_dd_valid(fs_dd_valid),
      .fs_dd_x(fs_dd_x),
      .fs_dd_y(fs_dd_y),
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

  task automatic read_spectra(input string dir, input integer blocks);
    $readmemh({dir, "/spec_x.hex"}, spec_x, 0, blocks - 1);
    $readmemh({dir, "/spec_y.hex"}, spec_y, 0, blocks - 1);
  endtask

  task automatic send_block(input integer n);
    cd_valid <= 1'b1;
    cd_x <= spec_x[n];
    cd_y <= spec_y[n];
    @(posedge clk);
  endtask

  // |y|^2 of output symbol i, X symbols first
  function automatic real symbol_power(input integer i);
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
    if (i < S) begin
      re = eq_x[2*SYM_W*i+:SYM_W];
      im = eq_x[2*SYM_W*i+SYM_W+:SYM_W];
    end else begin
      re = eq_y[2*SYM_W*(i-S)+:SYM_W];
      im = eq_y[2*SYM_W*(i-S)+SYM_W+:SYM_W];
    end
    return (real'(re) ** 2 + real'(im) ** 2) / real'(1 << (2 * SYM_FRAC));
  endfunction
