module kb_ic_deskew #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer DSK_W = 13
) (
    input  wire                            clk,
    input  wire                            in_valid,
    input  wire [    8*2*SYMS_PER_CLK-1:0] in_data,
    input  wire [                     3:0] skew_int,
    input  wire [                     7:0] skew_frac,
    output wire [DSK_W*2*SYMS_PER_CLK-1:0] out_data,
    output reg                             sat
);

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer DSK_FRAC = 4;
  localparam integer COEF_FRAC = 14;
  localparam integer PROD_W = ADC_W + 16;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer ROUND_SHIFT = COEF_FRAC - DSK_FRAC;
  localparam signed [ACC_W-1:0] HALF = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (ROUND_SHIFT - 1);

  wire signed [15:0] dsk_coef_0;
  wire signed [15:0] dsk_coef_1;
  wire signed [15:0] dsk_coef_2;
  wire signed [15:0] dsk_coef_3;

  kb_ic_lagrange #(
      .MU_W(8)
  ) u_lagrange (
      .clk(clk),
      .mu(skew_frac),
      .coef_0(dsk_coef_0),
      .coef_1(dsk_coef_1),
      .coef_2(dsk_coef_2),
      .coef_3(dsk_coef_3)
  );

  // last valid word supplies the history
  reg [ADC_W*SPC-1:0] dsk_prev;

  always @(posedge clk) begin
    if (in_valid) begin
      dsk_prev <= in_data;
    end
  end

  wire [2*ADC_W*SPC-1:0] dsk_window = {in_data, dsk_prev};

  reg [4*ADC_W*SPC-1:0] dsk_s1_taps;
  reg [4*PROD_W*SPC-1:0] dsk_s2_prod;
  reg [SPC-1:0] dsk_s3_sat;

  genvar sample;
  genvar node;
  generate
    for (sample = 0; sample < SPC; sample = sample + 1) begin : g_sample
      // node taps at delays skew_int to skew_int + 3
      for (node = 0; node < 4; node = node + 1) begin : g_node
        localparam integer INDEX_BASE = SPC + sample - node;
        wire [31:0] dsk_index = INDEX_BASE - {28'd0, skew_int};
        always @(posedge clk) begin
          dsk_s1_taps[(4*sample+node)*ADC_W+:ADC_W] <= dsk_window[dsk_index*ADC_W+:ADC_W];
        end
      end

      wire signed [ADC_W-1:0] dsk_tap_0 = dsk_s1_taps[(4*sample+0)*ADC_W+:ADC_W];
      wire signed [ADC_W-1:0] dsk_tap_1 = dsk_s1_taps[(4*sample+1)*ADC_W+:ADC_W];
      wire signed [ADC_W-1:0] dsk_tap_2 = dsk_s1_taps[(4*sample+2)*ADC_W+:ADC_W];
      wire signed [ADC_W-1:0] dsk_tap_3 = dsk_s1_taps[(4*sample+3)*ADC_W+:ADC_W];

      always @(posedge clk) begin
        dsk_s2_prod[(4*sample+0)*PROD_W+:PROD_W] <= dsk_tap_0 * dsk_coef_0;
        dsk_s2_prod[(4*sample+1)*PROD_W+:PROD_W] <= dsk_tap_1 * dsk_coef_1;
        dsk_s2_prod[(4*sample+2)*PROD_W+:PROD_W] <= dsk_tap_2 * dsk_coef_2;
        dsk_s2_prod[(4*sample+3)*PROD_W+:PROD_W] <= dsk_tap_3 * dsk_coef_3;
      end

      wire signed [PROD_W-1:0] dsk_prod_0 = dsk_s2_prod[(4*sample+0)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] dsk_prod_1 = dsk_s2_prod[(4*sample+1)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] dsk_prod_2 = dsk_s2_prod[(4*sample+2)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] dsk_prod_3 = dsk_s2_prod[(4*sample+3)*PROD_W+:PROD_W];
      // rounding half is folded into the sum to keep one carry chain in the stage
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] dsk_s2_sum = {{3{dsk_prod_0[PROD_W-1]}}, dsk_prod_0}
              + {{3{dsk_prod_1[PROD_W-1]}}, dsk_prod_1}
              + {{3{dsk_prod_2[PROD_W-1]}}, dsk_prod_2}
              + {{3{dsk_prod_3[PROD_W-1]}}, dsk_prod_3}
              + HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ACC_W-ROUND_SHIFT-1:0] dsk_s2_sum_top = dsk_s2_sum[ACC_W-1:ROUND_SHIFT];
      wire [DSK_W-1:0] dsk_s2_round;
      wire dsk_s2_sat;

      kb_round_sat #(
          .IN_W (ACC_W - ROUND_SHIFT),
          .OUT_W(DSK_W),
          .SHIFT(0)
      ) u_round (
          .din (dsk_s2_sum_top),
          .dout(dsk_s2_round),
          .sat (dsk_s2_sat)
      );

      reg [DSK_W-1:0] dsk_s3_out;
      always @(posedge clk) begin
        dsk_s3_out <= dsk_s2_round;
        dsk_s3_sat[sample] <= dsk_s2_sat;
      end
      assign out_data[sample*DSK_W+:DSK_W] = dsk_s3_out;
    end
  endgenerate

  always @(posedge clk) begin
    sat <= |dsk_s3_sat;
  end

endmodule
