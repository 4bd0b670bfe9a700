module kb_eq_fold (
    clk,
    rst_n,
    in_valid,
    prod_xx,
    prod_xy,
    prod_yx,
    prod_yy,
    out_valid,
    fold_x,
    fold_y,
    out_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer PROD_W = FFT_W + 5;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer PROD_BUS_W = NFFT * 2 * PROD_W;
  localparam integer HALF_BUS_W = NHALF * 2 * FFT_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [PROD_BUS_W-1:0] prod_xx;
  input wire [PROD_BUS_W-1:0] prod_xy;
  input wire [PROD_BUS_W-1:0] prod_yx;
  input wire [PROD_BUS_W-1:0] prod_yy;
  output reg out_valid;
  output reg [HALF_BUS_W-1:0] fold_x;
  output reg [HALF_BUS_W-1:0] fold_y;
  output reg out_sat;

  reg eq_fold_valid_s1;
  reg [NFFT*2*PAIR_W-1:0] eq_fold_sum_x_s1;
  reg [NFFT*2*PAIR_W-1:0] eq_fold_sum_y_s1;
  wire [HALF_BUS_W-1:0] eq_fold_x_s2;
  wire [HALF_BUS_W-1:0] eq_fold_y_s2;
  wire [4*NHALF-1:0] eq_fold_sat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_fold_valid_s1 <= 1'b0;
      out_valid <= 1'b0;
      out_sat <= 1'b0;
    end else begin
      eq_fold_valid_s1 <= in_valid;
      out_valid <= eq_fold_valid_s1;
      out_sat <= eq_fold_valid_s1 & (|eq_fold_sat_s2);
    end
  end

  genvar k;
  genvar c;
  generate
    // butterfly sums, one per output row and bin
    for (k = 0; k < 2 * NFFT; k = k + 1) begin : g_pair
      always @(posedge clk) begin
        eq_fold_sum_x_s1[PAIR_W*k+:PAIR_W] <= $signed(
            prod_xx[PROD_W*k+:PROD_W]
        ) + $signed(
            prod_xy[PROD_W*k+:PROD_W]
        );
        eq_fold_sum_y_s1[PAIR_W*k+:PAIR_W] <= $signed(
            prod_yx[PROD_W*k+:PROD_W]
        ) + $signed(
            prod_yy[PROD_W*k+:PROD_W]
        );
      end
    end

    // fold onto N/2 bins, one rounding for the whole sum
    for (c = 0; c < 2 * NHALF; c = c + 1) begin : g_fold
      wire signed [SUM_W-1:0] sum_x = $signed(
          eq_fold_sum_x_s1[PAIR_W*c+:PAIR_W]
      ) + $signed(
          eq_fold_sum_x_s1[PAIR_W*(c+2*NHALF)+:PAIR_W]
      );
      wire signed [SUM_W-1:0] sum_y = $signed(
          eq_fold_sum_y_s1[PAIR_W*c+:PAIR_W]
      ) + $signed(
          eq_fold_sum_y_s1[PAIR_W*(c+2*NHALF)+:PAIR_W]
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

endmodule
