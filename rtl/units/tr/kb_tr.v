module kb_tr (
    clk,
    rst_n,
    seq_tr_en,
    cfg_tr_kp,
    cfg_tr_ki,
    cfg_syn_kp,
    cfg_syn_ki,
    cfg_tr_acq_en,
    cfg_tr_kp_acq,
    cfg_syn_kp_acq,
    cfg_syn_ki_acq,
    cfg_tone_min,
    ic_valid,
    ic_x,
    ic_y,
    tr_valid,
    tr_x,
    tr_y,
    cd_valid,
    cd_x,
    cd_y,
    tr_tone,
    tr_slope_re,
    tr_slope_im,
    tr_lock,
    tr_farrow_mu,
    tr_farrow_sat,
    synth_word,
    synth_valid
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer SAMP_BUS_W = SPC * 2 * SAMP_W;
  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer TONE_W = 16;

  input wire clk;
  input wire rst_n;
  input wire seq_tr_en;
  input wire [F_TR_SHIFT_W-1:0] cfg_tr_kp;
  input wire [F_TR_SHIFT_W-1:0] cfg_tr_ki;
  input wire [F_TR_SHIFT_W-1:0] cfg_syn_kp;
  input wire [F_TR_SHIFT_W-1:0] cfg_syn_ki;
  input wire cfg_tr_acq_en;
  input wire [F_TR_SHIFT_W-1:0] cfg_tr_kp_acq;
  input wire [F_TR_SHIFT_W-1:0] cfg_syn_kp_acq;
  input wire [F_TR_SHIFT_W-1:0] cfg_syn_ki_acq;
  input wire [F_TONE_MIN_W-1:0] cfg_tone_min;
  input wire ic_valid;
  input wire [SAMP_BUS_W-1:0] ic_x;
  input wire [SAMP_BUS_W-1:0] ic_y;
  output wire tr_valid;
  output wire [SAMP_BUS_W-1:0] tr_x;
  output wire [SAMP_BUS_W-1:0] tr_y;
  input wire cd_valid;
  input wire [SPEC_BUS_W-1:0] cd_x;
  input wire [SPEC_BUS_W-1:0] cd_y;
  output wire [TONE_W-1:0] tr_tone;
  output wire signed [SLOPE_W-1:0] tr_slope_re;
  output wire signed [SLOPE_W-1:0] tr_slope_im;
  output wire tr_lock;
  output signed [FARROW_MU_W-1:0] tr_farrow_mu;
  output wire tr_farrow_sat;
  output signed [SYNTH_W-1:0] synth_word;
  output wire synth_valid;

  localparam integer DET_W = 33;
  localparam integer ERR_W = 16;
  localparam integer TONE_PROD_W = 24;

  wire tr_interp_sat;
  wire tr_det_valid;
  wire signed [DET_W-1:0] tr_det_re;
  wire signed [DET_W-1:0] tr_det_im;
  wire signed [ERR_W-1:0] tr_det_err;
  wire [5:0] tr_norm_shift;
  wire [7:0] tr_norm_recip;
  wire tr_det_sat;
  wire tr_loop_sat;
  wire tr_tone_valid;
  wire [4*NHALF*TONE_PROD_W-1:0] tr_tone_re;
  wire [4*NHALF*TONE_PROD_W-1:0] tr_tone_im;
  // a saturated slope sum changes only the sign trial, so it is not added to the flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire tr_slope_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_tr_farrow #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .SAMP_WIDTH(SAMP_W),
      .MU_WIDTH(FARROW_MU_W)
  ) u_farrow (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ic_valid),
      .in_x(ic_x),
      .in_y(ic_y),
      .delay(tr_farrow_mu),
      .out_valid(tr_valid),
      .out_x(tr_x),
      .out_y(tr_y),
      .sat(tr_interp_sat)
  );

  kb_tr_detector #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .BIN_W(FFT_W),
      .DET_W(DET_W),
      .ERR_W(ERR_W),
      .PROD_W(TONE_PROD_W)
  ) u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cd_valid),
      .in_x(cd_x),
      .in_y(cd_y),
      .norm_shift(tr_norm_shift),
      .norm_recip(tr_norm_recip),
      .det_valid(tr_det_valid),
      .det_re(tr_det_re),
      .det_im(tr_det_im),
      .det_err(tr_det_err),
      .sat(tr_det_sat),
      .tone_valid(tr_tone_valid),
      .tone_re(tr_tone_re),
      .tone_im(tr_tone_im)
  );

  kb_tr_slope #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .PROD_W(TONE_PROD_W),
      .OUT_W(SLOPE_W)
  ) u_slope (
      .clk(clk),
      .rst_n(rst_n),
      .tone_valid(tr_tone_valid),
      .tone_re(tr_tone_re),
      .tone_im(tr_tone_im),
      .slope_re(tr_slope_re),
      .slope_im(tr_slope_im),
      .sat(tr_slope_sat)
  );

  kb_tr_loop #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .DET_W(DET_W),
      .ERR_W(ERR_W),
      .MU_WIDTH(FARROW_MU_W),
      .SYNTH_WIDTH(SYNTH_W)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_tr_en),
      .cfg_tr_kp(cfg_tr_kp),
      .cfg_tr_ki(cfg_tr_ki),
      .cfg_syn_kp(cfg_syn_kp),
      .cfg_syn_ki(cfg_syn_ki),
      .cfg_acq_en(cfg_tr_acq_en),
      .cfg_tr_kp_acq(cfg_tr_kp_acq),
      .cfg_syn_kp_acq(cfg_syn_kp_acq),
      .cfg_syn_ki_acq(cfg_syn_ki_acq),
      .cfg_tone_min(cfg_tone_min),
      .det_valid(tr_det_valid),
      .det_re(tr_det_re),
      .det_im(tr_det_im),
      .det_err(tr_det_err),
      .norm_shift(tr_norm_shift),
      .norm_recip(tr_norm_recip),
      .tone(tr_tone),
      .lock(tr_lock),
      .farrow_mu(tr_farrow_mu),
      .farrow_sat(tr_loop_sat),
      .synth_word(synth_word),
      .synth_valid(synth_valid)
  );

  // delay limit, interpolator overflow and detector overflow share the flag
  assign tr_farrow_sat = tr_loop_sat | tr_interp_sat | tr_det_sat;

endmodule
