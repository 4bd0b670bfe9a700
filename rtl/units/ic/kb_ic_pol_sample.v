module kb_ic_pol_sample #(
    parameter integer DC_W = 14,
    parameter integer GAIN_W = 18,
    parameter integer AGC_W = 16,
    parameter integer AGC_SHIFT = 8,
    parameter integer GS_W = 18,
    parameter integer OUT_W = 12,
    parameter integer I_SHIFT = 3,
    parameter integer Q_SHIFT = 18
) (
    input  wire                      clk,
    input  wire        [   DC_W-1:0] in_i,
    input  wire        [   DC_W-1:0] in_q,
    input  wire signed [   GAIN_W:0] gain,
    input  wire signed [   GS_W-1:0] gq,
    input  wire signed [   GS_W-1:0] k,
    output reg         [  OUT_W-1:0] out_i,
    output reg         [  OUT_W-1:0] out_q,
    output reg         [2*OUT_W-1:0] sq_ii,
    output reg         [2*OUT_W-1:0] sq_qq,
    output reg         [2*OUT_W-1:0] sq_iq,
    output reg                       agc_sat,
    output reg                       out_sat
);

  localparam integer AGC_PROD_W = DC_W + GAIN_W + 1;
  localparam integer GS_PROD_W = AGC_W + GS_W;
  localparam integer SQ_W = 2 * OUT_W;
  localparam signed [AGC_PROD_W-1:0] AGC_HALF = {{(AGC_PROD_W - 1) {1'b0}}, 1'b1} <<< (AGC_SHIFT - 1);
  localparam signed [GS_PROD_W:0] OUT_HALF = {{GS_PROD_W{1'b0}}, 1'b1} <<< (Q_SHIFT - 1);

  // agc gain, with the rounding half added in the multiplier
  wire signed [DC_W-1:0] pol_in_i = in_i;
  wire signed [DC_W-1:0] pol_in_q = in_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AGC_PROD_W-1:0] pol_prod_i = pol_in_i * gain + AGC_HALF;
  wire signed [AGC_PROD_W-1:0] pol_prod_q = pol_in_q * gain + AGC_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AGC_W-1:0] pol_agc_i;
  wire [AGC_W-1:0] pol_agc_q;
  wire pol_agc_sat_i;
  wire pol_agc_sat_q;

  kb_round_sat #(
      .IN_W (AGC_PROD_W - AGC_SHIFT),
      .OUT_W(AGC_W),
      .SHIFT(0)
  ) u_agc_i (
      .din (pol_prod_i[AGC_PROD_W-1:AGC_SHIFT]),
      .dout(pol_agc_i),
      .sat (pol_agc_sat_i)
  );

  kb_round_sat #(
      .IN_W (AGC_PROD_W - AGC_SHIFT),
      .OUT_W(AGC_W),
      .SHIFT(0)
  ) u_agc_q (
      .din (pol_prod_q[AGC_PROD_W-1:AGC_SHIFT]),
      .dout(pol_agc_q),
      .sat (pol_agc_sat_q)
  );

  reg [AGC_W-1:0] pol_s1_i;
  reg [AGC_W-1:0] pol_s1_q;

  always @(posedge clk) begin
    pol_s1_i <= pol_agc_i;
    pol_s1_q <= pol_agc_q;
    agc_sat  <= pol_agc_sat_i | pol_agc_sat_q;
  end

  // gram-schmidt products
  wire signed [AGC_W-1:0] pol_a_i = pol_s1_i;
  wire signed [AGC_W-1:0] pol_a_q = pol_s1_q;
  reg [AGC_W-1:0] pol_s2_i;
  reg signed [GS_PROD_W-1:0] pol_s2_gq;
  reg signed [GS_PROD_W-1:0] pol_s2_k;

  always @(posedge clk) begin
    pol_s2_i  <= pol_a_i;
    pol_s2_gq <= pol_a_q * gq;
    pol_s2_k  <= pol_a_i * k;
  end

  // outputs at the sample fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [GS_PROD_W:0] pol_q_sum = pol_s2_gq - pol_s2_k + OUT_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] pol_out_i;
  wire [OUT_W-1:0] pol_out_q;
  wire pol_out_sat_i;
  wire pol_out_sat_q;

  kb_round_sat #(
      .IN_W (AGC_W),
      .OUT_W(OUT_W),
      .SHIFT(I_SHIFT)
  ) u_out_i (
      .din (pol_s2_i),
      .dout(pol_out_i),
      .sat (pol_out_sat_i)
  );

  kb_round_sat #(
      .IN_W (GS_PROD_W + 1 - Q_SHIFT),
      .OUT_W(OUT_W),
      .SHIFT(0)
  ) u_out_q (
      .din (pol_q_sum[GS_PROD_W:Q_SHIFT]),
      .dout(pol_out_q),
      .sat (pol_out_sat_q)
  );

  always @(posedge clk) begin
    out_i   <= pol_out_i;
    out_q   <= pol_out_q;
    out_sat <= pol_out_sat_i | pol_out_sat_q;
  end

  // power and correlation terms
  wire signed [OUT_W-1:0] pol_o_i = out_i;
  wire signed [OUT_W-1:0] pol_o_q = out_q;
  wire signed [ SQ_W-1:0] pol_sq_ii = pol_o_i * pol_o_i;
  wire signed [ SQ_W-1:0] pol_sq_qq = pol_o_q * pol_o_q;
  wire signed [ SQ_W-1:0] pol_sq_iq = pol_o_i * pol_o_q;

  always @(posedge clk) begin
    sq_ii <= pol_sq_ii;
    sq_qq <= pol_sq_qq;
    sq_iq <= pol_sq_iq;
  end

endmodule
