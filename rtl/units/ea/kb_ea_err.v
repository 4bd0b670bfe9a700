module kb_ea_err (
    clk,
    cfg_format,
    rde,
    sym,
    err,
    sat
);

  parameter integer ERR_W = 16;
  parameter integer ERR_FRAC = 11;

  `include "kb_widths.vh"
  `include "kb_enums.vh"

  localparam integer M_W = 16;
  localparam integer M_FRAC = 10;
  localparam integer COARSE_FRAC = 6;
  localparam integer SQ_W = 2 * SYM_W;
  localparam integer SQ_FRAC = 2 * SYM_FRAC;
  localparam integer DIFF_W = SQ_W + 2;
  localparam integer DIFF_SHIFT = SQ_FRAC - M_FRAC;
  localparam integer COARSE_SHIFT = SQ_FRAC - COARSE_FRAC;
  localparam integer COARSE_W = SQ_W - COARSE_SHIFT + 1;
  localparam integer ERR_SHIFT = SYM_FRAC + M_FRAC - ERR_FRAC;

  // squared radii in units of 2^-SQ_FRAC, each raised by half an m LSB for rounding
  localparam integer HALF = 1 << (DIFF_SHIFT - 1);
  localparam integer ONE = 1 << SQ_FRAC;
  localparam integer R2_QPSK = ONE + HALF;
  localparam integer R2_QAM16 = (132 * ONE + 50) / 100 + HALF;
  localparam integer R2_QAM64 = (2436 * ONE + 882) / 1764 + HALF;
  localparam integer RING16_2 = (2 * ONE + 5) / 10 + HALF;
  localparam integer RING16_10 = (10 * ONE + 5) / 10 + HALF;
  localparam integer RING16_18 = (18 * ONE + 5) / 10 + HALF;
  localparam integer RING64_2 = (2 * ONE + 21) / 42 + HALF;
  localparam integer RING64_10 = (10 * ONE + 21) / 42 + HALF;
  localparam integer RING64_18 = (18 * ONE + 21) / 42 + HALF;
  localparam integer RING64_26 = (26 * ONE + 21) / 42 + HALF;
  localparam integer RING64_34 = (34 * ONE + 21) / 42 + HALF;
  localparam integer RING64_50 = (50 * ONE + 21) / 42 + HALF;
  localparam integer RING64_58 = (58 * ONE + 21) / 42 + HALF;
  localparam integer RING64_74 = (74 * ONE + 21) / 42 + HALF;
  localparam integer RING64_98 = (98 * ONE + 21) / 42 + HALF;

  input wire clk;
  input wire [1:0] cfg_format;
  input wire rde;
  input wire [2*SYM_W-1:0] sym;
  output wire [2*ERR_W-1:0] err;
  output wire sat;

  // ring thresholds are midpoints of the squared radii with COARSE_FRAC fraction bits
  function [DIFF_W-1:0] radius;
    input [1:0] format;
    input is_rde;
    input [COARSE_W-1:0] level;
    begin
      if (is_rde && format == FMT_QAM16) begin
        if (level >= 90) radius = RING16_18[DIFF_W-1:0];
        else if (level >= 38) radius = RING16_10[DIFF_W-1:0];
        else radius = RING16_2[DIFF_W-1:0];
      end else if (is_rde && format == FMT_QAM64) begin
        if (level >= 131) radius = RING64_98[DIFF_W-1:0];
        else if (level >= 101) radius = RING64_74[DIFF_W-1:0];
        else if (level >= 82) radius = RING64_58[DIFF_W-1:0];
        else if (level >= 64) radius = RING64_50[DIFF_W-1:0];
        else if (level >= 46) radius = RING64_34[DIFF_W-1:0];
        else if (level >= 34) radius = RING64_26[DIFF_W-1:0];
        else if (level >= 21) radius = RING64_18[DIFF_W-1:0];
        else if (level >= 9) radius = RING64_10[DIFF_W-1:0];
        else radius = RING64_2[DIFF_W-1:0];
      end else if (format == FMT_QAM16) begin
        radius = R2_QAM16[DIFF_W-1:0];
      end else if (format == FMT_QAM64) begin
        radius = R2_QAM64[DIFF_W-1:0];
      end else begin
        radius = R2_QPSK[DIFF_W-1:0];
      end
    end
  endfunction

  wire signed [SYM_W-1:0] sym_re = sym[SYM_W-1:0];
  wire signed [SYM_W-1:0] sym_im = sym[2*SYM_W-1:SYM_W];

  // squares
  reg [SQ_W-1:0] ea_err_sq_re_s1;
  reg [SQ_W-1:0] ea_err_sq_im_s1;
  reg [2*SYM_W-1:0] ea_err_sym_s1;

  always @(posedge clk) begin
    ea_err_sq_re_s1 <= sym_re * sym_re;
    ea_err_sq_im_s1 <= sym_im * sym_im;
    ea_err_sym_s1   <= sym;
  end

  // radius minus |y|^2
  wire [COARSE_W-1:0] ea_err_level_s1 =
      {1'b0, ea_err_sq_re_s1[SQ_W-1:COARSE_SHIFT]} + {1'b0, ea_err_sq_im_s1[SQ_W-1:COARSE_SHIFT]};
  wire [DIFF_W-1:0] ea_err_ring_s1 = radius(cfg_format, rde, ea_err_level_s1);
  wire signed [DIFF_W-1:0] ea_err_diff_s1 = $signed(
      ea_err_ring_s1
  ) - $signed(
      {2'b00, ea_err_sq_re_s1}
  ) - $signed(
      {2'b00, ea_err_sq_im_s1}
  );

  reg signed [M_W-1:0] ea_err_m_s2;
  reg [2*SYM_W-1:0] ea_err_sym_s2;

  // |y|^2 is at most 32, so m stays above -32 and dropping the top bits cannot wrap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF_W-1:0] ea_err_diff_bits = ea_err_diff_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    ea_err_m_s2   <= ea_err_diff_bits[DIFF_SHIFT+:M_W];
    ea_err_sym_s2 <= ea_err_sym_s1;
  end

  // error y * m
  kb_cmul #(
      .A_W  (SYM_W),
      .B_W  (M_W),
      .P_W  (ERR_W),
      .SHIFT(ERR_SHIFT)
  ) u_mul (
      .clk (clk),
      .a_re(ea_err_sym_s2[SYM_W-1:0]),
      .a_im(ea_err_sym_s2[2*SYM_W-1:SYM_W]),
      .b_re(ea_err_m_s2),
      .b_im({M_W{1'b0}}),
      .p_re(err[ERR_W-1:0]),
      .p_im(err[2*ERR_W-1:ERR_W]),
      .sat (sat)
  );

endmodule
