module kb_ea_sing_det (
    clk,
    taps,
    det_re,
    det_im
);

  `include "kb_widths.vh"

  localparam integer PROD_W = 2 * WM_W + 1;

  input wire clk;
  input wire [8*WM_W-1:0] taps;
  output reg signed [PROD_W:0] det_re;
  output reg signed [PROD_W:0] det_im;

  wire signed [WM_W-1:0] xx_re = taps[0*WM_W+:WM_W];
  wire signed [WM_W-1:0] xx_im = taps[1*WM_W+:WM_W];
  wire signed [WM_W-1:0] xy_re = taps[2*WM_W+:WM_W];
  wire signed [WM_W-1:0] xy_im = taps[3*WM_W+:WM_W];
  wire signed [WM_W-1:0] yx_re = taps[4*WM_W+:WM_W];
  wire signed [WM_W-1:0] yx_im = taps[5*WM_W+:WM_W];
  wire signed [WM_W-1:0] yy_re = taps[6*WM_W+:WM_W];
  wire signed [WM_W-1:0] yy_im = taps[7*WM_W+:WM_W];

  // det W = xx yy - xy yx
  always @(posedge clk) begin
    det_re <= xx_re * yy_re - xx_im * yy_im - xy_re * yx_re + xy_im * yx_im;
    det_im <= xx_re * yy_im + xx_im * yy_re - xy_re * yx_im - xy_im * yx_re;
  end

endmodule
