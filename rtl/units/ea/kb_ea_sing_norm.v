module kb_ea_sing_norm (
    clk,
    taps,
    norm
);

  `include "kb_widths.vh"

  localparam integer PROD_W = 2 * WM_W + 1;

  input wire clk;
  input wire [8*WM_W-1:0] taps;
  output reg [PROD_W+1:0] norm;

  wire signed [WM_W-1:0] xx_re = taps[0*WM_W+:WM_W];
  wire signed [WM_W-1:0] xx_im = taps[1*WM_W+:WM_W];
  wire signed [WM_W-1:0] xy_re = taps[2*WM_W+:WM_W];
  wire signed [WM_W-1:0] xy_im = taps[3*WM_W+:WM_W];
  wire signed [WM_W-1:0] yx_re = taps[4*WM_W+:WM_W];
  wire signed [WM_W-1:0] yx_im = taps[5*WM_W+:WM_W];
  wire signed [WM_W-1:0] yy_re = taps[6*WM_W+:WM_W];
  wire signed [WM_W-1:0] yy_im = taps[7*WM_W+:WM_W];

  // half the squared norm
  always @(posedge clk) begin
    norm <= (xx_re * xx_re + xx_im * xx_im + xy_re * xy_re + xy_im * xy_im +
             yx_re * yx_re + yx_im * yx_im + yy_re * yy_re + yy_im * yy_im) >>> 1;
  end

endmodule
