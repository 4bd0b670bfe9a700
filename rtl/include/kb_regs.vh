// every including module uses a subset of these names
/* verilator lint_off UNUSEDPARAM */
// register byte offsets
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_BUILD = 12'h004;
localparam [11:0] REG_CTRL = 12'h008;
localparam [11:0] REG_STATUS = 12'h00C;
localparam [11:0] REG_IRQ_STATUS = 12'h010;
localparam [11:0] REG_IRQ_ENABLE = 12'h014;

localparam [11:0] REG_MODE = 12'h100;
localparam [11:0] REG_CD = 12'h104;
localparam [11:0] REG_FRAME = 12'h108;
localparam [11:0] REG_TRAIN = 12'h10C;
localparam [11:0] REG_IC_SKEW_INT = 12'h110;
localparam [11:0] REG_IC_SKEW_FRAC = 12'h114;
localparam [11:0] REG_IC_GAIN = 12'h118;
localparam [11:0] REG_TR_GAIN = 12'h11C;
localparam [11:0] REG_EQ = 12'h120;
localparam [11:0] REG_EQ_CONS = 12'h124;
localparam [11:0] REG_FR = 12'h128;
localparam [11:0] REG_CPR = 12'h12C;
localparam [11:0] REG_LOSS = 12'h130;
localparam [11:0] REG_TONE = 12'h134;
localparam [11:0] REG_SETTLE = 12'h138;
localparam [11:0] REG_TIMEOUT0 = 12'h140;
localparam [11:0] REG_TIMEOUT1 = 12'h144;
localparam [11:0] REG_TIMEOUT2 = 12'h148;
localparam [11:0] REG_TIMEOUT3 = 12'h14C;
localparam [11:0] REG_FFT_SCALE0 = 12'h150;
localparam [11:0] REG_FFT_SCALE1 = 12'h154;
localparam [11:0] REG_EQ_ADAPT = 12'h158;
localparam [11:0] REG_TR_ACQ = 12'h15C;

localparam [11:0] REG_MON_CD = 12'h200;
localparam [11:0] REG_MON_TONE = 12'h204;
localparam [11:0] REG_MON_SYNTH = 12'h208;
localparam [11:0] REG_MON_FARROW = 12'h20C;
localparam [11:0] REG_MON_FO = 12'h210;
localparam [11:0] REG_MON_SNR = 12'h214;
localparam [11:0] REG_MON_DGD = 12'h218;
localparam [11:0] REG_MON_PILOT_ERR = 12'h21C;
localparam [11:0] REG_MON_PILOT_CNT = 12'h220;
localparam [11:0] REG_MON_SLIPS = 12'h224;
localparam [11:0] REG_MON_SAT = 12'h228;
localparam [11:0] REG_MON_ACQ = 12'h22C;
localparam [11:0] REG_MON_SLIPS_X = 12'h230;
localparam [11:0] REG_MON_SLIPS_Y = 12'h234;

// shadowed registers occupy consecutive words from here
localparam [11:0] REG_CFG_BASE = 12'h100;
localparam integer CFG_REGS = 24;
localparam [11:0] REG_MON_BASE = 12'h200;
localparam integer MON_REGS = 14;

// identification
localparam [31:0] KB_ID_VALUE = 32'h4B42_0100;

// BUILD
localparam integer BUILD_SYMS_LSB = 0;
localparam integer BUILD_SYMS_W = 8;
localparam integer BUILD_LOG2_NFFT_LSB = 8;
localparam integer BUILD_LOG2_NFFT_W = 4;
localparam integer BUILD_CD_MAX_LSB = 16;
localparam integer BUILD_CD_MAX_W = 16;

// CTRL
localparam integer CTRL_ENABLE = 0;
localparam integer CTRL_RESTART = 1;
localparam integer CTRL_COMMIT = 2;
localparam integer CTRL_MON_CLEAR = 3;

