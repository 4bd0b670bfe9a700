#ifndef KB_REGS_H
#define KB_REGS_H

#include <stdint.h>

/* register byte offsets */
#define KB_REG_ID 0x00000000u
#define KB_REG_BUILD 0x00000004u
#define KB_REG_CTRL 0x00000008u
#define KB_REG_STATUS 0x0000000Cu
#define KB_REG_IRQ_STATUS 0x00000010u
#define KB_REG_IRQ_ENABLE 0x00000014u

#define KB_REG_MODE 0x00000100u
#define KB_REG_CD 0x00000104u
#define KB_REG_FRAME 0x00000108u
#define KB_REG_TRAIN 0x0000010Cu
#define KB_REG_IC_SKEW_INT 0x00000110u
#define KB_REG_IC_SKEW_FRAC 0x00000114u
#define KB_REG_IC_GAIN 0x00000118u
#define KB_REG_TR_GAIN 0x0000011Cu
#define KB_REG_EQ 0x00000120u
#define KB_REG_EQ_CONS 0x00000124u
#define KB_REG_FR 0x00000128u
#define KB_REG_CPR 0x0000012Cu
#define KB_REG_LOSS 0x00000130u
#define KB_REG_TONE 0x00000134u
#define KB_REG_SETTLE 0x00000138u
#define KB_REG_TIMEOUT0 0x00000140u
#define KB_REG_TIMEOUT1 0x00000144u
#define KB_REG_TIMEOUT2 0x00000148u
#define KB_REG_TIMEOUT3 0x0000014Cu
#define KB_REG_FFT_SCALE0 0x00000150u
#define KB_REG_FFT_SCALE1 0x00000154u
#define KB_REG_EQ_ADAPT 0x00000158u
#define KB_REG_TR_ACQ 0x0000015Cu

#define KB_REG_MON_CD 0x00000200u
#define KB_REG_MON_TONE 0x00000204u
#define KB_REG_MON_SYNTH 0x00000208u
#define KB_REG_MON_FARROW 0x0000020Cu
#define KB_REG_MON_FO 0x00000210u
#define KB_REG_MON_SNR 0x00000214u
#define KB_REG_MON_DGD 0x00000218u
#define KB_REG_MON_PILOT_ERR 0x0000021Cu
#define KB_REG_MON_PILOT_CNT 0x00000220u
#define KB_REG_MON_SLIPS 0x00000224u
#define KB_REG_MON_SAT 0x00000228u
#define KB_REG_MON_ACQ 0x0000022Cu
#define KB_REG_MON_SLIPS_X 0x00000230u
#define KB_REG_MON_SLIPS_Y 0x00000234u

/* shadowed registers occupy consecutive words from here */
#define KB_REG_CFG_BASE 0x00000100u
#define KB_CFG_REGS 24
#define KB_REG_MON_BASE 0x00000200u
#define KB_MON_REGS 14

/* identification */
#define KB_KB_ID_VALUE 0x4B420100u

/* BUILD */
#define KB_BUILD_SYMS_LSB 0
#define KB_BUILD_SYMS_W 8
#define KB_BUILD_LOG2_NFFT_LSB 8
#define KB_BUILD_LOG2_NFFT_W 4
#define KB_BUILD_CD_MAX_LSB 16
#define KB_BUILD_CD_MAX_W 16

/* CTRL */
#define KB_CTRL_ENABLE 0
#define KB_CTRL_RESTART 1
#define KB_CTRL_COMMIT 2
#define KB_CTRL_MON_CLEAR 3

/* STATUS */
#define KB_STATUS_COMMIT_BUSY 0
#define KB_STATUS_TRACKING 1
#define KB_STATUS_CFG_VALID 2
#define KB_STATUS_SEQ_LSB 4
#define KB_STATUS_SEQ_W 4
#define KB_STATUS_CD_NEG 8
#define KB_STATUS_TR_LOCK 9
#define KB_STATUS_EA_CONV 10
#define KB_STATUS_FS_LOCK 11
#define KB_STATUS_FR_LOCK 12
#define KB_STATUS_CPR_LOCK 13
#define KB_STATUS_FS_SWAP 14
#define KB_STATUS_FS_CONJ_X 15
#define KB_STATUS_FS_CONJ_Y 16
#define KB_STATUS_CENTER_FAULT 17
#define KB_STATUS_EA_MODE_LSB 20
#define KB_STATUS_EA_MODE_W 2

