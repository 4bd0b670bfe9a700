module kb_ea_coef (
    clk,
    rst_n,
    cfg_mu,
    cfg_nu,
    freeze,
    seed,
    in_valid,
    grad,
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
  localparam integer SEED_SHIFT = WST_W - WM_W;
  localparam real PI = 3.141592653589793;
  localparam integer SUM_W = WST_W + 2;
  localparam integer HOLD_W = 6;
  localparam [F_EQ_SHIFT_W-1:0] ALIGN = GRAD_ALIGN[F_EQ_SHIFT_W-1:0];

  // W is kept half an output LSB high, so its top WM_W bits are already rounded
  localparam [WST_W-1:0] BIAS = {{(WST_W - 1) {1'b0}}, 1'b1} << (WST_W - WM_W - 1);
  localparam [WST_W-1:0] WST_MAX = {1'b0, {(WST_W - 1) {1'b1}}};
  localparam [WST_W-1:0] WST_MIN = {1'b1, {(WST_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [F_EQ_SHIFT_W-1:0] cfg_mu;
  input wire [F_EQ_SHIFT_W-1:0] cfg_nu;
  input wire freeze;
  input wire seed;
  input wire in_valid;
  input wire [GRAD_BUS_W-1:0] grad;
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

  // the xx and yy sets start as a half-sample delay. the timing loop can settle with the symbol
  // centres on either sample phase, and a centre-tap identity on the wrong phase is a saddle of the
  // cma cost that the loop does not leave at the reset step size.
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

      if (SET == 0 || SET == 3) begin : g_direct
        assign ea_coef_seed[2*WST_W*tap+:2*WST_W] = {WORD_IM + BIAS, WORD_RE + BIAS};
      end else begin : g_cross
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
    end else if (seed) begin
      generation   <= generation + 1'b1;
      ea_coef_hold <= SEED_HOLD[HOLD_W-1:0];
    end else if (ea_coef_hold != 0) begin
      ea_coef_hold <= ea_coef_hold - 1'b1;
    end
  end

  wire ea_coef_update = in_valid & ~freeze & (ea_coef_hold == 0);

  // register files, one word per real or imaginary part in the order of the taps bus
  reg [WST_W-1:0] ea_coef_w[0:NUM_WORDS-1];
  reg [WST_W-1:0] ea_coef_v[0:NUM_WORDS-1];
  reg [WST_W-1:0] ea_coef_w_next[0:NUM_WORDS-1];
  reg [WST_W-1:0] ea_coef_v_next[0:NUM_WORDS-1];
  reg [NUM_WORDS-1:0] ea_coef_clip_w;
  reg [NUM_WORDS-1:0] ea_coef_clip_v;

  // W += mu*G + V and V += nu*G, rounded half up
  integer i;
  reg signed [GRAD_W:0] g_mu;
  reg signed [GRAD_W:0] g_nu;
  reg signed [SUM_W-1:0] w_sum;
  reg signed [SUM_W-1:0] v_sum;

  always @(*) begin
    for (i = 0; i < NUM_WORDS; i = i + 1) begin
      // one extra bit below the shifted gradient gives the rounding carry
      g_mu = $signed({grad[GRAD_W*i+:GRAD_W], 1'b0}) >>> ea_coef_shift_mu;
      g_nu = $signed({grad[GRAD_W*i+:GRAD_W], 1'b0}) >>> ea_coef_shift_nu;
      w_sum = $signed({{2{ea_coef_w[i][WST_W-1]}}, ea_coef_w[i]}) +
          $signed({{(SUM_W - GRAD_W) {g_mu[GRAD_W]}}, g_mu[GRAD_W:1]}) + $signed(
          {{2{ea_coef_v[i][WST_W-1]}}, ea_coef_v[i]}) + $signed({{(SUM_W - 1) {1'b0}}, g_mu[0]});
      v_sum = $signed({{2{ea_coef_v[i][WST_W-1]}}, ea_coef_v[i]}) +
          $signed({{(SUM_W - GRAD_W) {g_nu[GRAD_W]}}, g_nu[GRAD_W:1]}) +
          $signed({{(SUM_W - 1) {1'b0}}, g_nu[0]});
      ea_coef_w_next[i] = clip(w_sum);
      ea_coef_v_next[i] = clip(v_sum);
      ea_coef_clip_w[i] = (ea_coef_w_next[i] != w_sum[WST_W-1:0]);
      ea_coef_clip_v[i] = (ea_coef_v_next[i] != v_sum[WST_W-1:0]);
    end
  end

  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NUM_WORDS; r = r + 1) begin
        ea_coef_w[r] <= ea_coef_seed[WST_W*r+:WST_W];
        ea_coef_v[r] <= {WST_W{1'b0}};
      end
    end else begin
      for (r = 0; r < NUM_WORDS; r = r + 1) begin
        if (seed) begin
          ea_coef_w[r] <= ea_coef_seed[WST_W*r+:WST_W];
        end else if (ea_coef_update) begin
          ea_coef_w[r] <= ea_coef_w_next[r];
        end

        if (seed || !ea_coef_rate_on) begin
          ea_coef_v[r] <= {WST_W{1'b0}};
        end else if (ea_coef_update) begin
          ea_coef_v[r] <= ea_coef_v_next[r];
        end
      end
    end
  end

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
      sat <= ea_coef_update & ((|ea_coef_clip_w) | (ea_coef_rate_on & (|ea_coef_clip_v)));
    end
  end

endmodule