// STATUS
localparam integer STATUS_COMMIT_BUSY = 0;
localparam integer STATUS_TRACKING = 1;
localparam integer STATUS_CFG_VALID = 2;
localparam integer STATUS_SEQ_LSB = 4;
localparam integer STATUS_SEQ_W = 4;
localparam integer STATUS_CD_NEG = 8;
localparam integer STATUS_TR_LOCK = 9;
localparam integer STATUS_EA_CONV = 10;
localparam integer STATUS_FS_LOCK = 11;
localparam integer STATUS_FR_LOCK = 12;
localparam integer STATUS_CPR_LOCK = 13;
localparam integer STATUS_FS_SWAP = 14;
localparam integer STATUS_FS_CONJ_X = 15;
localparam integer STATUS_FS_CONJ_Y = 16;
localparam integer STATUS_CENTER_FAULT = 17;
localparam integer STATUS_EA_MODE_LSB = 20;
localparam integer STATUS_EA_MODE_W = 2;

// shadowed fields: offset, lsb, width, reset, min, max
localparam integer F_FORMAT_LSB = 0;
localparam integer F_FORMAT_W = 2;
localparam integer F_FORMAT_RST = 0;
localparam integer F_FORMAT_MIN = 0;
localparam integer F_FORMAT_MAX = 2;
localparam integer F_TRACK_RDE_LSB = 4;
localparam integer F_TRACK_RDE_W = 1;
localparam integer F_TRACK_RDE_RST = 0;

localparam integer F_CD_PSNM_LSB = 0;
localparam integer F_CD_PSNM_W = 18;
localparam integer F_CD_PSNM_RST = 0;
// signed, limited to plus or minus CD_MAX_PSNM of the build
localparam integer F_CD_SCAN_LSB = 31;

localparam integer F_PILOT_K_LSB = 0;
localparam integer F_PILOT_K_W = 9;
localparam integer F_PILOT_K_RST = 32;
localparam integer F_PILOT_K_MIN = 16;
localparam integer F_PILOT_K_MAX = 256;
localparam integer F_SF_WORDS_LSB = 12;
localparam integer F_SF_WORDS_W = 12;
localparam integer F_SF_WORDS_RST = 128;
localparam integer F_SF_WORDS_MIN = 64;
localparam integer F_SF_WORDS_MAX = 4095;

localparam integer F_TRAIN_WORDS_LSB = 0;
localparam integer F_TRAIN_WORDS_W = 7;
localparam integer F_TRAIN_WORDS_RST = 4;
localparam integer F_TRAIN_WORDS_MIN = 2;
localparam integer F_TRAIN_WORDS_MAX = 64;
localparam integer F_FS_MISS_LSB = 8;
localparam integer F_FS_MISS_W = 4;
localparam integer F_FS_MISS_RST = 3;
localparam integer F_FS_MISS_MIN = 1;
localparam integer F_FS_MISS_MAX = 15;
localparam integer F_FS_HITS_LSB = 12;
localparam integer F_FS_HITS_W = 4;
localparam integer F_FS_HITS_RST = 2;
localparam integer F_FS_HITS_MIN = 2;
localparam integer F_FS_HITS_MAX = 15;
localparam integer F_FS_THRESH_LSB = 16;
localparam integer F_FS_THRESH_W = 8;
localparam integer F_FS_THRESH_RST = 128;
localparam integer F_FS_THRESH_MIN = 16;
localparam integer F_FS_THRESH_MAX = 255;

// one field per lane, lane order XI, XQ, YI, YQ
localparam integer F_SKEW_INT_W = 4;
localparam integer F_SKEW_INT_RST = 0;
localparam integer F_SKEW_FRAC_W = 8;
localparam integer F_SKEW_FRAC_RST = 0;

localparam integer F_DC_SHIFT_LSB = 0;
localparam integer F_AGC_SHIFT_LSB = 8;
localparam integer F_GS_SHIFT_LSB = 16;
localparam integer F_IC_SHIFT_W = 4;
localparam integer F_IC_SHIFT_RST = 10;
localparam integer F_IC_SHIFT_MIN = 4;
localparam integer F_IC_SHIFT_MAX = 15;

