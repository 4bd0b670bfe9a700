// every including module uses a subset of these names
/* verilator lint_off UNUSEDPARAM */
// sample and symbol words
localparam integer ADC_W = 8;
localparam integer SAMP_W = 12;
localparam integer SAMP_FRAC = 9;
localparam integer FFT_W = 16;
localparam integer TW_W = 16;
localparam integer COEF_W = 16;
localparam integer SYM_W = 12;
localparam integer SYM_FRAC = 9;

// equalizer taps, stored and used
localparam integer WST_W = 24;
localparam integer WM_W = 16;
localparam integer WM_FRAC = 13;
// rate state v, held below the lsb of w
localparam integer V_FRAC = 4;

// phase and frequency
localparam integer PH_W = 16;
localparam integer NCO_W = 32;
localparam integer FARROW_MU_W = 16;
localparam integer SYNTH_W = 24;

// decoder side
localparam integer LLR_W = 8;

// control
localparam integer APB_AW = 12;
localparam integer APB_DW = 32;
localparam integer EPOCH_W = 1;
localparam integer TAG_W = 2;
localparam integer REF_W = 2;
/* verilator lint_on UNUSEDPARAM */
