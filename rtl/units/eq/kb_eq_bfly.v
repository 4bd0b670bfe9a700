module kb_eq_bfly (
    clk,
    rst_n,
    in_valid,
    in_x,
    in_y,
    taps,
    out_valid,
    prod_xx,
    prod_xy,
    prod_yx,
    prod_yy,
    out_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  // products keep one guard bit and never saturate at this width
  localparam integer PROD_W = FFT_W + 5;
  localparam integer PROD_SHIFT = WM_FRAC - 1;
  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer PROD_BUS_W = NFFT * 2 * PROD_W;
  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [SPEC_BUS_W-1:0] in_x;
  input wire [SPEC_BUS_W-1:0] in_y;
  input wire [W_BUS_W-1:0] taps;
  output wire out_valid;
  output wire [PROD_BUS_W-1:0] prod_xx;
  output wire [PROD_BUS_W-1:0] prod_xy;
  output wire [PROD_BUS_W-1:0] prod_yx;
  output wire [PROD_BUS_W-1:0] prod_yy;
  output reg out_sat;

  reg eq_bf_valid_s1;
  reg eq_bf_valid_s2;
  wire [4*NFFT-1:0] eq_bf_sat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_bf_valid_s1 <= 1'b0;
      eq_bf_valid_s2 <= 1'b0;
      out_sat <= 1'b0;
    end else begin
      eq_bf_valid_s1 <= in_valid;
      eq_bf_valid_s2 <= eq_bf_valid_s1;
      out_sat <= eq_bf_valid_s2 & (|eq_bf_sat_s2);
    end
  end

  assign out_valid = eq_bf_valid_s2;

  genvar k;
  generate
    for (k = 0; k < NFFT; k = k + 1) begin : g_bin
      wire [2*FFT_W-1:0] bin_x = in_x[2*FFT_W*k+:2*FFT_W];
      wire [2*FFT_W-1:0] bin_y = in_y[2*FFT_W*k+:2*FFT_W];
      wire [ 2*WM_W-1:0] w_xx = taps[(0*NFFT+k)*2*WM_W+:2*WM_W];
      wire [ 2*WM_W-1:0] w_xy = taps[(1*NFFT+k)*2*WM_W+:2*WM_W];
      wire [ 2*WM_W-1:0] w_yx = taps[(2*NFFT+k)*2*WM_W+:2*WM_W];
      wire [ 2*WM_W-1:0] w_yy = taps[(3*NFFT+k)*2*WM_W+:2*WM_W];

      kb_cmul #(
          .A_W  (FFT_W),
          .B_W  (WM_W),
          .P_W  (PROD_W),
          .SHIFT(PROD_SHIFT)
      ) u_mul_xx (
          .clk (clk),
          .a_re(bin_x[FFT_W-1:0]),
          .a_im(bin_x[2*FFT_W-1:FFT_W]),
          .b_re(w_xx[WM_W-1:0]),
          .b_im(w_xx[2*WM_W-1:WM_W]),
          .p_re(prod_xx[2*PROD_W*k+:PROD_W]),
          .p_im(prod_xx[2*PROD_W*k+PROD_W+:PROD_W]),
          .sat (eq_bf_sat_s2[4*k])
      );

      kb_cmul #(
          .A_W  (FFT_W),
          .B_W  (WM_W),
          .P_W  (PROD_W),
          .SHIFT(PROD_SHIFT)
      ) u_mul_xy (
          .clk (clk),
          .a_re(bin_y[FFT_W-1:0]),
          .a_im(bin_y[2*FFT_W-1:FFT_W]),
          .b_re(w_xy[WM_W-1:0]),
          .b_im(w_xy[2*WM_W-1:WM_W]),
          .p_re(prod_xy[2*PROD_W*k+:PROD_W]),
          .p_im(prod_xy[2*PROD_W*k+PROD_W+:PROD_W]),
          .sat (eq_bf_sat_s2[4*k+1])
      );

      kb_cmul #(
          .A_W  (FFT_W),
          .B_W  (WM_W),
          .P_W  (PROD_W),
          .SHIFT(PROD_SHIFT)
      ) u_mul_yx (
          .clk (clk),
          .a_re(bin_x[FFT_W-1:0]),
          .a_im(bin_x[2*FFT_W-1:FFT_W]),
          .b_re(w_yx[WM_W-1:0]),
          .b_im(w_yx[2*WM_W-1:WM_W]),
          .p_re(prod_yx[2*PROD_W*k+:PROD_W]),
          .p_im(prod_yx[2*PROD_W*k+PROD_W+:PROD_W]),
          .sat (eq_bf_sat_s2[4*k+2])
      );

      kb_cmul #(
          .A_W  (FFT_W),
          .B_W  (WM_W),
          .P_W  (PROD_W),
          .SHIFT(PROD_SHIFT)
      ) u_mul_yy (
          .clk (clk),
          .a_re(bin_y[FFT_W-1:0]),
          .a_im(bin_y[2*FFT_W-1:FFT_W]),
          .b_re(w_yy[WM_W-1:0]),
          .b_im(w_yy[2*WM_W-1:WM_W]),
          .p_re(prod_yy[2*PROD_W*k+:PROD_W]),
          .p_im(prod_yy[2*PROD_W*k+PROD_W+:PROD_W]),
          .sat (eq_bf_sat_s2[4*k+3])
      );
    end
  endgenerate

endmodule
