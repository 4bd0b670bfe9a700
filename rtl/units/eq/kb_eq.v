module kb_eq (
    clk,
    rst_n,
    cfg_fft_inv,
    cd_valid,
    cd_x,
    cd_y,
    ea_w,
    eq_valid,
    eq_x,
    eq_y,
    eq_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer HALF_BUS_W = NHALF * 2 * FFT_W;
  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;
  localparam integer TAP_W = 2 * WM_W;

  input wire clk;
  input wire rst_n;
  input wire [F_FFT_SCALE_W-1:0] cfg_fft_inv;
  input wire cd_valid;
  input wire [SPEC_BUS_W-1:0] cd_x;
  input wire [SPEC_BUS_W-1:0] cd_y;
  input wire [W_BUS_W-1:0] ea_w;
  output wire eq_valid;
  output wire [SYM_BUS_W-1:0] eq_x;
  output wire [SYM_BUS_W-1:0] eq_y;
  output reg eq_sat;

  reg eq_bf_valid_s1;
  reg eq_bf_valid_s2;
  reg eq_bf_sat;
  reg eq_fold_valid_s1;
  reg eq_fold_valid;
  reg eq_fold_sat;
  wire [NHALF-1:0] eq_pair_bf_sat;
  wire [NHALF-1:0] eq_pair_fold_sat;
  wire [HALF_BUS_W-1:0] eq_fold_x;
  wire [HALF_BUS_W-1:0] eq_fold_y;
  wire eq_inv_sat_x;
  wire eq_inv_sat_y;

  // the two inverse transforms run in lockstep, and the upper scale bits are unused at this build
  /* verilator lint_off UNUSEDSIGNAL */
  wire eq_valid_y;
  wire [F_FFT_SCALE_W-1:0] eq_inv_scale = cfg_fft_inv;
  /* verilator lint_on UNUSEDSIGNAL */

  // butterfly products, then the fold onto N/2 bins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_bf_valid_s1 <= 1'b0;
      eq_bf_valid_s2 <= 1'b0;
      eq_bf_sat <= 1'b0;
      eq_fold_valid_s1 <= 1'b0;
      eq_fold_valid <= 1'b0;
      eq_fold_sat <= 1'b0;
    end else begin
      eq_bf_valid_s1 <= cd_valid;
      eq_bf_valid_s2 <= eq_bf_valid_s1;
      eq_bf_sat <= eq_bf_valid_s2 & (|eq_pair_bf_sat);
      eq_fold_valid_s1 <= eq_bf_valid_s2;
      eq_fold_valid <= eq_fold_valid_s1;
      eq_fold_sat <= eq_fold_valid_s1 & (|eq_pair_fold_sat);
    end
  end

  // bins b and b + N/2 fold onto bin b
  genvar b;
  generate
    for (b = 0; b < NHALF; b = b + 1) begin : g_pair
      kb_eq_pair u_pair (
          .clk     (clk),
          .low_x   (cd_x[2*FFT_W*b+:2*FFT_W]),
          .low_y   (cd_y[2*FFT_W*b+:2*FFT_W]),
          .high_x  (cd_x[2*FFT_W*(b+NHALF)+:2*FFT_W]),
          .high_y  (cd_y[2*FFT_W*(b+NHALF)+:2*FFT_W]),
          .low_w   ({
            ea_w[(3*NFFT+b)*TAP_W+:TAP_W],
            ea_w[(2*NFFT+b)*TAP_W+:TAP_W],
            ea_w[(1*NFFT+b)*TAP_W+:TAP_W],
            ea_w[b*TAP_W+:TAP_W]
          }),
          .high_w  ({
            ea_w[(3*NFFT+b+NHALF)*TAP_W+:TAP_W],
            ea_w[(2*NFFT+b+NHALF)*TAP_W+:TAP_W],
            ea_w[(1*NFFT+b+NHALF)*TAP_W+:TAP_W],
            ea_w[(b+NHALF)*TAP_W+:TAP_W]
          }),
          .fold_x  (eq_fold_x[2*FFT_W*b+:2*FFT_W]),
          .fold_y  (eq_fold_y[2*FFT_W*b+:2*FFT_W]),
          .bfly_sat(eq_pair_bf_sat[b]),
          .fold_sat(eq_pair_fold_sat[b])
      );
    end
  endgenerate

  kb_eq_ifft #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ifft_x (
      .clk(clk),
      .rst_n(rst_n),
      .scale(eq_inv_scale[LOG2_NHALF-1:0]),
      .in_valid(eq_fold_valid),
      .in_data(eq_fold_x),
      .out_valid(eq_valid),
      .out_data(eq_x),
      .out_sat(eq_inv_sat_x)
  );

  kb_eq_ifft #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ifft_y (
      .clk(clk),
      .rst_n(rst_n),
      .scale(eq_inv_scale[LOG2_NHALF-1:0]),
      .in_valid(eq_fold_valid),
      .in_data(eq_fold_y),
      .out_valid(eq_valid_y),
      .out_data(eq_y),
      .out_sat(eq_inv_sat_y)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_sat <= 1'b0;
    end else begin
      eq_sat <= eq_bf_sat | eq_fold_sat | eq_inv_sat_x | eq_inv_sat_y;
    end
  end

endmodule
