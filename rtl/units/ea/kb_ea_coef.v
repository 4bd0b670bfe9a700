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
  localparam integer SUM_W = WST_W + 3;
  localparam integer VST_W = WST_W + V_FRAC;
  localparam integer VSUM_W = VST_W + 3;
  localparam integer CW = FFT_W;
  localparam integer SET_WORDS = NFFT * 2;
  localparam integer VEC_W = SET_WORDS * CW;
  localparam integer SHIFT_W = 5;
  localparam integer DIFF_W = CW + 24;
  localparam integer SEED_SHIFT = WST_W - WM_W;
  localparam real PI = 3.141592653589793;
  localparam integer HOLD_W = 6;
  localparam [F_EQ_SHIFT_W-1:0] ALIGN = GRAD_ALIGN[F_EQ_SHIFT_W-1:0];

  // W is kept half an output LSB high, so its top WM_W bits are already rounded
  localparam [WST_W-1:0] BIAS = {{(WST_W - 1) {1'b0}}, 1'b1} << (WST_W - WM_W - 1);
  localparam [WST_W-1:0] WST_MAX = {1'b0, {(WST_W - 1) {1'b1}}};
  localparam [WST_W-1:0] WST_MIN = {1'b1, {(WST_W - 1) {1'b0}}};
  localparam [VST_W-1:0] VST_MAX = {1'b0, {(VST_W - 1) {1'b1}}};
  localparam [VST_W-1:0] VST_MIN = {1'b1, {(VST_W - 1) {1'b0}}};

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
  output reg sat;

  function [WST_W-1:0] clip;
    input [SUM_W-1:0] value;
    begin
      if (!value[SUM_W-1] && (|value[SUM_W-2:WST_W-1])) begin
        clip = WST_MAX;
      end else if (value[SUM_W-1] && !(&value[SUM_W-2:WST_W-1])) begin
        clip = WST_MIN;
      end else begin
        clip = value[WST_W-1:0];
      end
    end
  endfunction

  function [VST_W-1:0] clip_v;
    input [VSUM_W-1:0] value;
    begin
      if (!value[VSUM_W-1] && (|value[VSUM_W-2:VST_W-1])) begin
        clip_v = VST_MAX;
      end else if (value[VSUM_W-1] && !(&value[VSUM_W-2:VST_W-1])) begin
        clip_v = VST_MIN;
      end else begin
        clip_v = value[VST_W-1:0];
      end
    end
  endfunction

  // a difference beyond the store range only needs to saturate the sum
  function [SUM_W-1:0] clamp;
    input [DIFF_W-1:0] value;
    begin
      if (!value[DIFF_W-1] && (|value[DIFF_W-2:SUM_W-2])) begin
        clamp = {2'b00, {(SUM_W - 2) {1'b1}}};
      end else if (value[DIFF_W-1] && !(&value[DIFF_W-2:SUM_W-2])) begin
        clamp = {2'b11, {(SUM_W - 2) {1'b0}}};
      end else begin
        clamp = value[SUM_W-1:0];
      end
    end
  endfunction

  function [VSUM_W-1:0] clamp_v;
    input [DIFF_W-1:0] value;
    begin
      if (!value[DIFF_W-1] && (|value[DIFF_W-2:VSUM_W-2])) begin
        clamp_v = {2'b00, {(VSUM_W - 2) {1'b1}}};
      end else if (value[DIFF_W-1] && !(&value[DIFF_W-2:VSUM_W-2])) begin
        clamp_v = {2'b11, {(VSUM_W - 2) {1'b0}}};
      end else begin
        clamp_v = value[VSUM_W-1:0];
      end
    end
  endfunction

  function [WST_W-1:0] narrow;
    input [WST_W:0] value;
    begin
      if (value[WST_W] != value[WST_W-1]) begin
        narrow = value[WST_W] ? WST_MIN : WST_MAX;
      end else begin
        narrow = value[WST_W-1:0];
      end
    end
  endfunction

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
  localparam integer SEED_BAND = 9 * NFFT / 32;
  wire [NUM_WORDS*WST_W-1:0] ea_coef_seed;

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

  // register files, one word per real or imaginary part in the order of the taps bus
  reg [WST_W-1:0] ea_coef_w[0:NUM_WORDS-1];
  reg [VST_W-1:0] ea_coef_v[0:NUM_WORDS-1];
  wire [WST_W-1:0] ea_coef_w_next[0:NUM_WORDS-1];
  wire [VST_W-1:0] ea_coef_v_next[0:NUM_WORDS-1];
  wire [NUM_WORDS-1:0] ea_coef_clip_w;
  wire [NUM_WORDS-1:0] ea_coef_clip_v;

  // W += mu*G + V and V += nu*G, rounded half up, V with V_FRAC more fraction bits
  genvar word;

  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_update
      localparam integer SET = word / SET_WORDS;
      localparam integer PART = word % SET_WORDS;

      wire signed [     DIFF_W-1:0] diff;
      wire signed [      SUM_W-1:0] clamped;
      wire signed [     VSUM_W-1:0] clamped_v;
      wire signed [      SUM_W-1:0] w_diff;
      wire signed [     VSUM_W-1:0] v_diff;
      wire signed [       GRAD_W:0] g_mu;
      wire signed [GRAD_W+V_FRAC:0] g_nu;
      wire signed [      SUM_W-1:0] w_wide;
      wire signed [     VSUM_W-1:0] v_wide;
      wire signed [      SUM_W-1:0] v_whole;
      wire        [            1:0] carries;
      wire signed [      SUM_W-1:0] mu_grad;
      wire signed [     VSUM_W-1:0] nu_grad;
      wire signed [      SUM_W-1:0] mu_step;
      wire signed [     VSUM_W-1:0] nu_step;
      wire signed [      SUM_W-1:0] w_step;
      wire signed [     VSUM_W-1:0] v_step;
      wire signed [      SUM_W-1:0] w_sum;
      wire signed [     VSUM_W-1:0] v_sum;

      assign diff = $signed(
          {{(DIFF_W - CW) {apply_data[CW*PART+CW-1]}}, apply_data[CW*PART+:CW]}
      ) <<< apply_shift;
      assign clamped = clamp(diff);
      assign clamped_v = clamp_v(diff);
      assign w_diff = (ea_coef_apply && apply_set == {1'b0, SET[1:0]}) ? clamped : {SUM_W{1'b0}};
      assign v_diff = (ea_coef_apply && apply_set == {1'b1, SET[1:0]}) ? clamped_v : {VSUM_W{1'b0}};

      // one extra bit below the shifted gradient gives the rounding carry
      assign g_mu = $signed({grad[GRAD_W*word+:GRAD_W], 1'b0}) >>> ea_coef_shift_mu;
      assign g_nu = $signed({grad[GRAD_W*word+:GRAD_W], {V_FRAC{1'b0}}, 1'b0}) >>> ea_coef_shift_nu;
      assign mu_grad = {{(SUM_W - GRAD_W) {g_mu[GRAD_W]}}, g_mu[GRAD_W:1]};
      assign nu_grad = {{(VSUM_W - GRAD_W - V_FRAC) {g_nu[GRAD_W+V_FRAC]}}, g_nu[GRAD_W+V_FRAC:1]};
      assign w_wide = {{3{ea_coef_w[word][WST_W-1]}}, ea_coef_w[word]};
      // V still holds its last value on the clock the rate term turns off
      assign v_wide = ea_coef_rate_on ? {{3{ea_coef_v[word][VST_W-1]}}, ea_coef_v[word]} : {VSUM_W{1'b0}};

      // W takes V rounded to its own lsb, the rounding bit folded into the carries
      assign v_whole = v_wide[VSUM_W-1:V_FRAC];
      assign carries = {1'b0, g_mu[0]} + {1'b0, v_wide[V_FRAC-1]};
      assign mu_step = mu_grad + v_whole + {{(SUM_W - 2) {1'b0}}, carries};
      assign nu_step = nu_grad + {{(VSUM_W - 1) {1'b0}}, g_nu[0]};
      assign w_step = ea_coef_update ? mu_step : {SUM_W{1'b0}};
      assign v_step = ea_coef_update ? nu_step : {VSUM_W{1'b0}};

      assign w_sum = w_wide + w_step + w_diff;
      assign v_sum = v_wide + v_step + v_diff;
      assign ea_coef_w_next[word] = clip(w_sum);
      assign ea_coef_v_next[word] = clip_v(v_sum);
      assign ea_coef_clip_w[word] = (ea_coef_w_next[word] != w_sum[WST_W-1:0]);
      assign ea_coef_clip_v[word] = (ea_coef_v_next[word] != v_sum[VST_W-1:0]);
    end
  endgenerate

  // Y row from the X row, Wyx = -conj(Wxy) and Wyy = conj(Wxx), keeping the half-LSB offset
  wire [WST_W-1:0] ea_coef_mirror[0:NUM_WORDS-1];

  generate
    for (word = 0; word < SET_WORDS; word = word + 1) begin : g_mirror
      wire [WST_W-1:0] negated_xy;
      wire [WST_W-1:0] negated_xx;

      assign negated_xy = narrow(
          {BIAS, 1'b0} - {ea_coef_w[SET_WORDS+word][WST_W-1], ea_coef_w[SET_WORDS+word]}
      );
      assign negated_xx = narrow({BIAS, 1'b0} - {ea_coef_w[word][WST_W-1], ea_coef_w[word]});
      assign ea_coef_mirror[word] = ea_coef_w[word];
      assign ea_coef_mirror[SET_WORDS+word] = ea_coef_w[SET_WORDS+word];
      assign ea_coef_mirror[2*SET_WORDS+word] = word[0] ? ea_coef_w[SET_WORDS+word] : negated_xy;
      assign ea_coef_mirror[3*SET_WORDS+word] = word[0] ? negated_xx : ea_coef_w[word];
    end
  endgenerate

  // a process per word, because one loop over the 4,096 words of the large build stalls the
  // process passes of yosys
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_store
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ea_coef_w[word] <= ea_coef_seed[WST_W*word+:WST_W];
          ea_coef_v[word] <= {VST_W{1'b0}};
        end else begin
          if (seed) begin
            ea_coef_w[word] <= ea_coef_seed[WST_W*word+:WST_W];
          end else if (reseed && word >= 2 * SET_WORDS) begin
            ea_coef_w[word] <= ea_coef_mirror[word];
          end else if (ea_coef_update || ea_coef_apply) begin
            ea_coef_w[word] <= ea_coef_w_next[word];
          end

          if (seed || !ea_coef_rate_on || (reseed && word >= 2 * SET_WORDS)) begin
            ea_coef_v[word] <= {VST_W{1'b0}};
          end else if (ea_coef_update || ea_coef_apply) begin
            ea_coef_v[word] <= ea_coef_v_next[word];
          end
        end
      end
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

  genvar k;
  generate
    for (k = 0; k < NUM_WORDS; k = k + 1) begin : g_tap
      assign taps[WM_W*k+:WM_W] = ea_coef_w[k][WST_W-1-:WM_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else begin
      sat <= (ea_coef_update | ea_coef_apply) &
          ((|ea_coef_clip_w) | (ea_coef_rate_on & (|ea_coef_clip_v)));
    end
  end

endmodule