/* STATUS.SEQ values */
#define KB_SEQ_IDLE 0
#define KB_SEQ_WAIT_CFG 1
#define KB_SEQ_CD_POS 2
#define KB_SEQ_CD_NEG 3
#define KB_SEQ_TIMING 4
#define KB_SEQ_CMA 5
#define KB_SEQ_FRAME 6
#define KB_SEQ_FREQ 7
#define KB_SEQ_PHASE 8
#define KB_SEQ_SWITCH 9
#define KB_SEQ_TRACK 10

/* STATUS.EA_MODE values */
#define KB_EA_MODE_HOLD 0
#define KB_EA_MODE_CMA 1
#define KB_EA_MODE_RDE 2
#define KB_EA_MODE_DD 3

/* MODE.FORMAT values */
#define KB_FMT_QPSK 0
#define KB_FMT_QAM16 1
#define KB_FMT_QAM64 2

/* IRQ_STATUS and IRQ_ENABLE bits */
#define KB_CAUSE_LOCK 0
#define KB_CAUSE_LOSS 1
#define KB_CAUSE_TIMEOUT 2
#define KB_CAUSE_UNDERRUN 3
#define KB_CAUSE_COMMIT 4
#define KB_CAUSE_SLIP 5
#define KB_CAUSE_SINGULAR 6
#define KB_CAUSE_FARROW_SAT 7
#define KB_CAUSE_SAT 8
#define KB_CAUSE_CD_NEG 9
#define KB_CAUSE_CENTER 10
#define KB_NUM_CAUSES 11

/* shadowed fields: offset, lsb, width, reset, min, max */
#define KB_F_FORMAT_LSB 0
#define KB_F_FORMAT_W 2
#define KB_F_FORMAT_RST 0
#define KB_F_FORMAT_MIN 0
#define KB_F_FORMAT_MAX 2
#define KB_F_TRACK_RDE_LSB 4
#define KB_F_TRACK_RDE_W 1
#define KB_F_TRACK_RDE_RST 0

#define KB_F_CD_PSNM_LSB 0
#define KB_F_CD_PSNM_W 18
#define KB_F_CD_PSNM_RST 0
#define KB_F_CD_SCAN_LSB 31
/* signed, limited to plus or minus CD_MAX_PSNM of the build */

#define KB_F_PILOT_K_LSB 0
#define KB_F_PILOT_K_W 9
#define KB_F_PILOT_K_RST 32
#define KB_F_PILOT_K_MIN 16
#define KB_F_PILOT_K_MAX 256
#define KB_F_SF_WORDS_LSB 12
#define KB_F_SF_WORDS_W 12
#define KB_F_SF_WORDS_RST 128
#define KB_F_SF_WORDS_MIN 64
#define KB_F_SF_WORDS_MAX 4095

#define KB_F_TRAIN_WORDS_LSB 0
#define KB_F_TRAIN_WORDS_W 7
#define KB_F_TRAIN_WORDS_RST 4
#define KB_F_TRAIN_WORDS_MIN 2
#define KB_F_TRAIN_WORDS_MAX 64
#define KB_F_FS_MISS_LSB 8
#define KB_F_FS_MISS_W 4
#define KB_F_FS_MISS_RST 3
#define KB_F_FS_MISS_MIN 1
#define KB_F_FS_MISS_MAX 15
#define KB_F_FS_HITS_LSB 12
#define KB_F_FS_HITS_W 4
#define KB_F_FS_HITS_RST 2
#define KB_F_FS_HITS_MIN 2
#define KB_F_FS_HITS_MAX 15
#define KB_F_FS_THRESH_LSB 16
#define KB_F_FS_THRESH_W 8
#define KB_F_FS_THRESH_RST 128
#define KB_F_FS_THRESH_MIN 16
#define KB_F_FS_THRESH_MAX 255

