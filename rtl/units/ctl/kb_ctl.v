module kb_ctl #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire        pclk,
    input  wire        presetn,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,
    output wire        irq,

    output wire core_rst_n,
    output wire ctl_epoch,
    output wire [1:0] cfg_format,
    output wire [8:0] cfg_pilot_k,
    output wire [11:0] cfg_sf_words,
    output wire [6:0] cfg_train_words,
    output wire [3:0] cfg_fs_miss,
    output wire [3:0] cfg_fs_hits,
    output wire [7:0] cfg_fs_thresh,
    output wire [15:0] cfg_skew_int,
    output wire [31:0] cfg_skew_frac,
    output wire [3:0] cfg_dc_shift,
    output wire [3:0] cfg_agc_shift,
    output wire [3:0] cfg_gs_shift,
    output wire [4:0] cfg_tr_kp,
    output wire [4:0] cfg_tr_ki,
    output wire [4:0] cfg_syn_kp,
    output wire [4:0] cfg_syn_ki,
    output wire cfg_tr_acq_en,
    output wire [4:0] cfg_tr_kp_acq,
    output wire [4:0] cfg_syn_kp_acq,
    output wire [4:0] cfg_syn_ki_acq,
    output wire [5:0] cfg_eq_taps,
    output wire [4:0] cfg_mu,
    output wire [4:0] cfg_nu,
    output wire [4:0] cfg_mu_dd,
    output wire [7:0] cfg_cons_period,
    output wire [15:0] cfg_cma_conv,
    output wire [4:0] cfg_fine_kp,
    output wire [4:0] cfg_fine_ki,
    output wire [3:0] cfg_coarse_avg,
    output wire [7:0] cfg_long_lag,
    output wire [5:0] cfg_angles,
    output wire [5:0] cfg_bps_win,
    output wire [3:0] cfg_slip_m,
    output wire [15:0] cfg_pherr_bound,
    output wire [15:0] cfg_tone_min,
    output wire [8:0] cfg_fft_fwd,
    output wire [8:0] cfg_fft_inv,
    output wire [8:0] cfg_fft_err,
    output wire [8:0] cfg_fft_cons,
    output wire [7:0] cfg_sing_thresh,
    output wire [5:0] cfg_center_win,

    output wire               seq_run,
    output wire               seq_cd_neg,
    output wire signed [17:0] seq_cd_psnm,
    output wire               seq_tr_en,
    output wire        [ 1:0] seq_ea_mode,
    output wire               seq_ea_seed,
    output wire               seq_fs_en,
    output wire               seq_fr_en,
    output wire               seq_cpr_en,
    output wire               seq_dm_en,

    input wire               ic_underrun,
    input wire               ic_sat,
    input wire               cd_ready,
    input wire               cd_sat,
    input wire        [15:0] tr_tone,
    input wire signed [31:0] tr_slope_re,
    input wire signed [31:0] tr_slope_im,
    input wire               tr_lock,
    input wire               tr_farrow_sat,
    input wire signed [15:0] tr_farrow_mu,
    input wire        [23:0] tr_synth_word,
    input wire               eq_sat,
    input wire               ea_conv,
    input wire               ea_singular,
    input wire               ea_center_fault,
    input wire        [15:0] ea_dgd,
    input wire               ea_sat,
    input wire               fs_lock,
    input wire               fs_train_word,
    input wire               fs_swap,
    input wire               fs_conj_x,
    input wire               fs_conj_y,
    input wire               fr_lock,
    input wire signed [31:0] fr_freq,
    input wire               cpr_lock,
    input wire               cpr_slip_x,
    input wire               cpr_slip_y,
    input wire        [ 4:0] cpr_pherr_num,
    input wire        [15:0] dm_snr,
    input wire        [ 7:0] dm_pilot_bits,
    input wire        [ 7:0] dm_pilot_errs
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"
  `include "kb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = 32;
  localparam integer CFG_W = CFG_REGS * WORD_W;
  localparam integer SNAP_W = (MON_REGS + 1) * WORD_W;

  // shadowed register words
  localparam integer W_MODE = 0;
  localparam integer W_CD = 1;
  localparam integer W_FRAME = 2;
  localparam integer W_TRAIN = 3;
  localparam integer W_SKEW_INT = 4;
  localparam integer W_SKEW_FRAC = 5;
  localparam integer W_IC_GAIN = 6;
  localparam integer W_TR_GAIN = 7;
  localparam integer W_EQ = 8;
  localparam integer W_EQ_CONS = 9;
  localparam integer W_FR = 10;
  localparam integer W_CPR = 11;
  localparam integer W_LOSS = 12;
  localparam integer W_TONE = 13;
  localparam integer W_SETTLE = 14;
  localparam integer W_TIMEOUT0 = 16;
  localparam integer W_TIMEOUT1 = 17;
  localparam integer W_TIMEOUT2 = 18;
  localparam integer W_TIMEOUT3 = 19;
  localparam integer W_FFT_SCALE0 = 20;
  localparam integer W_FFT_SCALE1 = 21;
  localparam integer W_EQ_ADAPT = 22;
  localparam integer W_TR_ACQ = 23;

  // NU resets one step higher at the large build, whose DD loop is longer
  localparam [31:0] EQ_RESET = (SYMS_PER_CLK > 32) ? REG_EQ_RESET_S128 : REG_EQ_RESET_S32;

  localparam [CFG_W-1:0] CFG_MASK = {
    REG_TR_ACQ_MASK,
    REG_EQ_ADAPT_MASK,
    REG_FFT_SCALE_MASK,
    REG_FFT_SCALE_MASK,
    REG_TIMEOUT3_MASK,
    REG_TIMEOUT_MASK,
    REG_TIMEOUT_MASK,
    REG_TIMEOUT_MASK,
    32'h0000_0000,
    REG_SETTLE_MASK,
    REG_TONE_MASK,
    REG_LOSS_MASK,
    REG_CPR_MASK,
    REG_FR_MASK,
    REG_EQ_CONS_MASK,
    REG_EQ_MASK,
    REG_TR_GAIN_MASK,
    REG_IC_GAIN_MASK,
    REG_IC_SKEW_FRAC_MASK,
    REG_IC_SKEW_INT_MASK,
    REG_TRAIN_MASK,
    REG_FRAME_MASK,
    REG_CD_MASK,
    REG_MODE_MASK
  };

  localparam [CFG_W-1:0] CFG_RESET = {
    REG_TR_ACQ_RESET,
    REG_EQ_ADAPT_RESET,
    REG_FFT_SCALE1_RESET,
    REG_FFT_SCALE0_RESET,
    REG_TIMEOUT3_RESET,
    REG_TIMEOUT_RESET,
    REG_TIMEOUT_RESET,
    REG_TIMEOUT_RESET,
    32'h0000_0000,
    REG_SETTLE_RESET,
    REG_TONE_RESET,
    REG_LOSS_RESET,
    REG_CPR_RESET,
    REG_FR_RESET,
    REG_EQ_CONS_RESET,
    EQ_RESET,
    REG_TR_GAIN_RESET,
    REG_IC_GAIN_RESET,
    REG_IC_SKEW_FRAC_RESET,
    REG_IC_SKEW_INT_RESET,
    REG_TRAIN_RESET,
    REG_FRAME_RESET,
    REG_CD_RESET,
    REG_MODE_RESET
  };

  wire preg_rst_n;
  wire enable_rst_n;
  wire core_rst_pclk_n;

  wire [CFG_W-1:0] reg_committed;
  wire reg_cfg_start;
  wire reg_cfg_busy;
  wire reg_cfg_done;
  wire reg_cfg_link;
  wire reg_cfg_valid;
  wire reg_enable;
  wire reg_restart;
  wire reg_mon_clear;
  wire reg_snap_valid;
  wire [SNAP_W-1:0] reg_snap_data;
  wire [NUM_CAUSES-1:0] reg_cause;

  wire core_shadow_valid;
  wire [CFG_W-1:0] core_shadow;
  wire core_cfg_link;
  wire core_promote;
  // reserved bits of the active set and the constraint-transform scale have no user here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] core_active;
  wire core_snap_busy;
  wire core_snap_done;
  wire core_snap_link;
  wire reg_snap_link;
  wire [2:0] unused_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire core_loaded;
  wire core_enable;
  wire core_restart;
  wire core_mon_clear;
  wire [SNAP_W-1:0] core_snapshot;
  wire [NUM_CAUSES-1:0] core_cause;

  wire [3:0] seq_state;
  wire seq_ev_lock;
  wire seq_ev_loss;
  wire seq_ev_timeout;
  wire seq_ev_underrun;
  wire seq_ev_cd_neg;
  wire seq_ev_restart;
  wire seq_ev_center;
  wire seq_center_fault;
  wire signed [17:0] cfg_cd_psnm;

  // pprot carries no meaning for this register file
  assign unused_pprot = pprot;

  // resets
  kb_rst_sync u_core_rst (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  // presetn is used directly because it is released synchronously to pclk and the first access after it must be served
  assign preg_rst_n = presetn;

  kb_rst_sync u_core_rst_pclk (
      .clk(pclk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_pclk_n)
  );

  // CTRL.ENABLE survives a reset of either domain alone
  assign enable_rst_n = presetn | core_rst_pclk_n;

  // register side
  kb_ctl_regs #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .CFG_W(CFG_W),
      .SNAP_W(SNAP_W),
      .CAUSE_W(NUM_CAUSES),
      .CFG_MASK(CFG_MASK),
      .CFG_RESET(CFG_RESET)
  ) u_regs (
      .pclk(pclk),
      .rst_n(preg_rst_n),
      .enable_rst_n(enable_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .reg_committed(reg_committed),
      .reg_cfg_start(reg_cfg_start),
      .reg_cfg_busy(reg_cfg_busy),
      .reg_cfg_done(reg_cfg_done),
      .reg_cfg_link(reg_cfg_link),
      .reg_cfg_valid(reg_cfg_valid),
      .reg_enable(reg_enable),
      .reg_restart(reg_restart),
      .reg_mon_clear(reg_mon_clear),
      .reg_snap_valid(reg_snap_valid),
      .reg_snap_data(reg_snap_data),
      .reg_cause(reg_cause)
  );

  // configuration crossing, the acknowledgment is one stage slower than CFG_VALID
  kb_bundle_cdc #(
      .W(CFG_W),
      .REQ_STAGES(2),
      .ACK_STAGES(3)
  ) u_cfg_cdc (
      .src_clk  (pclk),
      .src_rst_n(preg_rst_n),
      .src_start(reg_cfg_start),
      .src_data (reg_committed),
      .src_busy (reg_cfg_busy),
      .src_done (reg_cfg_done),
      .src_link (reg_cfg_link),
      .dst_clk  (clk),
      .dst_rst_n(core_rst_n),
      .dst_valid(core_shadow_valid),
      .dst_data (core_shadow),
      .dst_ack  (core_promote),
      .dst_link (core_cfg_link)
  );

  kb_bit_sync #(
      .W(1)
  ) u_loaded_sync (
      .clk(pclk),
      .rst_n(preg_rst_n),
      .d(core_loaded),
      .q(reg_cfg_valid)
  );

  // status snapshots, a new one as soon as the last is acknowledged
  kb_bundle_cdc #(
      .W(SNAP_W)
  ) u_snap_cdc (
      .src_clk  (clk),
      .src_rst_n(core_rst_n),
      .src_start(1'b1),
      .src_data (core_snapshot),
      .src_busy (core_snap_busy),
      .src_done (core_snap_done),
      .src_link (core_snap_link),
      .dst_clk  (pclk),
      .dst_rst_n(preg_rst_n),
      .dst_valid(reg_snap_valid),
      .dst_data (reg_snap_data),
      .dst_ack  (reg_snap_valid),
      .dst_link (reg_snap_link)
  );

  // events to cause bits, controls to the core
  kb_pulse_cdc #(
      .W(NUM_CAUSES)
  ) u_event_cdc (
      .src_clk  (clk),
      .src_rst_n(core_rst_n),
      .src_pulse(core_cause),
      .dst_clk  (pclk),
      .dst_rst_n(preg_rst_n),
      .dst_pulse(reg_cause)
  );

  kb_pulse_cdc #(
      .W(2)
  ) u_ctrl_cdc (
      .src_clk  (pclk),
      .src_rst_n(preg_rst_n),
      .src_pulse({reg_mon_clear, reg_restart}),
      .dst_clk  (clk),
      .dst_rst_n(core_rst_n),
      .dst_pulse({core_mon_clear, core_restart})
  );

  kb_bit_sync #(
      .W(1)
  ) u_enable_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .d(reg_enable),
      .q(core_enable)
  );

  // shadow and active sets
  kb_ctl_cfg #(
      .CFG_W(CFG_W),
      .CFG_RESET(CFG_RESET)
  ) u_cfg (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_shadow_valid(core_shadow_valid),
      .cfg_shadow(core_shadow),
      .cfg_link(core_cfg_link),
      .cfg_promote(core_promote),
      .fs_lock(fs_lock),
      .fs_train_word(fs_train_word),
      .cfg_active(core_active),
      .cfg_epoch(ctl_epoch),
      .cfg_loaded(core_loaded)
  );

  // active fields
  assign cfg_format = core_active[W_MODE*WORD_W+F_FORMAT_LSB+:F_FORMAT_W];
  wire cfg_track_rde = core_active[W_MODE*WORD_W+F_TRACK_RDE_LSB];
  assign cfg_cd_psnm = core_active[W_CD*WORD_W+F_CD_PSNM_LSB+:F_CD_PSNM_W];
  assign cfg_pilot_k = core_active[W_FRAME*WORD_W+F_PILOT_K_LSB+:F_PILOT_K_W];
  assign cfg_sf_words = core_active[W_FRAME*WORD_W+F_SF_WORDS_LSB+:F_SF_WORDS_W];
  assign cfg_train_words = core_active[W_TRAIN*WORD_W+F_TRAIN_WORDS_LSB+:F_TRAIN_WORDS_W];
  assign cfg_fs_miss = core_active[W_TRAIN*WORD_W+F_FS_MISS_LSB+:F_FS_MISS_W];
  assign cfg_fs_hits = core_active[W_TRAIN*WORD_W+F_FS_HITS_LSB+:F_FS_HITS_W];
  assign cfg_fs_thresh = core_active[W_TRAIN*WORD_W+F_FS_THRESH_LSB+:F_FS_THRESH_W];
  assign cfg_skew_int = core_active[W_SKEW_INT*WORD_W+:4*F_SKEW_INT_W];
  assign cfg_skew_frac = core_active[W_SKEW_FRAC*WORD_W+:4*F_SKEW_FRAC_W];
  assign cfg_dc_shift = core_active[W_IC_GAIN*WORD_W+F_DC_SHIFT_LSB+:F_IC_SHIFT_W];
  assign cfg_agc_shift = core_active[W_IC_GAIN*WORD_W+F_AGC_SHIFT_LSB+:F_IC_SHIFT_W];
  assign cfg_gs_shift = core_active[W_IC_GAIN*WORD_W+F_GS_SHIFT_LSB+:F_IC_SHIFT_W];
  assign cfg_tr_kp = core_active[W_TR_GAIN*WORD_W+F_TR_KP_LSB+:F_TR_SHIFT_W];
  assign cfg_tr_ki = core_active[W_TR_GAIN*WORD_W+F_TR_KI_LSB+:F_TR_SHIFT_W];
  assign cfg_syn_kp = core_active[W_TR_GAIN*WORD_W+F_SYN_KP_LSB+:F_TR_SHIFT_W];
  assign cfg_syn_ki = core_active[W_TR_GAIN*WORD_W+F_SYN_KI_LSB+:F_TR_SHIFT_W];
  assign cfg_tr_acq_en = core_active[W_TR_ACQ*WORD_W+F_TR_ACQ_EN_LSB];
  assign cfg_tr_kp_acq = core_active[W_TR_ACQ*WORD_W+F_TR_KP_ACQ_LSB+:F_TR_SHIFT_W];
  assign cfg_syn_kp_acq = core_active[W_TR_ACQ*WORD_W+F_SYN_KP_ACQ_LSB+:F_TR_SHIFT_W];
  assign cfg_syn_ki_acq = core_active[W_TR_ACQ*WORD_W+F_SYN_KI_ACQ_LSB+:F_TR_SHIFT_W];
  assign cfg_eq_taps = core_active[W_EQ*WORD_W+F_EQ_TAPS_LSB+:F_EQ_TAPS_W];
  assign cfg_mu = core_active[W_EQ*WORD_W+F_MU_LSB+:F_EQ_SHIFT_W];
  assign cfg_nu = core_active[W_EQ*WORD_W+F_NU_LSB+:F_EQ_SHIFT_W];
  assign cfg_mu_dd = core_active[W_EQ*WORD_W+F_MU_DD_LSB+:F_EQ_SHIFT_W];
  assign cfg_cons_period = core_active[W_EQ_CONS*WORD_W+F_CONS_PERIOD_LSB+:F_CONS_PERIOD_W];
  assign cfg_cma_conv = core_active[W_EQ_CONS*WORD_W+F_CMA_CONV_LSB+:F_CMA_CONV_W];
  assign cfg_fine_kp = core_active[W_FR*WORD_W+F_FINE_KP_LSB+:F_FR_SHIFT_W];
  assign cfg_fine_ki = core_active[W_FR*WORD_W+F_FINE_KI_LSB+:F_FR_SHIFT_W];
  assign cfg_coarse_avg = core_active[W_FR*WORD_W+F_COARSE_AVG_LSB+:F_COARSE_AVG_W];
  assign cfg_long_lag = core_active[W_FR*WORD_W+F_LONG_LAG_LSB+:F_LONG_LAG_W];
  assign cfg_angles = core_active[W_CPR*WORD_W+F_ANGLES_LSB+:F_ANGLES_W];
  assign cfg_bps_win = core_active[W_CPR*WORD_W+F_BPS_WIN_LSB+:F_BPS_WIN_W];
  assign cfg_slip_m = core_active[W_CPR*WORD_W+F_SLIP_M_LSB+:F_SLIP_M_W];
  assign cfg_pherr_bound = core_active[W_LOSS*WORD_W+F_PHERR_BOUND_LSB+:F_PHERR_BOUND_W];
  assign cfg_tone_min = core_active[W_TONE*WORD_W+F_TONE_MIN_LSB+:F_TONE_MIN_W];
  assign cfg_fft_fwd = core_active[W_FFT_SCALE0*WORD_W+F_FFT_FWD_LSB+:F_FFT_SCALE_W];
  assign cfg_fft_inv = core_active[W_FFT_SCALE0*WORD_W+F_FFT_INV_LSB+:F_FFT_SCALE_W];
  assign cfg_fft_err = core_active[W_FFT_SCALE1*WORD_W+F_FFT_ERR_LSB+:F_FFT_SCALE_W];
  assign cfg_fft_cons = core_active[W_FFT_SCALE1*WORD_W+F_FFT_CONS_LSB+:F_FFT_SCALE_W];
  assign cfg_sing_thresh = core_active[W_EQ_ADAPT*WORD_W+F_SING_THRESH_LSB+:F_SING_THRESH_W];
  assign cfg_center_win = core_active[W_EQ_ADAPT*WORD_W+F_CENTER_WIN_LSB+:F_CENTER_WIN_W];

  // acquisition sequencer
  kb_ctl_seq #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_seq (
      .clk(clk),
      .rst_n(core_rst_n),
      .seq_enable(core_enable),
      .seq_cfg_loaded(core_loaded),
      .seq_restart_req(core_restart),
      .cfg_track_rde(cfg_track_rde),
      .cfg_cd_scan(core_active[W_CD*WORD_W+F_CD_SCAN_LSB]),
      .cfg_cd_psnm(cfg_cd_psnm),
      .cfg_tone_min(cfg_tone_min),
      .cfg_cd_settle(core_active[W_SETTLE*WORD_W+F_CD_SETTLE_LSB+:F_SETTLE_W]),
      .cfg_switch_settle(core_active[W_SETTLE*WORD_W+F_SWITCH_SETTLE_LSB+:F_SETTLE_W]),
      .cfg_to_cd(core_active[W_TIMEOUT0*WORD_W+F_TO_CD_LSB+:F_TIMEOUT_W]),
      .cfg_to_timing(core_active[W_TIMEOUT0*WORD_W+F_TO_TIMING_LSB+:F_TIMEOUT_W]),
      .cfg_to_cma(core_active[W_TIMEOUT1*WORD_W+F_TO_CMA_LSB+:F_TIMEOUT_W]),
      .cfg_to_frame(core_active[W_TIMEOUT1*WORD_W+F_TO_FRAME_LSB+:F_TIMEOUT_W]),
      .cfg_to_freq(core_active[W_TIMEOUT2*WORD_W+F_TO_FREQ_LSB+:F_TIMEOUT_W]),
      .cfg_to_phase(core_active[W_TIMEOUT2*WORD_W+F_TO_PHASE_LSB+:F_TIMEOUT_W]),
      .cfg_to_switch(core_active[W_TIMEOUT3*WORD_W+F_TO_SWITCH_LSB+:F_TIMEOUT_W]),
      .cfg_pherr_count(core_active[W_LOSS*WORD_W+F_PHERR_COUNT_LSB+:F_PHERR_COUNT_W]),
      .cfg_sing_count(core_active[W_EQ_CONS*WORD_W+F_SING_COUNT_LSB+:F_SING_COUNT_W]),
      .cfg_pilot_k(cfg_pilot_k),
      .cfg_train_words(cfg_train_words),
      .cd_ready(cd_ready),
      .tr_tone(tr_tone),
      .tr_slope_re(tr_slope_re),
      .tr_slope_im(tr_slope_im),
      .tr_lock(tr_lock),
      .ea_conv(ea_conv),
      .ea_singular(ea_singular),
      .ea_center_fault(ea_center_fault),
      .fs_lock(fs_lock),
      .fr_lock(fr_lock),
      .cpr_lock(cpr_lock),
      .cpr_pherr_num(cpr_pherr_num),
      .ic_underrun(ic_underrun),
      .seq_state(seq_state),
      .seq_run(seq_run),
      .seq_cd_neg(seq_cd_neg),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_center_fault(seq_center_fault),
      .seq_tr_en(seq_tr_en),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(seq_ea_seed),
      .seq_fs_en(seq_fs_en),
      .seq_fr_en(seq_fr_en),
      .seq_cpr_en(seq_cpr_en),
      .seq_dm_en(seq_dm_en),
      .seq_ev_lock(seq_ev_lock),
      .seq_ev_loss(seq_ev_loss),
      .seq_ev_timeout(seq_ev_timeout),
      .seq_ev_underrun(seq_ev_underrun),
      .seq_ev_cd_neg(seq_ev_cd_neg),
      .seq_ev_restart(seq_ev_restart),
      .seq_ev_center(seq_ev_center)
  );

  // monitors and snapshot
  kb_ctl_mon #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .SNAP_W(SNAP_W)
  ) u_mon (
      .clk(clk),
      .rst_n(core_rst_n),
      .mon_clear(core_mon_clear),
      .seq_state(seq_state),
      .seq_cd_neg(seq_cd_neg),
      .seq_ea_mode(seq_ea_mode),
      .seq_ev_lock(seq_ev_lock),
      .seq_ev_restart(seq_ev_restart),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_center_fault(seq_center_fault),
      .ic_sat(ic_sat),
      .cd_sat(cd_sat),
      .tr_tone(tr_tone),
      .tr_lock(tr_lock),
      .tr_farrow_sat(tr_farrow_sat),
      .tr_farrow_mu(tr_farrow_mu),
      .tr_synth_word(tr_synth_word),
      .eq_sat(eq_sat),
      .ea_conv(ea_conv),
      .ea_sat(ea_sat),
      .ea_dgd(ea_dgd),
      .fs_lock(fs_lock),
      .fs_swap(fs_swap),
      .fs_conj_x(fs_conj_x),
      .fs_conj_y(fs_conj_y),
      .fr_lock(fr_lock),
      .fr_freq(fr_freq),
      .cpr_lock(cpr_lock),
      .cpr_slip_x(cpr_slip_x),
      .cpr_slip_y(cpr_slip_y),
      .dm_snr(dm_snr),
      .dm_pilot_bits(dm_pilot_bits),
      .dm_pilot_errs(dm_pilot_errs),
      .mon_snapshot(core_snapshot)
  );

  // cause events
  assign core_cause = {
    seq_ev_center,
    seq_ev_cd_neg,
    ic_sat | cd_sat | eq_sat | ea_sat,
    tr_farrow_sat,
    ea_singular,
    cpr_slip_x | cpr_slip_y,
    1'b0,
    seq_ev_underrun,
    seq_ev_timeout,
    seq_ev_loss,
    seq_ev_lock
  };

endmodule
