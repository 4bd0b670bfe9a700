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
localparam [11:0] REG_TIMEOUT0 = 12'h140;
localparam [11:0] REG_TIMEOUT1 = 12'h144;
localparam [11:0] REG_TIMEOUT2 = 12'h148;
localparam [11:0] REG_TIMEOUT3 = 12'h14C;
localparam [11:0] REG_FFT_SCALE0 = 12'h150;
localparam [11:0] REG_FFT_SCALE1 = 12'h154;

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

// identification
localparam [31:0] KB_ID_VALUE = 32'h4B42_0100;

// CTRL
localparam integer CTRL_ENABLE = 0;
localparam integer CTRL_RESTART = 1;
localparam integer CTRL_COMMIT = 2;

// STATUS
localparam integer STATUS_COMMIT_BUSY = 0;
localparam integer STATUS_TRACKING = 1;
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
localparam integer STATUS_EA_MODE_LSB = 20;
localparam integer STATUS_EA_MODE_W = 2;

// shadowed fields: offset, lsb, width, reset, min, max
localparam integer F_FORMAT_LSB = 0;
localparam integer F_FORMAT_W = 2;
localparam integer F_FORMAT_RST = 0;
localparam integer F_FORMAT_MIN = 0;
localparam integer F_FORMAT_MAX = 2;
localparam integer F_TRACK_RDE_LSB = 4;

localparam integer F_CD_PSNM_LSB = 0;
localparam integer F_CD_PSNM_W = 18;
localparam integer F_CD_PSNM_RST = 0;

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

localparam integer F_SKEW_INT_W = 4;
localparam integer F_SKEW_FRAC_W = 8;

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
localparam integer F_TR_KP_RST = 6;
localparam integer F_TR_KI_RST = 12;
localparam integer F_SYN_KP_RST = 8;
localparam integer F_SYN_KI_RST = 16;
localparam integer F_TR_SHIFT_MIN = 2;
localparam integer F_TR_SHIFT_MAX = 24;

localparam integer F_EQ_TAPS_LSB = 0;
localparam integer F_EQ_TAPS_W = 6;
localparam integer F_EQ_TAPS_RST = 16;
localparam integer F_EQ_TAPS_MIN = 8;
localparam integer F_EQ_TAPS_MAX = 32;
localparam integer F_MU_LSB = 8;
localparam integer F_NU_LSB = 16;
localparam integer F_MU_DD_LSB = 24;
localparam integer F_EQ_SHIFT_W = 5;
localparam integer F_MU_RST = 10;
localparam integer F_NU_RST = 0;
localparam integer F_MU_DD_RST = 10;
localparam integer F_EQ_SHIFT_MIN = 4;
localparam integer F_EQ_SHIFT_MAX = 24;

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
localparam integer F_CMA_CONV_RST = 8192;

localparam integer F_FINE_KP_LSB = 0;
localparam integer F_FINE_KI_LSB = 8;
localparam integer F_FR_SHIFT_W = 5;
localparam integer F_FINE_KP_RST = 4;
localparam integer F_FINE_KI_RST = 8;
localparam integer F_FR_SHIFT_MIN = 1;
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
localparam integer F_BPS_WIN_RST = 16;
localparam integer F_BPS_WIN_MIN = 4;
localparam integer F_BPS_WIN_MAX = 32;
localparam integer F_SLIP_M_LSB = 16;
localparam integer F_SLIP_M_W = 4;
localparam integer F_SLIP_M_RST = 4;
localparam integer F_SLIP_M_MIN = 1;
localparam integer F_SLIP_M_MAX = 8;

localparam integer F_PHERR_BOUND_LSB = 0;
localparam integer F_PHERR_BOUND_W = 16;
localparam integer F_PHERR_BOUND_RST = 4096;
localparam integer F_PHERR_COUNT_LSB = 16;
localparam integer F_PHERR_COUNT_W = 8;
localparam integer F_PHERR_COUNT_RST = 16;
localparam integer F_PHERR_COUNT_MIN = 1;
localparam integer F_PHERR_COUNT_MAX = 255;

localparam integer F_TONE_MIN_LSB = 0;
localparam integer F_TONE_MIN_W = 16;
localparam integer F_TONE_MIN_RST = 256;

localparam integer F_TIMEOUT_W = 16;
localparam integer F_TIMEOUT_RST = 1024;
localparam integer TIMEOUT_UNIT_LOG2 = 6;

localparam integer F_FFT_SCALE_W = 9;
localparam integer F_FFT_FWD_LSB = 0;
localparam integer F_FFT_INV_LSB = 16;
localparam integer F_FFT_ERR_LSB = 0;
localparam integer F_FFT_CONS_LSB = 16;
localparam integer F_FFT_FWD_RST = 9'h0AA;
localparam integer F_FFT_INV_RST = 9'h055;
localparam integer F_FFT_ERR_RST = 9'h055;
localparam integer F_FFT_CONS_RST = 9'h0AA;
