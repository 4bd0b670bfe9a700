module kb_ic_fir4 #(
    parameter integer COUNT = 16,
    parameter integer TAP_W = 8,
    parameter integer OUT_W = 13,
    parameter integer ROUND_SHIFT = 10
) (
    input  wire                            clk,
    input  wire        [COUNT*4*TAP_W-1:0] taps,
    input  wire signed [             15:0] coef_0,
    input  wire signed [             15:0] coef_1,
    input  wire signed [             15:0] coef_2,
    input  wire signed [             15:0] coef_3,
    output wire        [  COUNT*OUT_W-1:0] out_data,
    output wire        [        COUNT-1:0] sat
);

  localparam integer PROD_W = TAP_W + 16;
  localparam integer ACC_W = PROD_W + 3;
  localparam signed [ACC_W-1:0] HALF = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (ROUND_SHIFT - 1);

  genvar sample;
  generate
    for (sample = 0; sample < COUNT; sample = sample + 1) begin : g_sample
      wire signed [ TAP_W-1:0] fir_tap_0 = taps[(4*sample+0)*TAP_W+:TAP_W];
      wire signed [ TAP_W-1:0] fir_tap_1 = taps[(4*sample+1)*TAP_W+:TAP_W];
      wire signed [ TAP_W-1:0] fir_tap_2 = taps[(4*sample+2)*TAP_W+:TAP_W];
      wire signed [ TAP_W-1:0] fir_tap_3 = taps[(4*sample+3)*TAP_W+:TAP_W];

      // products
      reg signed  [PROD_W-1:0] fir_prod_0;
      reg signed  [PROD_W-1:0] fir_prod_1;
      reg signed  [PROD_W-1:0] fir_prod_2;
      reg signed  [PROD_W-1:0] fir_prod_3;

      always @(posedge clk) begin
        fir_prod_0 <= fir_tap_0 * coef_0;
        fir_prod_1 <= fir_tap_1 * coef_1;
        fir_prod_2 <= fir_tap_2 * coef_2;
        fir_prod_3 <= fir_tap_3 * coef_3;
      end

      // rounding half is folded into the sum to keep one carry chain in the stage
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] fir_sum = {{3{fir_prod_0[PROD_W-1]}}, fir_prod_0}
          + {{3{fir_prod_1[PROD_W-1]}}, fir_prod_1}
          + {{3{fir_prod_2[PROD_W-1]}}, fir_prod_2}
          + {{3{fir_prod_3[PROD_W-1]}}, fir_prod_3}
          + HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ACC_W-ROUND_SHIFT-1:0] fir_sum_top = fir_sum[ACC_W-1:ROUND_SHIFT];
      wire [OUT_W-1:0] fir_round;
      wire fir_round_sat;

      kb_round_sat #(
          .IN_W (ACC_W - ROUND_SHIFT),
          .OUT_W(OUT_W),
          .SHIFT(0)
      ) u_round (
          .din (fir_sum_top),
          .dout(fir_round),
          .sat (fir_round_sat)
      );

      reg [OUT_W-1:0] fir_out;
      reg fir_sat;

      always @(posedge clk) begin
        fir_out <= fir_round;
        fir_sat <= fir_round_sat;
      end

      assign out_data[sample*OUT_W+:OUT_W] = fir_out;
      assign sat[sample] = fir_sat;
    end
  endgenerate

endmodule
