module kb_ea_coef (
    clk,
    rst_n,
    cfg_mu,
    cfg_nu,
    freeze,
    seed,
    reseed,
    in_valid,
    grad,
    read_set,
    read_data,
    apply_valid,
    apply_set,
    apply_shift,
    apply_generation,
    apply_data,
    taps,
    generation,
    sat
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer GRAD_W = 24;
  parameter integer GRAD_ALIGN = 6;
  parameter integer GEN_W = 4;
  parameter integer SEED_HOLD = 63;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer NUM_WORDS = 4 * NFFT * 2;
  localparam integer GRAD_BUS_W = NUM_WORDS * GRAD_W;
  localparam integer W_BUS_W = NUM_WORDS * WM_W;
  localparam integer VST_W = WST_W + V_FRAC;
  localparam integer CW = FFT_W;
  localparam integer SET_WORDS = NFFT * 2;
  localparam integer VEC_W = SET_WORDS * CW;
  localparam integer SHIFT_W = 5;
  localparam integer SEED_SHIFT = WST_W - WM_W;
  localparam real PI = 3.141592653589793;
  localparam integer HOLD_W = 6;
  localparam [F_EQ_SHIFT_W-1:0] ALIGN = GRAD_ALIGN[F_EQ_SHIFT_W-1:0];

  // W is kept half an output LSB high, so its top WM_W bits are already rounded
  localparam [WST_W-1:0] BIAS = {{(WST_W - 1) {1'b0}}, 1'b1} << (WST_W - WM_W - 1);

  input wire clk;
  input wire rst_n;
  input wire [F_EQ_SHIFT_W-1:0] cfg_mu;
  input wire [F_EQ_SHIFT_W-1:0] cfg_nu;
  input wire freeze;
  input wire seed;
  input wire reseed;
  input wire in_valid;
  input wire [GRAD_BUS_W-1:0] grad;
  input wire [2:0] read_set;
  output wire [VEC_W-1:0] read_data;
  input wire apply_valid;
  input wire [2:0] apply_set;
  input wire [SHIFT_W-1:0] apply_shift;
  input wire [GEN_W-1:0] apply_generation;
  input wire [VEC_W-1:0] apply_data;
  output wire [W_BUS_W-1:0] taps;
  output reg [GEN_W-1:0] generation;
  output wire sat;

  // v is read at the lsb of w, because a coarser read leaves a rate outside the span that stays
  // under the dead zone of the pass
  function [CW-1:0] vwindow;
    input [VST_W-1:0] value;
    begin
      if (value[VST_W-1] && !(&value[VST_W-2:CW+V_FRAC-1])) begin
        vwindow = {1'b1, {(CW - 1) {1'b0}}};
      end else if (!value[VST_W-1] && (|value[VST_W-2:CW+V_FRAC-1])) begin
        vwindow = {1'b0, {(CW - 1) {1'b1}}};
      end else begin
        vwindow = value[CW+V_FRAC-1:V_FRAC];
      end
    end
  endfunction

  // the xx and yy sets start as a half-sample delay. the timing loop can settle with the symbol
  // centres on either sample phase, and a centre-tap identity on the wrong phase is a saddle of the
  // cma cost that the loop does not leave at the reset step size.
  // the seed is 0 above 0.5625/T, just outside the band of a 0.1 roll-off. the narrowed input
  // spectrum is 0 there at high SNR, and no gradient would remove a seed that passes that noise.
  // Only the xx words feed the bins, which give the yy set the same seed and the other two the
  // bias. The whole vector is kept as the reset image of W.
  localparam integer SEED_BAND = 9 * NFFT / 32;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_WORDS*WST_W-1:0] ea_coef_seed;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar tap;
  generate
    for (tap = 0; tap < 4 * NFFT; tap = tap + 1) begin : g_seed
      localparam integer SET = tap / NFFT;
      localparam integer BIN = tap % NFFT;
      localparam integer SIGNED_BIN = (BIN < NFFT / 2) ? BIN : BIN - NFFT;
      localparam real ANGLE = PI * SIGNED_BIN / NFFT;
      localparam integer SEED_RE = $rtoi($floor($cos(ANGLE) * (2.0 ** WM_FRAC) + 0.5));
      localparam integer SEED_IM = $rtoi($floor(-$sin(ANGLE) * (2.0 ** WM_FRAC) + 0.5));
      localparam [WST_W-1:0] WORD_RE = {SEED_RE[WM_W-1:0], {SEED_SHIFT{1'b0}}};
      localparam [WST_W-1:0] WORD_IM = {SEED_IM[WM_W-1:0], {SEED_SHIFT{1'b0}}};

      if ((SET == 0 || SET == 3) && SIGNED_BIN <= SEED_BAND && SIGNED_BIN >= -SEED_BAND) begin : g_direct
        assign ea_coef_seed[2*WST_W*tap+:2*WST_W] = {WORD_IM + BIAS, WORD_RE + BIAS};
      end else begin : g_zero
        assign ea_coef_seed[2*WST_W*tap+:2*WST_W] = {BIAS, BIAS};
      end
    end
  endgenerate

  // step shifts, taken from the register fields once
  reg [F_EQ_SHIFT_W-1:0] ea_coef_shift_mu;
  reg [F_EQ_SHIFT_W-1:0] ea_coef_shift_nu;
  reg ea_coef_rate_on;
  reg [HOLD_W-1:0] ea_coef_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_coef_shift_mu <= {F_EQ_SHIFT_W{1'b1}};
      ea_coef_shift_nu <= {F_EQ_SHIFT_W{1'b1}};
      ea_coef_rate_on  <= 1'b0;
    end else begin
      ea_coef_shift_mu <= (cfg_mu > ALIGN) ? cfg_mu - ALIGN : {F_EQ_SHIFT_W{1'b0}};
      ea_coef_shift_nu <= (cfg_nu > ALIGN) ? cfg_nu - ALIGN : {F_EQ_SHIFT_W{1'b0}};
      ea_coef_rate_on  <= (cfg_nu != 0);
    end
  end

  // seeding, generation and the hold while old gradients drain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation   <= {GEN_W{1'b0}};
      ea_coef_hold <= {HOLD_W{1'b0}};
    end else if (seed || reseed) begin
      generation   <= generation + 1'b1;
      ea_coef_hold <= SEED_HOLD[HOLD_W-1:0];
    end else if (ea_coef_hold != 0) begin
      ea_coef_hold <= ea_coef_hold - 1'b1;
    end
  end

  wire ea_coef_update = in_valid & ~freeze & (ea_coef_hold == 0);

  // a constraint difference is dropped when a seed has made its pass stale
  wire ea_coef_apply = apply_valid & ~freeze & ~seed & (ea_coef_hold == 0) &
      (apply_generation == generation);

  // one module per bin, with the four sets of W and V of that bin
  wire [WST_W-1:0] ea_coef_w[0:NUM_WORDS-1];
  wire [VST_W-1:0] ea_coef_v[0:NUM_WORDS-1];
  wire [NFFT-1:0] ea_coef_bin_sat;

  genvar bin;
  genvar word;
  generate
    for (bin = 0; bin < NFFT; bin = bin + 1) begin : g_bin
      wire [8*GRAD_W-1:0] bin_grad;
      wire [ 8*WST_W-1:0] bin_w;
      wire [ 8*VST_W-1:0] bin_v;

      for (word = 0; word < 8; word = word + 1) begin : g_word
        localparam integer INDEX = (word / 2) * SET_WORDS + 2 * bin + word % 2;

        assign bin_grad[GRAD_W*word+:GRAD_W] = grad[GRAD_W*INDEX+:GRAD_W];
        assign ea_coef_w[INDEX] = bin_w[WST_W*word+:WST_W];
        assign ea_coef_v[INDEX] = bin_v[VST_W*word+:VST_W];
      end

      kb_ea_coef_bin #(
          .GRAD_W(GRAD_W)
      ) u_bin (
          .clk(clk),
          .rst_n(rst_n),
          .shift_mu(ea_coef_shift_mu),
          .shift_nu(ea_coef_shift_nu),
          .rate_on(ea_coef_rate_on),
          .update(ea_coef_update),
          .apply(ea_coef_apply),
          .apply_set(apply_set),
          .apply_shift(apply_shift),
          .seed(seed),
          .reseed(reseed),
          .seed_re(ea_coef_seed[WST_W*(2*bin)+:WST_W]),
          .seed_im(ea_coef_seed[WST_W*(2*bin+1)+:WST_W]),
          .grad(bin_grad),
          .apply_data(apply_data[2*CW*bin+:2*CW]),
          .w(bin_w),
          .v(bin_v),
          .sat(ea_coef_bin_sat[bin])
      );
    end
  endgenerate

  // one set for the constraint pass
  generate
    for (word = 0; word < SET_WORDS; word = word + 1) begin : g_read
      wire [4*CW-1:0] w_sets = {
        ea_coef_w[3*SET_WORDS+word][WST_W-1-:CW],
        ea_coef_w[2*SET_WORDS+word][WST_W-1-:CW],
        ea_coef_w[SET_WORDS+word][WST_W-1-:CW],
        ea_coef_w[word][WST_W-1-:CW]
      };
      wire [4*VST_W-1:0] v_sets = {
        ea_coef_v[3*SET_WORDS+word],
        ea_coef_v[2*SET_WORDS+word],
        ea_coef_v[SET_WORDS+word],
        ea_coef_v[word]
      };
      wire [CW-1:0] w_word = w_sets[CW*read_set[1:0]+:CW];
      wire [VST_W-1:0] v_word = v_sets[VST_W*read_set[1:0]+:VST_W];

      assign read_data[CW*word+:CW] = read_set[2] ? vwindow(v_word) : w_word;
    end
  endgenerate

  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_tap
      assign taps[WM_W*word+:WM_W] = ea_coef_w[word][WST_W-1-:WM_W];
    end
  endgenerate

  assign sat = |ea_coef_bin_sat;

endmodule