localparam integer F_TR_KP_LSB = 0;
localparam integer F_TR_KI_LSB = 8;
localparam integer F_SYN_KP_LSB = 16;
localparam integer F_SYN_KI_LSB = 24;
localparam integer F_TR_SHIFT_W = 5;
localparam integer F_TR_KP_RST = 2;
localparam integer F_TR_KI_RST = 24;
localparam integer F_SYN_KP_RST = 2;
localparam integer F_SYN_KI_RST = 2;
localparam integer F_TR_SHIFT_MIN = 2;
localparam integer F_TR_SHIFT_MAX = 24;
// the loop rules leave no legal SYN_KI above these two
localparam integer F_TR_KP_MAX = 17;
localparam integer F_SYN_KP_MAX = 13;

// TR_ACQ, the same shifts for the timing step
localparam integer F_TR_KP_ACQ_LSB = 0;
localparam integer F_TR_ACQ_EN_LSB = 8;
localparam integer F_SYN_KP_ACQ_LSB = 16;
localparam integer F_SYN_KI_ACQ_LSB = 24;
localparam integer F_TR_KP_ACQ_RST = 1;
localparam integer F_TR_ACQ_EN_RST = 1;
localparam integer F_SYN_KP_ACQ_RST = 1;
localparam integer F_SYN_KI_ACQ_RST = 4;
localparam integer F_TR_ACQ_SHIFT_MIN = 1;

localparam integer F_EQ_TAPS_LSB = 0;
localparam integer F_EQ_TAPS_W = 6;
localparam integer F_EQ_TAPS_RST = 16;
localparam integer F_EQ_TAPS_MIN = 8;
localparam integer F_EQ_TAPS_MAX = 32;
localparam integer F_MU_LSB = 8;
localparam integer F_NU_LSB = 16;
localparam integer F_MU_DD_LSB = 24;
localparam integer F_EQ_SHIFT_W = 5;
localparam integer F_MU_RST = 7;
localparam integer F_MU_DD_RST = 8;
// rate term on at reset to follow SOP rotation, at the smallest NU of the DD rule of each build
localparam integer F_NU_RST_S32 = 15;
localparam integer F_NU_RST_S128 = 16;
localparam integer F_EQ_SHIFT_MIN = 7;
localparam integer F_EQ_SHIFT_MAX = 24;
// NU also takes 0, which turns the rate term off
localparam integer F_NU_OFF = 0;

localparam integer F_CONS_PERIOD_LSB = 0;
localparam integer F_CONS_PERIOD_W = 8;
localparam integer F_CONS_PERIOD_RST = 16;
localparam integer F_CONS_PERIOD_MIN = 1;
localparam integer F_CONS_PERIOD_MAX = 255;
localparam integer F_SING_COUNT_LSB = 8;
localparam integer F_SING_COUNT_W = 8;
localparam integer F_SING_COUNT_RST = 4;
localparam integer F_SING_COUNT_MIN = 1;
localparam integer F_SING_COUNT_MAX = 255;
localparam integer F_CMA_CONV_LSB = 16;
localparam integer F_CMA_CONV_W = 16;
localparam integer F_CMA_CONV_RST = 32768;
localparam integer F_CMA_CONV_MIN = 0;
localparam integer F_CMA_CONV_MAX = 65535;

localparam integer F_FINE_KP_LSB = 0;
localparam integer F_FINE_KI_LSB = 8;
localparam integer F_FR_SHIFT_W = 5;
localparam integer F_FINE_KP_RST = 4;
localparam integer F_FINE_KI_RST = 8;
localparam integer F_FR_SHIFT_MIN = 1;
localparam integer F_FINE_KP_MIN = 3;
localparam integer F_FINE_KI_MIN = 6;
localparam integer F_FR_SHIFT_MAX = 24;
localparam integer F_COARSE_AVG_LSB = 16;
localparam integer F_COARSE_AVG_W = 4;
localparam integer F_COARSE_AVG_RST = 1;
localparam integer F_COARSE_AVG_MIN = 1;
localparam integer F_COARSE_AVG_MAX = 15;
localparam integer F_LONG_LAG_LSB = 20;
localparam integer F_LONG_LAG_W = 8;
localparam integer F_LONG_LAG_RST = 16;
localparam integer F_LONG_LAG_MIN = 2;
localparam integer F_LONG_LAG_MAX = 128;

