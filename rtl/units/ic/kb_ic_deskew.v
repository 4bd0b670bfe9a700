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
  localparam integer ROUND_SHIFT = COEF_FRAC - DSK_FRAC;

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
  wire [SPC-1:0] dsk_s3_sat;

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

    end
  endgenerate

  // products, sums and rounding, in 16 groups of samples
  localparam integer GROUP = (SPC >= 16) ? SPC / 16 : 1;
  genvar group;
  generate
    for (group = 0; group < SPC / GROUP; group = group + 1) begin : g_group
      kb_ic_fir4 #(
          .COUNT(GROUP),
          .TAP_W(ADC_W),
          .OUT_W(DSK_W),
          .ROUND_SHIFT(ROUND_SHIFT)
      ) u_fir (
          .clk(clk),
          .taps(dsk_s1_taps[group*GROUP*4*ADC_W+:GROUP*4*ADC_W]),
          .coef_0(dsk_coef_0),
          .coef_1(dsk_coef_1),
          .coef_2(dsk_coef_2),
          .coef_3(dsk_coef_3),
          .out_data(out_data[group*GROUP*DSK_W+:GROUP*DSK_W]),
          .sat(dsk_s3_sat[group*GROUP+:GROUP])
      );
    end
  endgenerate

  always @(posedge clk) begin
    sat <= |dsk_s3_sat;
  end

endmodule
