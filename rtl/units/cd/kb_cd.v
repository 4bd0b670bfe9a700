module kb_cd (
    clk,
    rst_n,
    cfg_cd_psnm,
    cfg_fft_fwd,
    seq_cd_neg,
    tr_valid,
    tr_x,
    tr_y,
    cd_valid,
    cd_x,
    cd_y,
    cd_ready,
    cd_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer SAMP_BUS_W = SPC * 2 * SAMP_W;
  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer BANK_W = NFFT * 2 * COEF_W;

  input wire clk;
  input wire rst_n;
  input wire [F_CD_PSNM_W-1:0] cfg_cd_psnm;
  input wire [F_FFT_SCALE_W-1:0] cfg_fft_fwd;
  input wire seq_cd_neg;
  input wire tr_valid;
  input wire [SAMP_BUS_W-1:0] tr_x;
  input wire [SAMP_BUS_W-1:0] tr_y;
  output wire cd_valid;
  output wire [SPEC_BUS_W-1:0] cd_x;
  output wire [SPEC_BUS_W-1:0] cd_y;
  output wire cd_ready;
  output reg cd_sat;

  wire cd_blk_valid;
  wire [SPEC_BUS_W-1:0] cd_blk_x;
  wire [SPEC_BUS_W-1:0] cd_blk_y;
  wire cd_fft_valid;
  // both transforms run in lockstep and share one valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire cd_fft_valid_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SPEC_BUS_W-1:0] cd_fft_x;
  wire [SPEC_BUS_W-1:0] cd_fft_y;
  wire cd_fft_sat_x;
  wire cd_fft_sat_y;
  wire [BANK_W-1:0] cd_coef;
  wire cd_coef_loaded;
  wire cd_mul_sat;

  // scale bits above the transform size are not used at this build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [F_FFT_SCALE_W-1:0] cd_fft_scale = cfg_fft_fwd;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_cd_block #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_block (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_x(tr_x),
      .tr_y(tr_y),
      .blk_valid(cd_blk_valid),
      .blk_x(cd_blk_x),
      .blk_y(cd_blk_y)
  );

  // forward transforms
  kb_fft #(
      .NPTS(NFFT),
      .W(FFT_W),
      .INVERSE(0)
  ) u_fft_x (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cd_blk_valid),
      .scale(cd_fft_scale[LOG2_NFFT-1:0]),
      .in_data(cd_blk_x),
      .out_valid(cd_fft_valid),
      .out_data(cd_fft_x),
      .sat(cd_fft_sat_x)
  );

  kb_fft #(
      .NPTS(NFFT),
      .W(FFT_W),
      .INVERSE(0)
  ) u_fft_y (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cd_blk_valid),
      .scale(cd_fft_scale[LOG2_NFFT-1:0]),
      .in_data(cd_blk_y),
      .out_valid(cd_fft_valid_y),
      .out_data(cd_fft_y),
      .sat(cd_fft_sat_y)
  );

  kb_cd_coef #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_cd_psnm(cfg_cd_psnm),
      .seq_cd_neg(seq_cd_neg),
      .coef_live(cd_coef),
      .coef_loaded(cd_coef_loaded),
      .coef_ready(cd_ready)
  );

  // blocks ahead of the first bank are dropped
  kb_cd_mult #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_mult (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cd_fft_valid & cd_coef_loaded),
      .spec_x(cd_fft_x),
      .spec_y(cd_fft_y),
      .coef(cd_coef),
      .out_valid(cd_valid),
      .out_x(cd_x),
      .out_y(cd_y),
      .out_sat(cd_mul_sat)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_sat <= 1'b0;
    end else begin
      cd_sat <= cd_fft_sat_x | cd_fft_sat_y | cd_mul_sat;
    end
  end

endmodule