localparam integer F_ANGLES_LSB = 0;
localparam integer F_ANGLES_W = 6;
localparam integer F_ANGLES_RST = 16;
localparam integer F_ANGLES_MIN = 8;
localparam integer F_ANGLES_MAX = 32;
localparam integer F_BPS_WIN_LSB = 8;
localparam integer F_BPS_WIN_W = 6;
localparam integer F_BPS_WIN_RST = 32;
localparam integer F_BPS_WIN_MIN = 4;
localparam integer F_BPS_WIN_MAX = 32;
localparam integer F_SLIP_M_LSB = 16;
localparam integer F_SLIP_M_W = 4;
localparam integer F_SLIP_M_RST = 4;
localparam integer F_SLIP_M_MIN = 1;
localparam integer F_SLIP_M_MAX = 8;

localparam integer F_PHERR_BOUND_LSB = 0;
localparam integer F_PHERR_BOUND_W = 16;
localparam integer F_PHERR_BOUND_RST = 8192;
localparam integer F_PHERR_BOUND_MIN = 0;
localparam integer F_PHERR_BOUND_MAX = 65535;
localparam integer F_PHERR_COUNT_LSB = 16;
localparam integer F_PHERR_COUNT_W = 8;
localparam integer F_PHERR_COUNT_RST = 16;
localparam integer F_PHERR_COUNT_MIN = 1;
localparam integer F_PHERR_COUNT_MAX = 255;

localparam integer F_TONE_MIN_LSB = 0;
localparam integer F_TONE_MIN_W = 16;
localparam integer F_TONE_MIN_RST = 256;
localparam integer F_TONE_MIN_MIN = 0;
localparam integer F_TONE_MIN_MAX = 65535;

localparam integer F_CD_SETTLE_LSB = 0;
localparam integer F_SWITCH_SETTLE_LSB = 16;
localparam integer F_SETTLE_W = 16;
localparam integer F_CD_SETTLE_RST = 8;
localparam integer F_SWITCH_SETTLE_RST = 4;
localparam integer F_SETTLE_MIN = 1;
localparam integer F_SETTLE_MAX = 65535;

// one timeout per acquisition step, in units of 2^TIMEOUT_UNIT_LOG2 clocks
localparam integer F_TO_CD_LSB = 0;
localparam integer F_TO_TIMING_LSB = 16;
localparam integer F_TO_CMA_LSB = 0;
localparam integer F_TO_FRAME_LSB = 16;
localparam integer F_TO_FREQ_LSB = 0;
localparam integer F_TO_PHASE_LSB = 16;
localparam integer F_TO_SWITCH_LSB = 0;
localparam integer F_TIMEOUT_W = 16;
localparam integer F_TIMEOUT_RST = 1024;
localparam integer F_TIMEOUT_MIN = 1;
localparam integer F_TIMEOUT_MAX = 65535;
localparam integer TIMEOUT_UNIT_LOG2 = 6;

localparam integer F_FFT_SCALE_W = 9;
localparam integer F_FFT_FWD_LSB = 0;
localparam integer F_FFT_INV_LSB = 16;
localparam integer F_FFT_ERR_LSB = 0;
localparam integer F_FFT_CONS_LSB = 16;
localparam integer F_FFT_FWD_RST = 'h0AA;
localparam integer F_FFT_INV_RST = 'h055;
localparam integer F_FFT_ERR_RST = 'h055;
localparam integer F_FFT_CONS_RST = 'h0AA;

localparam integer F_SING_THRESH_LSB = 0;
localparam integer F_SING_THRESH_W = 8;
localparam integer F_SING_THRESH_RST = 32;
localparam integer F_SING_THRESH_MIN = 1;
localparam integer F_SING_THRESH_MAX = 255;
localparam integer F_CENTER_WIN_LSB = 8;
localparam integer F_CENTER_WIN_W = 6;
localparam integer F_CENTER_WIN_RST = 4;
localparam integer F_CENTER_WIN_MIN = 1;
localparam integer F_CENTER_WIN_MAX = 16;

