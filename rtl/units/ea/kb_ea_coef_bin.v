module kb_ea_coef_bin (
    clk,
    rst_n,
    shift_mu,
    shift_nu,
    rate_on,
    update,
    apply,
    apply_set,
    apply_shift,
    seed,
    reseed,
    seed_re,
    seed_im,
    grad,
    apply_data,
    w,
    v,
    sat
);

  parameter integer GRAD_W = 24;

  `include "kb_widths.vh"
  `include "kb_regs.vh"

  // words of one bin, set by set, real part first
  localparam integer WORDS = 8;
  localparam integer SUM_W = WST_W + 3;
  localparam integer VST_W = WST_W + V_FRAC;
  localparam integer VSUM_W = VST_W + 3;
  localparam integer CW = FFT_W;
  localparam integer SHIFT_W = 5;
  localparam integer DIFF_W = CW + 24;

  localparam [WST_W-1:0] BIAS = {{(WST_W - 1) {1'b0}}, 1'b1} << (WST_W - WM_W - 1);
  localparam [WST_W-1:0] WST_MAX = {1'b0, {(WST_W - 1) {1'b1}}};
  localparam [WST_W-1:0] WST_MIN = {1'b1, {(WST_W - 1) {1'b0}}};
  localparam [VST_W-1:0] VST_MAX = {1'b0, {(VST_W - 1) {1'b1}}};
  localparam [VST_W-1:0] VST_MIN = {1'b1, {(VST_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [F_EQ_SHIFT_W-1:0] shift_mu;
  input wire [F_EQ_SHIFT_W-1:0] shift_nu;
  input wire rate_on;
  input wire update;
  input wire apply;
  input wire [2:0] apply_set;
  input wire [SHIFT_W-1:0] apply_shift;
  input wire seed;
  input wire reseed;
  input wire [WST_W-1:0] seed_re;
  input wire [WST_W-1:0] seed_im;
  input wire [WORDS*GRAD_W-1:0] grad;
  input wire [2*CW-1:0] apply_data;
  output wire [WORDS*WST_W-1:0] w;
  output wire [WORDS*VST_W-1:0] v;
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

  function [VST_W-1:0] clip_v_word;
    input [VSUM_W-1:0] value;
    begin
      if (!value[VSUM_W-1] && (|value[VSUM_W-2:VST_W-1])) begin
        clip_v_word = VST_MAX;
      end else if (value[VSUM_W-1] && !(&value[VSUM_W-2:VST_W-1])) begin
        clip_v_word = VST_MIN;
      end else begin
        clip_v_word = value[VST_W-1:0];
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

  // W is stored as the xor of its value and its seed, so that every word resets to zero and the
  // seed of the bin can come in on a port. Only the xx and yy sets have a seed besides the bias.
  reg [WST_W-1:0] ea_coef_w_seed_xor[0:WORDS-1];
  reg [VST_W-1:0] ea_coef_v[0:WORDS-1];
  wire [WST_W-1:0] ea_coef_seed[0:WORDS-1];
  wire [WST_W-1:0] ea_coef_w[0:WORDS-1];
  wire [WST_W-1:0] ea_coef_w_next[0:WORDS-1];
  wire [VST_W-1:0] ea_coef_v_next[0:WORDS-1];
  wire [WST_W-1:0] ea_coef_mirror[0:WORDS-1];
  wire [WORDS-1:0] ea_coef_clip_w;
  wire [WORDS-1:0] ea_coef_clip_v;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_seed
      localparam integer SET = word / 2;

      if (SET == 0 || SET == 3) begin : g_direct
        assign ea_coef_seed[word] = word[0] ? seed_im : seed_re;
      end else begin : g_zero
        assign ea_coef_seed[word] = BIAS;
      end

      assign ea_coef_w[word] = ea_coef_w_seed_xor[word] ^ ea_coef_seed[word];
      assign w[WST_W*word+:WST_W] = ea_coef_w[word];
      assign v[VST_W*word+:VST_W] = ea_coef_v[word];
    end
  endgenerate

  // W += mu*G + V and V += nu*G, rounded half up, V with V_FRAC more fraction bits
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_update
      localparam integer SET = word / 2;
      localparam integer PART = word % 2;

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
      assign w_diff = (apply && apply_set == {1'b0, SET[1:0]}) ? clamped : {SUM_W{1'b0}};
      assign v_diff = (apply && apply_set == {1'b1, SET[1:0]}) ? clamped_v : {VSUM_W{1'b0}};

      // one extra bit below the shifted gradient gives the rounding carry
      assign g_mu = $signed({grad[GRAD_W*word+:GRAD_W], 1'b0}) >>> shift_mu;
      assign g_nu = $signed({grad[GRAD_W*word+:GRAD_W], {V_FRAC{1'b0}}, 1'b0}) >>> shift_nu;
      assign mu_grad = {{(SUM_W - GRAD_W) {g_mu[GRAD_W]}}, g_mu[GRAD_W:1]};
      assign nu_grad = {{(VSUM_W - GRAD_W - V_FRAC) {g_nu[GRAD_W+V_FRAC]}}, g_nu[GRAD_W+V_FRAC:1]};
      assign w_wide = {{3{ea_coef_w[word][WST_W-1]}}, ea_coef_w[word]};
      // V still holds its last value on the clock the rate term turns off
      assign v_wide = rate_on ? {{3{ea_coef_v[word][VST_W-1]}}, ea_coef_v[word]} : {VSUM_W{1'b0}};

      // W takes V rounded to its own lsb, the rounding bit folded into the carries
      assign v_whole = v_wide[VSUM_W-1:V_FRAC];
      assign carries = {1'b0, g_mu[0]} + {1'b0, v_wide[V_FRAC-1]};
      assign mu_step = mu_grad + v_whole + {{(SUM_W - 2) {1'b0}}, carries};
      assign nu_step = nu_grad + {{(VSUM_W - 1) {1'b0}}, g_nu[0]};
      assign w_step = update ? mu_step : {SUM_W{1'b0}};
      assign v_step = update ? nu_step : {VSUM_W{1'b0}};

      assign w_sum = w_wide + w_step + w_diff;
      assign v_sum = v_wide + v_step + v_diff;
      assign ea_coef_w_next[word] = clip(w_sum);
      assign ea_coef_v_next[word] = clip_v_word(v_sum);
      assign ea_coef_clip_w[word] = (ea_coef_w_next[word] != w_sum[WST_W-1:0]);
      assign ea_coef_clip_v[word] = (ea_coef_v_next[word] != v_sum[VST_W-1:0]);
    end
  endgenerate

  // Y row from the X row, Wyx = -conj(Wxy) and Wyy = conj(Wxx), keeping the half-LSB offset
  generate
    for (word = 0; word < 2; word = word + 1) begin : g_mirror
      wire [WST_W-1:0] negated_xy;
      wire [WST_W-1:0] negated_xx;

      assign negated_xy = narrow({BIAS, 1'b0} - {ea_coef_w[2+word][WST_W-1], ea_coef_w[2+word]});
      assign negated_xx = narrow({BIAS, 1'b0} - {ea_coef_w[word][WST_W-1], ea_coef_w[word]});
      assign ea_coef_mirror[word] = ea_coef_w[word];
      assign ea_coef_mirror[2+word] = ea_coef_w[2+word];
      assign ea_coef_mirror[4+word] = word[0] ? ea_coef_w[2+word] : negated_xy;
      assign ea_coef_mirror[6+word] = word[0] ? negated_xx : ea_coef_w[word];
    end
  endgenerate

  // store
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_store
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ea_coef_w_seed_xor[word] <= {WST_W{1'b0}};
          ea_coef_v[word] <= {VST_W{1'b0}};
        end else begin
          if (seed) begin
            ea_coef_w_seed_xor[word] <= {WST_W{1'b0}};
          end else if (reseed && word >= 4) begin
            ea_coef_w_seed_xor[word] <= ea_coef_mirror[word] ^ ea_coef_seed[word];
          end else if (update || apply) begin
            ea_coef_w_seed_xor[word] <= ea_coef_w_next[word] ^ ea_coef_seed[word];
          end

          if (seed || !rate_on || (reseed && word >= 4)) begin
            ea_coef_v[word] <= {VST_W{1'b0}};
          end else if (update || apply) begin
            ea_coef_v[word] <= ea_coef_v_next[word];
          end
        end
      end
    end
  endgenerate

  // The clip flag is registered per bin, so the update path ends inside the bin. kb_ea_coef ors
  // the flags of every bin, which gives the same flag on the same clock as one register after the or.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else begin
      sat <= (update | apply) & ((|ea_coef_clip_w) | (rate_on & (|ea_coef_clip_v)));
    end
  end

endmodule
