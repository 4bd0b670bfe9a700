module kb_cd_mult (
    clk,
    rst_n,
    in_valid,
    spec_x,
    spec_y,
    coef,
    out_valid,
    out_x,
    out_y,
    out_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer BANK_W = NFFT * 2 * COEF_W;
  localparam integer COEF_FRAC = COEF_W - 2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [SPEC_BUS_W-1:0] spec_x;
  input wire [SPEC_BUS_W-1:0] spec_y;
  input wire [BANK_W-1:0] coef;
  output wire out_valid;
  output wire [SPEC_BUS_W-1:0] out_x;
  output wire [SPEC_BUS_W-1:0] out_y;
  output reg out_sat;

  reg cd_mul_valid_s1;
  reg cd_mul_valid_s2;
  wire [2*NFFT-1:0] cd_mul_sat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_mul_valid_s1 <= 1'b0;
      cd_mul_valid_s2 <= 1'b0;
      out_sat <= 1'b0;
    end else begin
      cd_mul_valid_s1 <= in_valid;
      cd_mul_valid_s2 <= cd_mul_valid_s1;
      out_sat <= cd_mul_valid_s2 & (|cd_mul_sat_s2);
    end
  end

  assign out_valid = cd_mul_valid_s2;

  genvar k;
  generate
    for (k = 0; k < NFFT; k = k + 1) begin : g_bin
      kb_cmul #(
          .A_W  (FFT_W),
          .B_W  (COEF_W),
          .P_W  (FFT_W),
          .SHIFT(COEF_FRAC)
      ) u_mul_x (
          .clk (clk),
          .a_re(spec_x[2*FFT_W*k+:FFT_W]),
          .a_im(spec_x[2*FFT_W*k+FFT_W+:FFT_W]),
          .b_re(coef[2*COEF_W*k+:COEF_W]),
          .b_im(coef[2*COEF_W*k+COEF_W+:COEF_W]),
          .p_re(out_x[2*FFT_W*k+:FFT_W]),
          .p_im(out_x[2*FFT_W*k+FFT_W+:FFT_W]),
          .sat (cd_mul_sat_s2[2*k])
      );

      kb_cmul #(
          .A_W  (FFT_W),
          .B_W  (COEF_W),
          .P_W  (FFT_W),
          .SHIFT(COEF_FRAC)
      ) u_mul_y (
          .clk (clk),
          .a_re(spec_y[2*FFT_W*k+:FFT_W]),
          .a_im(spec_y[2*FFT_W*k+FFT_W+:FFT_W]),
          .b_re(coef[2*COEF_W*k+:COEF_W]),
          .b_im(coef[2*COEF_W*k+COEF_W+:COEF_W]),
          .p_re(out_y[2*FFT_W*k+:FFT_W]),
          .p_im(out_y[2*FFT_W*k+FFT_W+:FFT_W]),
          .sat (cd_mul_sat_s2[2*k+1])
      );
    end
  endgenerate

endmodule