// rules across fields, checked on the staged set at a commit
localparam integer RULE_SYN_KP_BELOW_TR_KP = 4;
localparam integer RULE_SYN_KI_OFFSET = 2;
localparam integer RULE_NU_ABOVE_MU = 6;
localparam integer RULE_MU_DD_RATE_MIN = 8;
localparam integer RULE_NU_ABOVE_MU_DD_S32 = 7;
localparam integer RULE_NU_ABOVE_MU_DD_S128 = 8;

// MON_FO is fr_freq * MON_FO_SCALE >> MON_FO_SHIFT in kHz, with the symbol rate S * 384 MHz
localparam integer MON_FO_SCALE = 3000;

// MON_ACQ
localparam integer MON_ACQ_DONE_LSB = 0;
localparam integer MON_ACQ_RESTART_LSB = 16;
localparam integer MON_ACQ_W = 16;

// reset values and implemented bits of the shadowed registers
localparam [31:0] REG_MODE_RESET = (F_FORMAT_RST << F_FORMAT_LSB) | (F_TRACK_RDE_RST << F_TRACK_RDE_LSB);
localparam [31:0] REG_MODE_MASK = 32'h0000_0013;
localparam [31:0] REG_CD_RESET = F_CD_PSNM_RST << F_CD_PSNM_LSB;
localparam [31:0] REG_CD_MASK = 32'h8003_FFFF;
localparam [31:0] REG_FRAME_RESET = (F_PILOT_K_RST << F_PILOT_K_LSB) | (F_SF_WORDS_RST << F_SF_WORDS_LSB);
localparam [31:0] REG_FRAME_MASK = 32'h00FF_F1FF;
localparam [31:0] REG_TRAIN_RESET = (F_TRAIN_WORDS_RST << F_TRAIN_WORDS_LSB) |
    (F_FS_MISS_RST << F_FS_MISS_LSB) | (F_FS_HITS_RST << F_FS_HITS_LSB) |
    (F_FS_THRESH_RST << F_FS_THRESH_LSB);
localparam [31:0] REG_TRAIN_MASK = 32'h00FF_FF7F;
localparam [31:0] REG_IC_SKEW_INT_RESET = 32'h0000_0000;
localparam [31:0] REG_IC_SKEW_INT_MASK = 32'h0000_FFFF;
localparam [31:0] REG_IC_SKEW_FRAC_RESET = 32'h0000_0000;
localparam [31:0] REG_IC_SKEW_FRAC_MASK = 32'hFFFF_FFFF;
localparam [31:0] REG_IC_GAIN_RESET = (F_IC_SHIFT_RST << F_DC_SHIFT_LSB) |
    (F_IC_SHIFT_RST << F_AGC_SHIFT_LSB) | (F_IC_SHIFT_RST << F_GS_SHIFT_LSB);
localparam [31:0] REG_IC_GAIN_MASK = 32'h000F_0F0F;
localparam [31:0] REG_TR_GAIN_RESET = (F_TR_KP_RST << F_TR_KP_LSB) | (F_TR_KI_RST << F_TR_KI_LSB) |
    (F_SYN_KP_RST << F_SYN_KP_LSB) | (F_SYN_KI_RST << F_SYN_KI_LSB);
localparam [31:0] REG_TR_GAIN_MASK = 32'h1F1F_1F1F;
localparam [31:0] REG_TR_ACQ_RESET = (F_TR_KP_ACQ_RST << F_TR_KP_ACQ_LSB) |
    (F_TR_ACQ_EN_RST << F_TR_ACQ_EN_LSB) | (F_SYN_KP_ACQ_RST << F_SYN_KP_ACQ_LSB) |
    (F_SYN_KI_ACQ_RST << F_SYN_KI_ACQ_LSB);
