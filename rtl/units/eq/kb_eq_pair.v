module kb_eq_pair (
    clk,
    low_x,
    low_y,
    high_x,
    high_y,
    low_w,
    high_w,
    fold_x,
    fold_y,
    bfly_sat,
    fold_sat
);

  `include "kb_widths.vh"

  localparam integer PROD_W = FFT_W + 5;
  localparam integer TAP_W = 2 * WM_W;

  input wire clk;
  input wire [2*FFT_W-1:0] low_x;
  input wire [2*FFT_W-1:0] low_y;
  input wire [2*FFT_W-1:0] high_x;
  input wire [2*FFT_W-1:0] high_y;
  // W_xx, W_xy, W_yx and W_yy of the bin, lowest first
  input wire [4*TAP_W-1:0] low_w;
  input wire [4*TAP_W-1:0] high_w;
  output wire [2*FFT_W-1:0] fold_x;
  output wire [2*FFT_W-1:0] fold_y;
  output wire bfly_sat;
  output wire fold_sat;

  wire [2*PROD_W-1:0] eq_low_xx;
  wire [2*PROD_W-1:0] eq_low_xy;
  wire [2*PROD_W-1:0] eq_low_yx;
  wire [2*PROD_W-1:0] eq_low_yy;
  wire [2*PROD_W-1:0] eq_high_xx;
  wire [2*PROD_W-1:0] eq_high_xy;
  wire [2*PROD_W-1:0] eq_high_yx;
  wire [2*PROD_W-1:0] eq_high_yy;
  wire eq_low_sat;
  wire eq_high_sat;

  kb_eq_bfly u_low (
      .clk    (clk),
      .in_x   (low_x),
      .in_y   (low_y),
      .w_xx   (low_w[0*TAP_W+:TAP_W]),
      .w_xy   (low_w[1*TAP_W+:TAP_W]),
      .w_yx   (low_w[2*TAP_W+:TAP_W]),
      .w_yy   (low_w[3*TAP_W+:TAP_W]),
      .prod_xx(eq_low_xx),
      .prod_xy(eq_low_xy),
      .prod_yx(eq_low_yx),
      .prod_yy(eq_low_yy),
      .sat    (eq_low_sat)
  );

  kb_eq_bfly u_high (
      .clk    (clk),
      .in_x   (high_x),
      .in_y   (high_y),
      .w_xx   (high_w[0*TAP_W+:TAP_W]),
      .w_xy   (high_w[1*TAP_W+:TAP_W]),
      .w_yx   (high_w[2*TAP_W+:TAP_W]),
      .w_yy   (high_w[3*TAP_W+:TAP_W]),
      .prod_xx(eq_high_xx),
      .prod_xy(eq_high_xy),
      .prod_yx(eq_high_yx),
      .prod_yy(eq_high_yy),
      .sat    (eq_high_sat)
  );

  assign bfly_sat = eq_low_sat | eq_high_sat;

  kb_eq_fold u_fold (
      .clk    (clk),
      .low_xx (eq_low_xx),
      .low_xy (eq_low_xy),
      .low_yx (eq_low_yx),
      .low_yy (eq_low_yy),
      .high_xx(eq_high_xx),
      .high_xy(eq_high_xy),
      .high_yx(eq_high_yx),
      .high_yy(eq_high_yy),
      .fold_x (fold_x),
      .fold_y (fold_y),
      .sat    (fold_sat)
  );

endmodule
