// every including module uses a subset of these names
/* verilator lint_off UNUSEDPARAM */
// included inside a module body after its SYMS_PER_CLK parameter
localparam integer S = SYMS_PER_CLK;
localparam integer LOG2_S = (S == 128) ? 7 : (S == 64) ? 6 : (S == 32) ? 5 : (S == 16) ? 4 : 3;
localparam integer SPC = 2 * S;
localparam integer NFFT = 4 * S;
localparam integer LOG2_NFFT = LOG2_S + 2;
localparam integer NHALF = 2 * S;
localparam integer LOG2_NHALF = LOG2_S + 1;
localparam integer LLR_PER_WORD = 12 * S;

// The synthesizer word moves the sampling phase by 2S x 2^-32 sample per clock, so the outer
// timing loop shifts both of its paths by log2(S / 32) more to keep one loop at every build.
localparam integer TR_SYN_SHIFT = LOG2_S - 5;

// The tone window of the timing detector spans 512 new samples at every build. The large build
// averages 2 blocks, not 8, to keep 3 clocks of group delay out of its longer loop.
localparam integer TR_WINDOW_SHIFT = 8 - LOG2_S;

// widest dispersion in ps/nm that the overlap keeps at the largest span
localparam integer CD_MAX_PSNM = (S == 32) ? 12000 : 5000;

// phase per bin squared and ps/nm, in 2^-40 turn, at 1550 nm and 192 MHz bins
localparam integer CD_PHASE_W = 40;
localparam integer CD_BETA = 162411;

// phase slope of the timing tone, summed by the dispersion sign trial
localparam integer SLOPE_W = 32;
localparam integer SLOPE_SUM_W = 48;
localparam integer SLOPE_NORM_W = 18;
localparam integer SLOPE_SKIP = 64;
localparam integer SLOPE_GUARD = 8;

// Below this dispersion the sign trial compares tone phase slopes, at and above it the tone
// magnitudes. The slope per bin is four times larger at the large build, where the wrong sign's
// angle passes pi near 1,650 ps/nm and folds back to the margin near 3,200 ps/nm. The margin of
// 0.2 rad is held as its cos and sin in unsigned Q0.16.
localparam integer SIGN_SLOPE_MAX_PSNM = (S == 32) ? 4000 : 2000;
localparam integer SIGN_SLOPE_COS = 64230;
localparam integer SIGN_SLOPE_SIN = 13020;
/* verilator lint_on UNUSEDPARAM */
