module kb_eq_fold (
    clk,
    low_xx,
    low_xy,
    low_yx,
    low_yy,
    high_xx,
    high_xy,
    high_yx,
    high_yy,
    fold_x,
    fold_y,
    sat
);

  `include "kb_widths.vh"

  localparam integer PROD_W = FFT_W + 5;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer SUM_W = PROD_W + 2;

  input wire clk;
  input wire [2*PROD_W-1:0] low_xx;
  input wire [2*PROD_W-1:0] low_xy;
  input wire [2*PROD_W-1:0] low_yx;
  input wire [2*PROD_W-1:0] low_yy;
  input wire [2*PROD_W-1:0] high_xx;
  input wire [2*PROD_W-1:0] high_xy;
  input wire [2*PROD_W-1:0] high_yx;
  input wire [2*PROD_W-1:0] high_yy;
  output reg [2*FFT_W-1:0] fold_x;
  output reg [2*FFT_W-1:0] fold_y;
  output wire sat;

  reg [2*PAIR_W-1:0] eq_fold_low_x_s1;
  reg [2*PAIR_W-1:0] eq_fold_low_y_s1;
  reg [2*PAIR_W-1:0] eq_fold_high_x_s1;
  reg [2*PAIR_W-1:0] eq_fold_high_y_s1;
  wire [2*FFT_W-1:0] eq_fold_x_s2;
  wire [2*FFT_W-1:0] eq_fold_y_s2;
  wire [3:0] eq_fold_sat_s2;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_part
      // butterfly sums, one per output row and bin
      always @(posedge clk) begin
        eq_fold_low_x_s1[PAIR_W*c+:PAIR_W] <= $signed(
            low_xx[PROD_W*c+:PROD_W]
        ) + $signed(
            low_xy[PROD_W*c+:PROD_W]
        );
        eq_fold_low_y_s1[PAIR_W*c+:PAIR_W] <= $signed(
            low_yx[PROD_W*c+:PROD_W]
        ) + $signed(
            low_yy[PROD_W*c+:PROD_W]
        );
        eq_fold_high_x_s1[PAIR_W*c+:PAIR_W] <= $signed(
            high_xx[PROD_W*c+:PROD_W]
        ) + $signed(
            high_xy[PROD_W*c+:PROD_W]
        );
        eq_fold_high_y_s1[PAIR_W*c+:PAIR_W] <= $signed(
            high_yx[PROD_W*c+:PROD_W]
        ) + $signed(
            high_yy[PROD_W*c+:PROD_W]
        );
      end

      // fold onto N/2 bins, one rounding for the whole sum
      wire signed [SUM_W-1:0] sum_x = $signed(
          eq_fold_low_x_s1[PAIR_W*c+:PAIR_W]
      ) + $signed(
          eq_fold_high_x_s1[PAIR_W*c+:PAIR_W]
      );
      wire signed [SUM_W-1:0] sum_y = $signed(
          eq_fold_low_y_s1[PAIR_W*c+:PAIR_W]
      ) + $signed(
          eq_fold_high_y_s1[PAIR_W*c+:PAIR_W]
      );

      kb_round_sat #(
          .IN_W (SUM_W),
          .OUT_W(FFT_W),
          .SHIFT(1)
      ) u_round_x (
          .din (sum_x),
          .dout(eq_fold_x_s2[FFT_W*c+:FFT_W]),
          .sat (eq_fold_sat_s2[2*c])
      );

      kb_round_sat #(
          .IN_W (SUM_W),
          .OUT_W(FFT_W),
          .SHIFT(1)
      ) u_round_y (
          .din (sum_y),
          .dout(eq_fold_y_s2[FFT_W*c+:FFT_W]),
          .sat (eq_fold_sat_s2[2*c+1])
      );
    end
  endgenerate

  always @(posedge clk) begin
    fold_x <= eq_fold_x_s2;
    fold_y <= eq_fold_y_s2;
  end

  assign sat = |eq_fold_sat_s2;

endmodule