/* one field per lane, lane order XI, XQ, YI, YQ */
#define KB_F_SKEW_INT_W 4
#define KB_F_SKEW_INT_RST 0
#define KB_F_SKEW_FRAC_W 8
#define KB_F_SKEW_FRAC_RST 0

#define KB_F_DC_SHIFT_LSB 0
#define KB_F_AGC_SHIFT_LSB 8
#define KB_F_GS_SHIFT_LSB 16
#define KB_F_IC_SHIFT_W 4
#define KB_F_IC_SHIFT_RST 10
#define KB_F_IC_SHIFT_MIN 4
#define KB_F_IC_SHIFT_MAX 15

#define KB_F_TR_KP_LSB 0
#define KB_F_TR_KI_LSB 8
#define KB_F_SYN_KP_LSB 16
#define KB_F_SYN_KI_LSB 24
#define KB_F_TR_SHIFT_W 5
#define KB_F_TR_KP_RST 2
#define KB_F_TR_KI_RST 24
#define KB_F_SYN_KP_RST 2
#define KB_F_SYN_KI_RST 2
#define KB_F_TR_SHIFT_MIN 2
#define KB_F_TR_SHIFT_MAX 24
#define KB_F_TR_KP_MAX 17
#define KB_F_SYN_KP_MAX 13

/* TR_ACQ, the same shifts for the timing step */
#define KB_F_TR_KP_ACQ_LSB 0
#define KB_F_TR_ACQ_EN_LSB 8
#define KB_F_SYN_KP_ACQ_LSB 16
#define KB_F_SYN_KI_ACQ_LSB 24
#define KB_F_TR_KP_ACQ_RST 1
#define KB_F_TR_ACQ_EN_RST 1
#define KB_F_SYN_KP_ACQ_RST 1
#define KB_F_SYN_KI_ACQ_RST 4
#define KB_F_TR_ACQ_SHIFT_MIN 1

#define KB_F_EQ_TAPS_LSB 0
#define KB_F_EQ_TAPS_W 6
#define KB_F_EQ_TAPS_RST 16
#define KB_F_EQ_TAPS_MIN 8
#define KB_F_EQ_TAPS_MAX 32
#define KB_F_MU_LSB 8
#define KB_F_NU_LSB 16
#define KB_F_MU_DD_LSB 24
#define KB_F_EQ_SHIFT_W 5
#define KB_F_MU_RST 7
#define KB_F_MU_DD_RST 8
/* rate term on at reset to follow SOP rotation, at the smallest NU of the DD rule of each build */
#define KB_F_NU_RST_S32 15
#define KB_F_NU_RST_S128 16
#define KB_F_EQ_SHIFT_MIN 7
#define KB_F_EQ_SHIFT_MAX 24
/* NU also takes 0, which turns the rate term off */
#define KB_F_NU_OFF 0

#define KB_F_CONS_PERIOD_LSB 0
#define KB_F_CONS_PERIOD_W 8
#define KB_F_CONS_PERIOD_RST 16
#define KB_F_CONS_PERIOD_MIN 1
#define KB_F_CONS_PERIOD_MAX 255
#define KB_F_SING_COUNT_LSB 8
#define KB_F_SING_COUNT_W 8
#define KB_F_SING_COUNT_RST 4
#define KB_F_SING_COUNT_MIN 1
#define KB_F_SING_COUNT_MAX 255
#define KB_F_CMA_CONV_LSB 16
#define KB_F_CMA_CONV_W 16
#define KB_F_CMA_CONV_RST 32768
#define KB_F_CMA_CONV_MIN 0
#define KB_F_CMA_CONV_MAX 65535

#define KB_F_FINE_KP_LSB 0
#define KB_F_FINE_KI_LSB 8
#define KB_F_FR_SHIFT_W 5
#define KB_F_FINE_KP_RST 4
#define KB_F_FINE_KI_RST 8
#define KB_F_FR_SHIFT_MIN 1
#define KB_F_FINE_KP_MIN 3
#define KB_F_FINE_KI_MIN 6
#define KB_F_FR_SHIFT_MAX 24
#define KB_F_COARSE_AVG_LSB 16
#define KB_F_COARSE_AVG_W 4
#define KB_F_COARSE_AVG_RST 1
#define KB_F_COARSE_AVG_MIN 1
#define KB_F_COARSE_AVG_MAX 15
#define KB_F_LONG_LAG_LSB 20
#define KB_F_LONG_LAG_W 8
#define KB_F_LONG_LAG_RST 16
#define KB_F_LONG_LAG_MIN 2
#define KB_F_LONG_LAG_MAX 128