localparam [31:0] REG_TR_ACQ_MASK = 32'h1F1F_011F;
localparam [31:0] REG_EQ_RESET_S32 = (F_EQ_TAPS_RST << F_EQ_TAPS_LSB) | (F_MU_RST << F_MU_LSB) |
    (F_NU_RST_S32 << F_NU_LSB) | (F_MU_DD_RST << F_MU_DD_LSB);
localparam [31:0] REG_EQ_RESET_S128 = (F_EQ_TAPS_RST << F_EQ_TAPS_LSB) | (F_MU_RST << F_MU_LSB) |
    (F_NU_RST_S128 << F_NU_LSB) | (F_MU_DD_RST << F_MU_DD_LSB);
localparam [31:0] REG_EQ_MASK = 32'h1F1F_1F3F;
localparam [31:0] REG_EQ_CONS_RESET = (F_CONS_PERIOD_RST << F_CONS_PERIOD_LSB) |
    (F_SING_COUNT_RST << F_SING_COUNT_LSB) | (F_CMA_CONV_RST << F_CMA_CONV_LSB);
localparam [31:0] REG_EQ_CONS_MASK = 32'hFFFF_FFFF;
localparam [31:0] REG_FR_RESET = (F_FINE_KP_RST << F_FINE_KP_LSB) | (F_FINE_KI_RST << F_FINE_KI_LSB) |
    (F_COARSE_AVG_RST << F_COARSE_AVG_LSB) | (F_LONG_LAG_RST << F_LONG_LAG_LSB);
localparam [31:0] REG_FR_MASK = 32'h0FFF_1F1F;
localparam [31:0] REG_CPR_RESET = (F_ANGLES_RST << F_ANGLES_LSB) | (F_BPS_WIN_RST << F_BPS_WIN_LSB) |
    (F_SLIP_M_RST << F_SLIP_M_LSB);
localparam [31:0] REG_CPR_MASK = 32'h000F_3F3F;
localparam [31:0] REG_LOSS_RESET = (F_PHERR_BOUND_RST << F_PHERR_BOUND_LSB) |
    (F_PHERR_COUNT_RST << F_PHERR_COUNT_LSB);
localparam [31:0] REG_LOSS_MASK = 32'h00FF_FFFF;
localparam [31:0] REG_TONE_RESET = F_TONE_MIN_RST << F_TONE_MIN_LSB;
localparam [31:0] REG_TONE_MASK = 32'h0000_FFFF;
localparam [31:0] REG_SETTLE_RESET = (F_CD_SETTLE_RST << F_CD_SETTLE_LSB) |
    (F_SWITCH_SETTLE_RST << F_SWITCH_SETTLE_LSB);
localparam [31:0] REG_SETTLE_MASK = 32'hFFFF_FFFF;
localparam [31:0] REG_TIMEOUT_RESET = (F_TIMEOUT_RST << 0) | (F_TIMEOUT_RST << F_TIMEOUT_W);
localparam [31:0] REG_TIMEOUT_MASK = 32'hFFFF_FFFF;
localparam [31:0] REG_TIMEOUT3_RESET = F_TIMEOUT_RST << F_TO_SWITCH_LSB;
localparam [31:0] REG_TIMEOUT3_MASK = 32'h0000_FFFF;
localparam [31:0] REG_FFT_SCALE0_RESET = (F_FFT_FWD_RST << F_FFT_FWD_LSB) |
    (F_FFT_INV_RST << F_FFT_INV_LSB);
localparam [31:0] REG_FFT_SCALE1_RESET = (F_FFT_ERR_RST << F_FFT_ERR_LSB) |
    (F_FFT_CONS_RST << F_FFT_CONS_LSB);
localparam [31:0] REG_FFT_SCALE_MASK = 32'h01FF_01FF;
localparam [31:0] REG_EQ_ADAPT_RESET = (F_SING_THRESH_RST << F_SING_THRESH_LSB) |
    (F_CENTER_WIN_RST << F_CENTER_WIN_LSB);
localparam [31:0] REG_EQ_ADAPT_MASK = 32'h0000_3FFF;
/* verilator lint_on UNUSEDPARAM */
