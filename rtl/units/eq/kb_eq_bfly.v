module kb_eq_bfly (
    clk,
    in_x,
    in_y,
    w_xx,
    w_xy,
    w_yx,
    w_yy,
    prod_xx,
    prod_xy,
    prod_yx,
    prod_yy,
    sat
);

  `include "kb_widths.vh"

  // products keep one guard bit and never saturate at this width
  localparam integer PROD_W = FFT_W + 5;
  localparam integer PROD_SHIFT = WM_FRAC - 1;

  input wire clk;
  input wire [2*FFT_W-1:0] in_x;
  input wire [2*FFT_W-1:0] in_y;
  input wire [2*WM_W-1:0] w_xx;
  input wire [2*WM_W-1:0] w_xy;
  input wire [2*WM_W-1:0] w_yx;
  input wire [2*WM_W-1:0] w_yy;
  output wire [2*PROD_W-1:0] prod_xx;
  output wire [2*PROD_W-1:0] prod_xy;
  output wire [2*PROD_W-1:0] prod_yx;
  output wire [2*PROD_W-1:0] prod_yy;
  output wire sat;

  wire [3:0] eq_bf_sat_s2;

  kb_cmul #(
      .A_W  (FFT_W),
      .B_W  (WM_W),
      .P_W  (PROD_W),
      .SHIFT(PROD_SHIFT)
  ) u_mul_xx (
      .clk (clk),
      .a_re(in_x[FFT_W-1:0]),
      .a_im(in_x[2*FFT_W-1:FFT_W]),
      .b_re(w_xx[WM_W-1:0]),
      .b_im(w_xx[2*WM_W-1:WM_W]),
      .p_re(prod_xx[PROD_W-1:0]),
      .p_im(prod_xx[2*PROD_W-1:PROD_W]),
      .sat (eq_bf_sat_s2[0])
  );

  kb_cmul #(
      .A_W  (FFT_W),
      .B_W  (WM_W),
      .P_W  (PROD_W),
      .SHIFT(PROD_SHIFT)
  ) u_mul_xy (
      .clk (clk),
      .a_re(in_y[FFT_W-1:0]),
      .a_im(in_y[2*FFT_W-1:FFT_W]),
      .b_re(w_xy[WM_W-1:0]),
      .b_im(w_xy[2*WM_W-1:WM_W]),
      .p_re(prod_xy[PROD_W-1:0]),
      .p_im(prod_xy[2*PROD_W-1:PROD_W]),
      .sat (eq_bf_sat_s2[1])
  );

  kb_cmul #(
      .A_W  (FFT_W),
      .B_W  (WM_W),
      .P_W  (PROD_W),
      .SHIFT(PROD_SHIFT)
  ) u_mul_yx (
      .clk (clk),
      .a_re(in_x[FFT_W-1:0]),
      .a_im(in_x[2*FFT_W-1:FFT_W]),
      .b_re(w_yx[WM_W-1:0]),
      .b_im(w_yx[2*WM_W-1:WM_W]),
      .p_re(prod_yx[PROD_W-1:0]),
      .p_im(prod_yx[2*PROD_W-1:PROD_W]),
      .sat (eq_bf_sat_s2[2])
  );

  kb_cmul #(
      .A_W  (FFT_W),
      .B_W  (WM_W),
      .P_W  (PROD_W),
      .SHIFT(PROD_SHIFT)
  ) u_mul_yy (
      .clk (clk),
      .a_re(in_y[FFT_W-1:0]),
      .a_im(in_y[2*FFT_W-1:FFT_W]),
      .b_re(w_yy[WM_W-1:0]),
      .b_im(w_yy[2*WM_W-1:WM_W]),
      .p_re(prod_yy[PROD_W-1:0]),
      .p_im(prod_yy[2*PROD_W-1:PROD_W]),
      .sat (eq_bf_sat_s2[3])
  );

  assign sat = |eq_bf_sat_s2;

endmodule