#define KB_F_ANGLES_LSB 0
#define KB_F_ANGLES_W 6
#define KB_F_ANGLES_RST 16
#define KB_F_ANGLES_MIN 8
#define KB_F_ANGLES_MAX 32
#define KB_F_BPS_WIN_LSB 8
#define KB_F_BPS_WIN_W 6
#define KB_F_BPS_WIN_RST 32
#define KB_F_BPS_WIN_MIN 4
#define KB_F_BPS_WIN_MAX 32
#define KB_F_SLIP_M_LSB 16
#define KB_F_SLIP_M_W 4
#define KB_F_SLIP_M_RST 4
#define KB_F_SLIP_M_MIN 1
#define KB_F_SLIP_M_MAX 8

#define KB_F_PHERR_BOUND_LSB 0
#define KB_F_PHERR_BOUND_W 16
#define KB_F_PHERR_BOUND_RST 8192
#define KB_F_PHERR_BOUND_MIN 0
#define KB_F_PHERR_BOUND_MAX 65535
#define KB_F_PHERR_COUNT_LSB 16
#define KB_F_PHERR_COUNT_W 8
#define KB_F_PHERR_COUNT_RST 16
#define KB_F_PHERR_COUNT_MIN 1
#define KB_F_PHERR_COUNT_MAX 255

#define KB_F_TONE_MIN_LSB 0
#define KB_F_TONE_MIN_W 16
#define KB_F_TONE_MIN_RST 256
#define KB_F_TONE_MIN_MIN 0
#define KB_F_TONE_MIN_MAX 65535

#define KB_F_CD_SETTLE_LSB 0
#define KB_F_SWITCH_SETTLE_LSB 16
#define KB_F_SETTLE_W 16
#define KB_F_CD_SETTLE_RST 8
#define KB_F_SWITCH_SETTLE_RST 4
#define KB_F_SETTLE_MIN 1
#define KB_F_SETTLE_MAX 65535

/* one timeout per acquisition step, in units of 2^TIMEOUT_UNIT_LOG2 clocks */
#define KB_F_TO_CD_LSB 0
#define KB_F_TO_TIMING_LSB 16
#define KB_F_TO_CMA_LSB 0
#define KB_F_TO_FRAME_LSB 16
#define KB_F_TO_FREQ_LSB 0
#define KB_F_TO_PHASE_LSB 16
#define KB_F_TO_SWITCH_LSB 0
#define KB_F_TIMEOUT_W 16
#define KB_F_TIMEOUT_RST 1024
#define KB_F_TIMEOUT_MIN 1
#define KB_F_TIMEOUT_MAX 65535
#define KB_TIMEOUT_UNIT_LOG2 6

#define KB_F_FFT_SCALE_W 9
#define KB_F_FFT_FWD_LSB 0
#define KB_F_FFT_INV_LSB 16
#define KB_F_FFT_ERR_LSB 0
#define KB_F_FFT_CONS_LSB 16
#define KB_F_FFT_FWD_RST 170
#define KB_F_FFT_INV_RST 85
#define KB_F_FFT_ERR_RST 85
#define KB_F_FFT_CONS_RST 170

#define KB_F_SING_THRESH_LSB 0
#define KB_F_SING_THRESH_W 8
#define KB_F_SING_THRESH_RST 32
#define KB_F_SING_THRESH_MIN 1
#define KB_F_SING_THRESH_MAX 255
#define KB_F_CENTER_WIN_LSB 8
#define KB_F_CENTER_WIN_W 6
#define KB_F_CENTER_WIN_RST 4
#define KB_F_CENTER_WIN_MIN 1
#define KB_F_CENTER_WIN_MAX 16

