module kb_rx #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,

    input wire adc_valid,
    input wire [8*2*SYMS_PER_CLK-1:0] adc_xi,
    input wire [8*2*SYMS_PER_CLK-1:0] adc_xq,
    input wire [8*2*SYMS_PER_CLK-1:0] adc_yi,
    input wire [8*2*SYMS_PER_CLK-1:0] adc_yq,

    output wire [23:0] synth_word,
    output wire synth_valid,

    output wire llr_valid,
    output wire llr_sof,
    output wire [8*12*SYMS_PER_CLK-1:0] llr_data,

    input wire pclk,
    input wire presetn,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire pready,
    output wire [31:0] prdata,
    output wire pslverr,
    output wire irq
);

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"

  localparam integer SAMP_BUS_W = SPC * 2 * SAMP_W;
  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;

  // core reset and active configuration
  wire core_rst_n;
  wire ctl_epoch;
  wire [1:0] cfg_format;
  wire signed [17:0] seq_cd_psnm;
  wire [8:0] cfg_pilot_k;
  wire [11:0] cfg_sf_words;
  wire [6:0] cfg_train_words;
  wire [3:0] cfg_fs_miss;
  wire [3:0] cfg_fs_hits;
  wire [7:0] cfg_fs_thresh;
  wire [15:0] cfg_skew_int;
  wire [31:0] cfg_skew_frac;
  wire [3:0] cfg_dc_shift;
  wire [3:0] cfg_agc_shift;
  wire [3:0] cfg_gs_shift;
  wire [4:0] cfg_tr_kp;
  wire [4:0] cfg_tr_ki;
  wire [4:0] cfg_syn_kp;
  wire [4:0] cfg_syn_ki;
  wire cfg_tr_acq_en;
  wire [4:0] cfg_tr_kp_acq;
  wire [4:0] cfg_syn_kp_acq;
  wire [4:0] cfg_syn_ki_acq;
  wire [5:0] cfg_eq_taps;
  wire [4:0] cfg_mu;
  wire [4:0] cfg_nu;
  wire [4:0] cfg_mu_dd;
  wire [7:0] cfg_cons_period;
  wire [15:0] cfg_cma_conv;
  wire [4:0] cfg_fine_kp;
  wire [4:0] cfg_fine_ki;
  wire [3:0] cfg_coarse_avg;
  wire [7:0] cfg_long_lag;
  wire [5:0] cfg_angles;
  wire [5:0] cfg_bps_win;
  wire [3:0] cfg_slip_m;
  wire [15:0] cfg_pherr_bound;
  wire [15:0] cfg_tone_min;
  wire [8:0] cfg_fft_fwd;
  wire [8:0] cfg_fft_inv;
  wire [8:0] cfg_fft_err;
  wire [8:0] cfg_fft_cons;
  wire [7:0] cfg_sing_thresh;
  wire [5:0] cfg_center_win;

  // sequencer controls
  wire seq_run;
  wire seq_cd_neg;
  wire seq_tr_en;
  wire [1:0] seq_ea_mode;
  wire seq_ea_seed;
  wire seq_fs_en;
  wire seq_fr_en;
  wire seq_cpr_en;
  wire seq_dm_en;

  // unit status and events
  wire ic_underrun;
  wire ic_sat;
  wire ic_ready;
  wire cd_ready;
  wire cd_sat;
  wire [15:0] tr_tone;
  wire signed [SLOPE_W-1:0] tr_slope_re;
  wire signed [SLOPE_W-1:0] tr_slope_im;
  wire tr_lock;
  wire tr_farrow_sat;
  wire signed [FARROW_MU_W-1:0] tr_farrow_mu;
  wire eq_sat;
  wire ea_conv;
  wire ea_singular;
  wire ea_center_fault;
  wire [15:0] ea_dgd;
  wire ea_sat;
  wire fs_lock;
  wire fs_train_word;
  wire fs_swap;
  wire fs_conj_x;
  wire fs_conj_y;
  wire signed [LOG2_S+1:0] fs_skew;
  wire fr_lock;
  wire signed [NCO_W-1:0] fr_freq;
  wire cpr_lock;
  wire cpr_slip_x;
  wire cpr_slip_y;
  wire [4:0] cpr_pherr_num;
  wire [15:0] dm_snr;
  wire [7:0] dm_pilot_bits;
  wire [7:0] dm_pilot_errs;

  // data path
  wire ic_valid;
  wire [SAMP_BUS_W-1:0] ic_x;
  wire [SAMP_BUS_W-1:0] ic_y;
  wire tr_valid;
  wire [SAMP_BUS_W-1:0] tr_x;
  wire [SAMP_BUS_W-1:0] tr_y;
  wire cd_valid;
  wire [SPEC_BUS_W-1:0] cd_x;
  wire [SPEC_BUS_W-1:0] cd_y;
  wire [W_BUS_W-1:0] ea_w;
  wire eq_valid;
  wire [SYM_BUS_W-1:0] eq_x;
  wire [SYM_BUS_W-1:0] eq_y;
  wire fs_valid;
  wire fs_sof;
  wire fs_epoch;
  wire [SYM_BUS_W-1:0] fs_x;
  wire [SYM_BUS_W-1:0] fs_y;
  wire [S*TAG_W-1:0] fs_tag;
  wire [S*REF_W-1:0] fs_ref_x;
  wire [S*REF_W-1:0] fs_ref_y;
  wire fr_valid;
  wire fr_sof;
  wire fr_epoch;
  wire [SYM_BUS_W-1:0] fr_x;
  wire [SYM_BUS_W-1:0] fr_y;
  wire [S*TAG_W-1:0] fr_tag;
  wire [S*REF_W-1:0] fr_ref_x;
  wire [S*REF_W-1:0] fr_ref_y;
  wire cpr_valid;
  wire cpr_sof;
  wire cpr_epoch;
  wire [SYM_BUS_W-1:0] cpr_x;
  wire [SYM_BUS_W-1:0] cpr_y;
  wire [S*TAG_W-1:0] cpr_tag;
  wire [S*REF_W-1:0] cpr_ref_x;
  wire [S*REF_W-1:0] cpr_ref_y;
  wire [S*PH_W-1:0] fr_nco_x;
  wire [S*PH_W-1:0] fr_nco_y;
  wire cpr_dd_valid;
  wire [SYM_BUS_W-1:0] cpr_dd_x;
  wire [SYM_BUS_W-1:0] cpr_dd_y;
  wire fs_dd_valid;
  wire [SYM_BUS_W-1:0] fs_dd_x;
  wire [SYM_BUS_W-1:0] fs_dd_y;

  // the dispersion trials and the scan wait for the conditioner to leave its agc gear
  wire ctl_cd_ready = cd_ready & ic_ready;

  kb_ctl #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .core_rst_n(core_rst_n),
      .ctl_epoch(ctl_epoch),
      .cfg_format(cfg_format),
      .cfg_pilot_k(cfg_pilot_k),
      .cfg_sf_words(cfg_sf_words),
      .cfg_train_words(cfg_train_words),
      .cfg_fs_miss(cfg_fs_miss),
      .cfg_fs_hits(cfg_fs_hits),
      .cfg_fs_thresh(cfg_fs_thresh),
      .cfg_skew_int(cfg_skew_int),
      .cfg_skew_frac(cfg_skew_frac),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_agc_shift(cfg_agc_shift),
      .cfg_gs_shift(cfg_gs_shift),
      .cfg_tr_kp(cfg_tr_kp),
      .cfg_tr_ki(cfg_tr_ki),
      .cfg_syn_kp(cfg_syn_kp),
      .cfg_syn_ki(cfg_syn_ki),
      .cfg_tr_acq_en(cfg_tr_acq_en),
      .cfg_tr_kp_acq(cfg_tr_kp_acq),
      .cfg_syn_kp_acq(cfg_syn_kp_acq),
      .cfg_syn_ki_acq(cfg_syn_ki_acq),
      .cfg_eq_taps(cfg_eq_taps),
      .cfg_mu(cfg_mu),
      .cfg_nu(cfg_nu),
      .cfg_mu_dd(cfg_mu_dd),
      .cfg_cons_period(cfg_cons_period),
      .cfg_cma_conv(cfg_cma_conv),
      .cfg_fine_kp(cfg_fine_kp),
      .cfg_fine_ki(cfg_fine_ki),
      .cfg_coarse_avg(cfg_coarse_avg),
      .cfg_long_lag(cfg_long_lag),
      .cfg_angles(cfg_angles),
      .cfg_bps_win(cfg_bps_win),
      .cfg_slip_m(cfg_slip_m),
      .cfg_pherr_bound(cfg_pherr_bound),
      .cfg_tone_min(cfg_tone_min),
      .cfg_fft_fwd(cfg_fft_fwd),
      .cfg_fft_inv(cfg_fft_inv),
      .cfg_fft_err(cfg_fft_err),
      .cfg_fft_cons(cfg_fft_cons),
      .cfg_sing_thresh(cfg_sing_thresh),
      .cfg_center_win(cfg_center_win),
      .seq_run(seq_run),
      .seq_cd_neg(seq_cd_neg),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_tr_en(seq_tr_en),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(seq_ea_seed),
      .seq_fs_en(seq_fs_en),
      .seq_fr_en(seq_fr_en),
      .seq_cpr_en(seq_cpr_en),
      .seq_dm_en(seq_dm_en),
      .ic_underrun(ic_underrun),
      .ic_sat(ic_sat),
      .cd_ready(ctl_cd_ready),
      .cd_sat(cd_sat),
      .tr_tone(tr_tone),
      .tr_slope_re(tr_slope_re),
      .tr_slope_im(tr_slope_im),
      .tr_lock(tr_lock),
      .tr_farrow_sat(tr_farrow_sat),
      .tr_farrow_mu(tr_farrow_mu),
      .tr_synth_word(synth_word),
      .eq_sat(eq_sat),
      .ea_conv(ea_conv),
      .ea_singular(ea_singular),
      .ea_center_fault(ea_center_fault),
      .ea_dgd(ea_dgd),
      .ea_sat(ea_sat),
      .fs_lock(fs_lock),
      .fs_train_word(fs_train_word),
      .fs_swap(fs_swap),
      .fs_conj_x(fs_conj_x),
      .fs_conj_y(fs_conj_y),
      .fr_lock(fr_lock),
      .fr_freq(fr_freq),
      .cpr_lock(cpr_lock),
      .cpr_slip_x(cpr_slip_x),
      .cpr_slip_y(cpr_slip_y),
      .cpr_pherr_num(cpr_pherr_num),
      .dm_snr(dm_snr),
      .dm_pilot_bits(dm_pilot_bits),
      .dm_pilot_errs(dm_pilot_errs)
  );

  kb_ic #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ic (
      .clk(clk),
      .rst_n(core_rst_n),
      .run(seq_run),
      .cfg_skew_int(cfg_skew_int),
      .cfg_skew_frac(cfg_skew_frac),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_agc_shift(cfg_agc_shift),
      .cfg_gs_shift(cfg_gs_shift),
      .adc_valid(adc_valid),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .ic_valid(ic_valid),
      .ic_x(ic_x),
      .ic_y(ic_y),
      .ic_underrun(ic_underrun),
      .ic_sat(ic_sat),
      .ic_ready(ic_ready)
  );

  kb_tr #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_tr (
      .clk(clk),
      .rst_n(core_rst_n),
      .seq_tr_en(seq_tr_en),
      .cfg_tr_kp(cfg_tr_kp),
      .cfg_tr_ki(cfg_tr_ki),
      .cfg_syn_kp(cfg_syn_kp),
      .cfg_syn_ki(cfg_syn_ki),
      .cfg_tr_acq_en(cfg_tr_acq_en),
      .cfg_tr_kp_acq(cfg_tr_kp_acq),
      .cfg_syn_kp_acq(cfg_syn_kp_acq),
      .cfg_syn_ki_acq(cfg_syn_ki_acq),
      .cfg_tone_min(cfg_tone_min),
      .ic_valid(ic_valid),
      .ic_x(ic_x),
      .ic_y(ic_y),
      .tr_valid(tr_valid),
      .tr_x(tr_x),
      .tr_y(tr_y),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .tr_tone(tr_tone),
      .tr_slope_re(tr_slope_re),
      .tr_slope_im(tr_slope_im),
      .tr_lock(tr_lock),
      .tr_farrow_mu(tr_farrow_mu),
      .tr_farrow_sat(tr_farrow_sat),
      .synth_word(synth_word),
      .synth_valid(synth_valid)
  );

  kb_cd #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_cd (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_cd_psnm(seq_cd_psnm),
      .cfg_fft_fwd(cfg_fft_fwd),
      .seq_cd_neg(seq_cd_neg),
      .tr_valid(tr_valid),
      .tr_x(tr_x),
      .tr_y(tr_y),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .cd_ready(cd_ready),
      .cd_sat(cd_sat)
  );

  kb_eq #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_eq (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_fft_inv(cfg_fft_inv),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .ea_w(ea_w),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .eq_sat(eq_sat)
  );

  kb_ea #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_ea (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_format(cfg_format),
      .cfg_eq_taps(cfg_eq_taps),
      .cfg_mu(cfg_mu),
      .cfg_mu_dd(cfg_mu_dd),
      .cfg_nu(cfg_nu),
      .cfg_cma_conv(cfg_cma_conv),
      .cfg_cons_period(cfg_cons_period),
      .cfg_fft_err(cfg_fft_err),
      .cfg_fft_cons(cfg_fft_cons),
      .cfg_sing_thresh(cfg_sing_thresh),
      .cfg_center_win(cfg_center_win),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(seq_ea_seed),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .fs_dd_valid(fs_dd_valid),
      .fs_dd_x(fs_dd_x),
      .fs_dd_y(fs_dd_y),
      .fs_lock(fs_lock),
      .fs_skew(fs_skew),
      .ea_w(ea_w),
      .ea_conv(ea_conv),
      .ea_singular(ea_singular),
      .ea_center_fault(ea_center_fault),
      .ea_dgd(ea_dgd),
      .ea_sat(ea_sat)
  );

  kb_fs #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_fs (
      .clk(clk),
      .rst_n(core_rst_n),
      .seq_fs_en(seq_fs_en),
      .ctl_epoch(ctl_epoch),
      .cfg_pilot_k(cfg_pilot_k),
      .cfg_sf_words(cfg_sf_words),
      .cfg_train_words(cfg_train_words),
      .cfg_fs_miss(cfg_fs_miss),
      .cfg_fs_hits(cfg_fs_hits),
      .cfg_fs_thresh(cfg_fs_thresh),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .fs_valid(fs_valid),
      .fs_sof(fs_sof),
      .fs_epoch(fs_epoch),
      .fs_x(fs_x),
      .fs_y(fs_y),
      .fs_tag(fs_tag),
      .fs_ref_x(fs_ref_x),
      .fs_ref_y(fs_ref_y),
      .fs_lock(fs_lock),
      .fs_train_word(fs_train_word),
      .fs_swap(fs_swap),
      .fs_conj_x(fs_conj_x),
      .fs_conj_y(fs_conj_y),
      .fs_skew(fs_skew),
      .cpr_dd_valid(cpr_dd_valid),
      .cpr_dd_x(cpr_dd_x),
      .cpr_dd_y(cpr_dd_y),
      .fs_dd_valid(fs_dd_valid),
      .fs_dd_x(fs_dd_x),
      .fs_dd_y(fs_dd_y)
  );

  kb_fr #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_fr (
      .clk(clk),
      .rst_n(core_rst_n),
      .seq_fr_en(seq_fr_en),
      .cfg_fine_kp(cfg_fine_kp),
      .cfg_fine_ki(cfg_fine_ki),
      .cfg_coarse_avg(cfg_coarse_avg),
      .cfg_long_lag(cfg_long_lag),
      .fs_valid(fs_valid),
      .fs_sof(fs_sof),
      .fs_epoch(fs_epoch),
      .fs_x(fs_x),
      .fs_y(fs_y),
      .fs_tag(fs_tag),
      .fs_ref_x(fs_ref_x),
      .fs_ref_y(fs_ref_y),
      .fs_conj_x(fs_conj_x),
      .fs_conj_y(fs_conj_y),
      .fr_valid(fr_valid),
      .fr_sof(fr_sof),
      .fr_epoch(fr_epoch),
      .fr_x(fr_x),
      .fr_y(fr_y),
      .fr_tag(fr_tag),
      .fr_ref_x(fr_ref_x),
      .fr_ref_y(fr_ref_y),
      .fr_nco_x(fr_nco_x),
      .fr_nco_y(fr_nco_y),
      .fr_lock(fr_lock),
      .fr_freq(fr_freq)
  );

  kb_cpr #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_cpr (
      .clk(clk),
      .rst_n(core_rst_n),
      .seq_cpr_en(seq_cpr_en),
      .cfg_format(cfg_format),
      .cfg_angles(cfg_angles),
      .cfg_bps_win(cfg_bps_win),
      .cfg_slip_m(cfg_slip_m),
      .cfg_pherr_bound(cfg_pherr_bound),
      .fr_valid(fr_valid),
      .fr_sof(fr_sof),
      .fr_epoch(fr_epoch),
      .fr_x(fr_x),
      .fr_y(fr_y),
      .fr_tag(fr_tag),
      .fr_ref_x(fr_ref_x),
      .fr_ref_y(fr_ref_y),
      .fr_nco_x(fr_nco_x),
      .fr_nco_y(fr_nco_y),
      .cpr_valid(cpr_valid),
      .cpr_sof(cpr_sof),
      .cpr_epoch(cpr_epoch),
      .cpr_x(cpr_x),
      .cpr_y(cpr_y),
      .cpr_tag(cpr_tag),
      .cpr_ref_x(cpr_ref_x),
      .cpr_ref_y(cpr_ref_y),
      .cpr_dd_valid(cpr_dd_valid),
      .cpr_dd_x(cpr_dd_x),
      .cpr_dd_y(cpr_dd_y),
      .cpr_lock(cpr_lock),
      .cpr_slip_x(cpr_slip_x),
      .cpr_slip_y(cpr_slip_y),
      .cpr_pherr_num(cpr_pherr_num)
  );

  kb_dm #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_dm (
      .clk(clk),
      .rst_n(core_rst_n),
      .seq_dm_en(seq_dm_en),
      .cfg_format(cfg_format),
      .cpr_valid(cpr_valid),
      .cpr_sof(cpr_sof),
      .cpr_epoch(cpr_epoch),
      .cpr_x(cpr_x),
      .cpr_y(cpr_y),
      .cpr_tag(cpr_tag),
      .cpr_ref_x(cpr_ref_x),
      .cpr_ref_y(cpr_ref_y),
      .llr_valid(llr_valid),
      .llr_sof(llr_sof),
      .llr_data(llr_data),
      .dm_snr(dm_snr),
      .dm_pilot_bits(dm_pilot_bits),
      .dm_pilot_errs(dm_pilot_errs)
  );

endmodule
