module kb_eq (
    clk,
    rst_n,
    cfg_fft_inv,
    cd_valid,
    cd_x,
    cd_y,
    ea_w,
    eq_valid,
    eq_x,
    eq_y,
    eq_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer PROD_W = FFT_W + 5;
  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer PROD_BUS_W = NFFT * 2 * PROD_W;
  localparam integer HALF_BUS_W = NHALF * 2 * FFT_W;
  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;

  input wire clk;
  input wire rst_n;
  input wire [F_FFT_SCALE_W-1:0] cfg_fft_inv;
  input wire cd_valid;
  input wire [SPEC_BUS_W-1:0] cd_x;
  input wire [SPEC_BUS_W-1:0] cd_y;
  input wire [W_BUS_W-1:0] ea_w;
  output wire eq_valid;
  output wire [SYM_BUS_W-1:0] eq_x;
  output wire [SYM_BUS_W-1:0] eq_y;
  output reg eq_sat;

  wire eq_bf_valid;
  wire [PROD_BUS_W-1:0] eq_prod_xx;
  wire [PROD_BUS_W-1:0] eq_prod_xy;
  wire [PROD_BUS_W-1:0] eq_prod_yx;
  wire [PROD_BUS_W-1:0] eq_prod_yy;
  wire eq_bf_sat;
  wire eq_fold_valid;
  wire [HALF_BUS_W-1:0] eq_fold_x;
  wire [HALF_BUS_W-1:0] eq_fold_y;
  wire eq_fold_sat;
  wire eq_inv_sat_x;
  wire eq_inv_sat_y;

  // the two inverse transforms run in lockstep, and the upper scale bits are unused at this build
  /* verilator lint_off UNUSEDSIGNAL */
  wire eq_valid_y;
  wire [F_FFT_SCALE_W-1:0] eq_inv_scale = cfg_fft_inv;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_eq_bfly #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_bfly (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cd_valid),
      .in_x(cd_x),
      .in_y(cd_y),
      .taps(ea_w),
      .out_valid(eq_bf_valid),
      .prod_xx(eq_prod_xx),
      .prod_xy(eq_prod_xy),
      .prod_yx(eq_prod_yx),
      .prod_yy(eq_prod_yy),
      .out_sat(eq_bf_sat)
  );

  kb_eq_fold #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_fold (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eq_bf_valid),
      .prod_xx(eq_prod_xx),
      .prod_xy(eq_prod_xy),
      .prod_yx(eq_prod_yx),
      .prod_yy(eq_prod_yy),
      .out_valid(eq_fold_valid),
      .fold_x(eq_fold_x),
      .fold_y(eq_fold_y),
      .out_sat(eq_fold_sat)
  );

  kb_eq_ifft #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ifft_x (
      .clk(clk),
      .rst_n(rst_n),
      .scale(eq_inv_scale[LOG2_NHALF-1:0]),
      .in_valid(eq_fold_valid),
      .in_data(eq_fold_x),
      .out_valid(eq_valid),
      .out_data(eq_x),
      .out_sat(eq_inv_sat_x)
  );

  kb_eq_ifft #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ifft_y (
      .clk(clk),
      .rst_n(rst_n),
      .scale(eq_inv_scale[LOG2_NHALF-1:0]),
      .in_valid(eq_fold_valid),
      .in_data(eq_fold_y),
      .out_valid(eq_valid_y),
      .out_data(eq_y),
      .out_sat(eq_inv_sat_y)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_sat <= 1'b0;
    end else begin
      eq_sat <= eq_bf_sat | eq_fold_sat | eq_inv_sat_x | eq_inv_sat_y;
    end
  end

endmodule