/* rules across fields, checked on the staged set at a commit */
#define KB_RULE_SYN_KP_BELOW_TR_KP 4
#define KB_RULE_SYN_KI_OFFSET 2
#define KB_RULE_NU_ABOVE_MU 6
#define KB_RULE_MU_DD_RATE_MIN 8
#define KB_RULE_NU_ABOVE_MU_DD_S32 7
#define KB_RULE_NU_ABOVE_MU_DD_S128 8

/* MON_FO in kHz is fr_freq * KB_MON_FO_SCALE >> (25 - log2 of symbols per clock) */
#define KB_MON_FO_SCALE 3000

/* MON_ACQ */
#define KB_MON_ACQ_DONE_LSB 0
#define KB_MON_ACQ_RESTART_LSB 16
#define KB_MON_ACQ_W 16

/* reset values and implemented bits of the shadowed registers */
#define KB_REG_MODE_RESET 0x00000000u
#define KB_REG_MODE_MASK 0x00000013u
#define KB_REG_CD_RESET 0x00000000u
#define KB_REG_CD_MASK 0x8003FFFFu
#define KB_REG_FRAME_RESET 0x00080020u
#define KB_REG_FRAME_MASK 0x00FFF1FFu
#define KB_REG_TRAIN_RESET 0x00802304u
#define KB_REG_TRAIN_MASK 0x00FFFF7Fu
#define KB_REG_IC_SKEW_INT_RESET 0x00000000u
#define KB_REG_IC_SKEW_INT_MASK 0x0000FFFFu
#define KB_REG_IC_SKEW_FRAC_RESET 0x00000000u
#define KB_REG_IC_SKEW_FRAC_MASK 0xFFFFFFFFu
#define KB_REG_IC_GAIN_RESET 0x000A0A0Au
#define KB_REG_IC_GAIN_MASK 0x000F0F0Fu
#define KB_REG_TR_GAIN_RESET 0x02021802u
#define KB_REG_TR_GAIN_MASK 0x1F1F1F1Fu
#define KB_REG_TR_ACQ_RESET 0x04010101u
#define KB_REG_TR_ACQ_MASK 0x1F1F011Fu
#define KB_REG_EQ_RESET_S32 0x080F0710u
#define KB_REG_EQ_RESET_S128 0x08100710u
#define KB_REG_EQ_MASK 0x1F1F1F3Fu
#define KB_REG_EQ_CONS_RESET 0x80000410u
#define KB_REG_EQ_CONS_MASK 0xFFFFFFFFu
#define KB_REG_FR_RESET 0x01010804u
#define KB_REG_FR_MASK 0x0FFF1F1Fu
#define KB_REG_CPR_RESET 0x00042010u
#define KB_REG_CPR_MASK 0x000F3F3Fu
#define KB_REG_LOSS_RESET 0x00102000u
#define KB_REG_LOSS_MASK 0x00FFFFFFu
#define KB_REG_TONE_RESET 0x00000100u
#define KB_REG_TONE_MASK 0x0000FFFFu
#define KB_REG_SETTLE_RESET 0x00040008u
#define KB_REG_SETTLE_MASK 0xFFFFFFFFu
#define KB_REG_TIMEOUT_RESET 0x04000400u
#define KB_REG_TIMEOUT_MASK 0xFFFFFFFFu
#define KB_REG_TIMEOUT3_RESET 0x00000400u
#define KB_REG_TIMEOUT3_MASK 0x0000FFFFu
#define KB_REG_FFT_SCALE0_RESET 0x005500AAu
#define KB_REG_FFT_SCALE1_RESET 0x00AA0055u
#define KB_REG_FFT_SCALE_MASK 0x01FF01FFu
#define KB_REG_EQ_ADAPT_RESET 0x00000420u
#define KB_REG_EQ_ADAPT_MASK 0x00003FFFu


/* field access */
#define KB_FIELD_GET(word, lsb, width) (((word) >> (lsb)) & ((1u << (width)) - 1u))
#define KB_FIELD_SET(word, lsb, width, value) \
  (((word) & ~(((1u << (width)) - 1u) << (lsb))) | (((uint32_t)(value) & ((1u << (width)) - 1u)) << (lsb)))

#endif
