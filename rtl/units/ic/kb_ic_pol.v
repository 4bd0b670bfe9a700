module kb_ic_pol #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer DC_W = 14,
    parameter integer OUT_W = 12
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              run,
    input  wire                              in_valid,
    input  wire [   DC_W*2*SYMS_PER_CLK-1:0] in_i,
    input  wire [   DC_W*2*SYMS_PER_CLK-1:0] in_q,
    input  wire [                       3:0] agc_shift,
    input  wire [                       3:0] gs_shift,
    output wire [2*OUT_W*2*SYMS_PER_CLK-1:0] out_data,
    output reg                               sat,
    output wire                              ready
);

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer IN_FRAC = 4;
  localparam integer GAIN_W = 18;
  localparam integer GAIN_FRAC = 16;
  localparam integer GAIN_EXT = 12;
  localparam integer GAIN_ACC_W = GAIN_W + GAIN_EXT;
  localparam integer AGC_W = 16;
  localparam integer AGC_FRAC = 12;
  localparam integer GS_W = 18;
  localparam integer GS_ACC_W = GS_W + GAIN_EXT;
  localparam integer GS_FRAC = 15;
  localparam integer SQ_W = 2 * SAMP_W;
  localparam integer SUM_W = SQ_W + 8;
  localparam integer ERR_W = 22;
  localparam integer POW_FRAC = 2 * SAMP_FRAC;
  localparam integer LEVELS = (SPC >= 256) ? 4 : (SPC >= 64) ? 3 : (SPC >= 16) ? 2 : 1;
  localparam integer AGC_SHIFT = IN_FRAC + GAIN_FRAC - AGC_FRAC;
  localparam integer OUT_SHIFT = AGC_FRAC + GS_FRAC - SAMP_FRAC;

  localparam [GAIN_W-1:0] GAIN_RST = 18'd2048;
  localparam [GAIN_W-1:0] GAIN_MIN = 18'd16;
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam signed [GS_W-1:0] GQ_RST = 18'sd32768;
  localparam signed [GS_W-1:0] GQ_MIN = 18'sd8192;
  localparam signed [GS_W-1:0] GQ_MAX = 18'sd131071;
  localparam signed [GS_W-1:0] K_MAX = 18'sd32768;
  localparam signed [GS_W-1:0] K_MIN = -18'sd32768;
  localparam signed [SUM_W:0] POW_TARGET = {
    {(SUM_W - POW_FRAC - LOG2_S - 1) {1'b0}}, 1'b1, {(POW_FRAC + LOG2_S + 1) {1'b0}}
  };
  localparam signed [SUM_W:0] ERR_MAX = {{(SUM_W - ERR_W + 2) {1'b0}}, {(ERR_W - 1) {1'b1}}};
  localparam signed [SUM_W:0] ERR_MIN = {{(SUM_W - ERR_W + 2) {1'b1}}, {(ERR_W - 1) {1'b0}}};

  reg [GAIN_ACC_W-1:0] pol_gain_acc;
  wire [GAIN_W-1:0] pol_gain = pol_gain_acc[GAIN_ACC_W-1:GAIN_EXT];
  reg signed [GS_ACC_W-1:0] pol_gq_acc;
  reg signed [GS_ACC_W-1:0] pol_k_acc;
  wire signed [GS_W-1:0] pol_gq = pol_gq_acc[GS_ACC_W-1:GAIN_EXT];
  wire signed [GS_W-1:0] pol_k = pol_k_acc[GS_ACC_W-1:GAIN_EXT];

  wire signed [GAIN_W:0] pol_gain_signed = {1'b0, pol_gain};
  wire [SPC-1:0] pol_s1_sat;
  wire [SPC-1:0] pol_s3_sat;
  wire [SQ_W*SPC-1:0] pol_s4_ii;
  wire [SQ_W*SPC-1:0] pol_s4_qq;
  wire [SQ_W*SPC-1:0] pol_s4_iq;

  // agc, gram-schmidt and power terms per sample
  genvar sample;
  generate
    for (sample = 0; sample < SPC; sample = sample + 1) begin : g_sample
      kb_ic_pol_sample #(
          .DC_W(DC_W),
          .GAIN_W(GAIN_W),
          .AGC_W(AGC_W),
          .AGC_SHIFT(AGC_SHIFT),
          .GS_W(GS_W),
          .OUT_W(SAMP_W),
          .I_SHIFT(AGC_FRAC - SAMP_FRAC),
          .Q_SHIFT(OUT_SHIFT)
      ) u_sample (
          .clk(clk),
          .in_i(in_i[sample*DC_W+:DC_W]),
          .in_q(in_q[sample*DC_W+:DC_W]),
          .gain(pol_gain_signed),
          .gq(pol_gq),
          .k(pol_k),
          .out_i(out_data[2*SAMP_W*sample+:SAMP_W]),
          .out_q(out_data[2*SAMP_W*sample+SAMP_W+:SAMP_W]),
          .sq_ii(pol_s4_ii[sample*SQ_W+:SQ_W]),
          .sq_qq(pol_s4_qq[sample*SQ_W+:SQ_W]),
          .sq_iq(pol_s4_iq[sample*SQ_W+:SQ_W]),
          .agc_sat(pol_s1_sat[sample]),
          .out_sat(pol_s3_sat[sample])
      );
    end
  endgenerate

  always @(posedge clk) begin
    sat <= (|pol_s1_sat) | (|pol_s3_sat);
  end

  // block sums
  wire signed [SUM_W-1:0] pol_sum_ii;
  wire signed [SUM_W-1:0] pol_sum_qq;
  wire signed [SUM_W-1:0] pol_sum_iq;

  kb_ic_sum #(
      .COUNT(SPC),
      .IN_W (SQ_W),
      .OUT_W(SUM_W)
  ) u_sum_ii (
      .clk (clk),
      .din (pol_s4_ii),
      .dout(pol_sum_ii)
  );

  kb_ic_sum #(
      .COUNT(SPC),
      .IN_W (SQ_W),
      .OUT_W(SUM_W)
  ) u_sum_qq (
      .clk (clk),
      .din (pol_s4_qq),
      .dout(pol_sum_qq)
  );

  kb_ic_sum #(
      .COUNT(SPC),
      .IN_W (SQ_W),
      .OUT_W(SUM_W)
  ) u_sum_iq (
      .clk (clk),
      .din (pol_s4_iq),
      .dout(pol_sum_iq)
  );

  // valid of the sums, then of the means and of the products
  localparam integer VALID_D = LEVELS + 6;
  // the three loop states keep GAIN_EXT bits below their multiplier words, so
  // a step far below one LSB still counts and the floor of the shift adds no drift
  localparam integer GAIN_SHAMT = POW_FRAC + 1 - GAIN_EXT;
  localparam integer GQ_SHAMT = POW_FRAC - GAIN_EXT;
  localparam integer K_SHAMT = 2;
  localparam integer K_STEP_W = ERR_W + GAIN_EXT;
  reg [VALID_D-1:0] pol_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_valid <= {VALID_D{1'b0}};
    end else begin
      pol_valid <= {pol_valid[VALID_D-2:0], in_valid & run};
    end
  end

  wire pol_prod_valid = pol_valid[LEVELS+5];

  // means relative to the target, in 2^-18 of unit power
  wire signed [SUM_W:0] pol_err_pow = POW_TARGET - pol_sum_ii - pol_sum_qq;
  wire signed [SUM_W:0] pol_err_bal = pol_sum_ii - pol_sum_qq;
  wire signed [SUM_W:0] pol_err_cor = {pol_sum_iq[SUM_W-1], pol_sum_iq};
  wire signed [SUM_W:0] pol_mean_pow = pol_err_pow >>> (LOG2_S + 1);
  wire signed [SUM_W:0] pol_mean_bal = pol_err_bal >>> (LOG2_S + 1);
  wire signed [SUM_W:0] pol_mean_cor = pol_err_cor >>> (LOG2_S + 1);

  reg signed [ERR_W-1:0] pol_u1_pow;
  reg signed [ERR_W-1:0] pol_u1_bal;
  reg signed [ERR_W-1:0] pol_u1_cor;

  always @(posedge clk) begin
    pol_u1_pow <= (pol_mean_pow > ERR_MAX) ? ERR_MAX[ERR_W-1:0] : (pol_mean_pow < ERR_MIN) ? ERR_MIN[ERR_W-1:0] : pol_mean_pow[ERR_W-1:0];
    pol_u1_bal <= (pol_mean_bal > ERR_MAX) ? ERR_MAX[ERR_W-1:0] : (pol_mean_bal < ERR_MIN) ? ERR_MIN[ERR_W-1:0] : pol_mean_bal[ERR_W-1:0];
    pol_u1_cor <= (pol_mean_cor > ERR_MAX) ? ERR_MAX[ERR_W-1:0] : (pol_mean_cor < ERR_MIN) ? ERR_MIN[ERR_W-1:0] : pol_mean_cor[ERR_W-1:0];
  end

  // relative steps scaled by the present gains
  localparam integer UPD_W = GAIN_W + 1 + ERR_W;
  reg signed [UPD_W-1:0] pol_u2_gain;
  reg signed [UPD_W-1:0] pol_u2_gq;
  reg signed [ERR_W-1:0] pol_u2_cor;

  always @(posedge clk) begin
    pol_u2_gain <= pol_gain_signed * pol_u1_pow;
    pol_u2_gq   <= pol_gq * pol_u1_bal;
    pol_u2_cor  <= pol_u1_cor;
  end

  // acquisition gear
  // The first GEAR_WORDS agc updates after a start use shift 4, then shift 6,
  // because the dispersion trials that follow compare tones that go with the square of the
  // output power. A programmed shift below the gear's is kept.
  localparam integer GEAR_WORDS = 256;
  localparam integer GEAR_FAST_WORDS = 192;
  localparam integer GEAR_W = 8;
  localparam integer GEAR_LAST = GEAR_WORDS - 1;
  localparam integer GEAR_FAST_LAST = GEAR_FAST_WORDS - 1;
  localparam [3:0] GEAR_FAST_SHIFT = F_IC_SHIFT_MIN[3:0];
  localparam [3:0] GEAR_SLOW_SHIFT = F_IC_SHIFT_MIN[3:0] + 4'd2;
  reg [GEAR_W-1:0] pol_gear_count;
  reg pol_gear;
  reg pol_gear_fast;
  reg pol_started;

  // The first word after a start carries a deskew history that is not specified, and the gear
  // would magnify its power error, so that word makes no agc update.
  wire pol_agc_valid = pol_prod_valid && pol_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_started <= 1'b0;
    end else if (!run) begin
      pol_started <= 1'b0;
    end else if (pol_prod_valid) begin
      pol_started <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_gear_count <= {GEAR_W{1'b0}};
      pol_gear <= 1'b1;
      pol_gear_fast <= 1'b1;
    end else if (!run) begin
      pol_gear_count <= {GEAR_W{1'b0}};
      pol_gear <= 1'b1;
      pol_gear_fast <= 1'b1;
    end else if (pol_agc_valid && pol_gear) begin
      pol_gear_count <= pol_gear_count + 1'b1;
      pol_gear <= (pol_gear_count != GEAR_LAST[GEAR_W-1:0]);
      pol_gear_fast <= pol_gear_fast && (pol_gear_count != GEAR_FAST_LAST[GEAR_W-1:0]);
    end
  end

  assign ready = !pol_gear;

  wire [3:0] pol_gear_shift = pol_gear_fast ? GEAR_FAST_SHIFT : GEAR_SLOW_SHIFT;
  wire [3:0] pol_agc_shift = (pol_gear && (pol_gear_shift < agc_shift)) ? pol_gear_shift : agc_shift;
  wire [31:0] pol_gain_shamt = GAIN_SHAMT + {28'd0, pol_agc_shift};
  wire [31:0] pol_gq_shamt = GQ_SHAMT + {28'd0, gs_shift};
  wire [31:0] pol_k_shamt = K_SHAMT + {28'd0, gs_shift};
  wire signed [UPD_W-1:0] pol_step_gain = pol_u2_gain >>> pol_gain_shamt;
  wire signed [UPD_W-1:0] pol_step_gq = pol_u2_gq >>> pol_gq_shamt;
  wire signed [K_STEP_W-1:0] pol_step_k = $signed({pol_u2_cor, {GAIN_EXT{1'b0}}}) >>> pol_k_shamt;
  wire signed [UPD_W:0] pol_next_gain = {{(UPD_W + 1 - GAIN_ACC_W) {1'b0}}, pol_gain_acc} +
      {pol_step_gain[UPD_W-1], pol_step_gain};
  wire signed [UPD_W:0] pol_next_gq = {{(UPD_W + 1 - GS_ACC_W) {pol_gq_acc[GS_ACC_W-1]}}, pol_gq_acc} +
      {pol_step_gq[UPD_W-1], pol_step_gq};
  wire signed [K_STEP_W:0] pol_next_k = {{(K_STEP_W + 1 - GS_ACC_W) {pol_k_acc[GS_ACC_W-1]}}, pol_k_acc} +
      {pol_step_k[K_STEP_W-1], pol_step_k};
  localparam [GAIN_ACC_W-1:0] GAIN_ACC_RST = {GAIN_RST, {GAIN_EXT{1'b0}}};
  localparam [GAIN_ACC_W-1:0] GAIN_ACC_MIN = {GAIN_MIN, {GAIN_EXT{1'b0}}};
  localparam [GAIN_ACC_W-1:0] GAIN_ACC_MAX = {GAIN_MAX, {GAIN_EXT{1'b1}}};
  localparam signed [UPD_W:0] GAIN_MAX_W = {{(UPD_W + 1 - GAIN_ACC_W) {1'b0}}, GAIN_ACC_MAX};
  localparam signed [UPD_W:0] GAIN_MIN_W = {{(UPD_W + 1 - GAIN_ACC_W) {1'b0}}, GAIN_ACC_MIN};
  localparam signed [GS_ACC_W-1:0] GQ_ACC_RST = {GQ_RST, {GAIN_EXT{1'b0}}};
  localparam signed [GS_ACC_W-1:0] GQ_ACC_MIN = {GQ_MIN, {GAIN_EXT{1'b0}}};
  localparam signed [GS_ACC_W-1:0] GQ_ACC_MAX = {GQ_MAX, {GAIN_EXT{1'b1}}};
  localparam signed [GS_ACC_W-1:0] K_ACC_MIN = {K_MIN, {GAIN_EXT{1'b0}}};
  localparam signed [GS_ACC_W-1:0] K_ACC_MAX = {K_MAX, {GAIN_EXT{1'b0}}};
  localparam signed [UPD_W:0] GQ_MAX_W = {{(UPD_W + 1 - GS_ACC_W) {1'b0}}, GQ_ACC_MAX};
  localparam signed [UPD_W:0] GQ_MIN_W = {{(UPD_W + 1 - GS_ACC_W) {1'b0}}, GQ_ACC_MIN};
  localparam signed [K_STEP_W:0] K_MAX_W = {{(K_STEP_W + 1 - GS_ACC_W) {1'b0}}, K_ACC_MAX};
  localparam signed [K_STEP_W:0] K_MIN_W = {{(K_STEP_W + 1 - GS_ACC_W) {1'b1}}, K_ACC_MIN};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_gain_acc <= GAIN_ACC_RST;
      pol_gq_acc <= GQ_ACC_RST;
      pol_k_acc <= {GS_ACC_W{1'b0}};
    end else if (!run) begin
      pol_gain_acc <= GAIN_ACC_RST;
      pol_gq_acc <= GQ_ACC_RST;
      pol_k_acc <= {GS_ACC_W{1'b0}};
    end else if (pol_prod_valid) begin
      if (!pol_started) begin
        pol_gain_acc <= pol_gain_acc;
      end else if (pol_next_gain > GAIN_MAX_W) begin
        pol_gain_acc <= GAIN_ACC_MAX;
      end else if (pol_next_gain < GAIN_MIN_W) begin
        pol_gain_acc <= GAIN_ACC_MIN;
      end else begin
        pol_gain_acc <= pol_next_gain[GAIN_ACC_W-1:0];
      end
      if (pol_next_gq > GQ_MAX_W) begin
        pol_gq_acc <= GQ_ACC_MAX;
      end else if (pol_next_gq < GQ_MIN_W) begin
        pol_gq_acc <= GQ_ACC_MIN;
      end else begin
        pol_gq_acc <= pol_next_gq[GS_ACC_W-1:0];
      end
      if (pol_next_k > K_MAX_W) begin
        pol_k_acc <= K_ACC_MAX;
      end else if (pol_next_k < K_MIN_W) begin
        pol_k_acc <= K_ACC_MIN;
      end else begin
        pol_k_acc <= pol_next_k[GS_ACC_W-1:0];
      end
    end
  end

endmodule
