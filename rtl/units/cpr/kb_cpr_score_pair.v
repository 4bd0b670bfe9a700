module kb_cpr_score_pair #(
    parameter integer BPS_C_W = 9,
    parameter integer ROT_W   = 10,
    parameter integer SCORE_W = 11
) (
    input wire clk,
    input wire advance,
    input wire [ROT_W-1:0] a,
    input wire [ROT_W-1:0] b,
    input wire [BPS_C_W-1:0] c,
    input wire [BPS_C_W-1:0] s,
    input wire qpsk_levels,
    input wire qam16_levels,
    output wire [SCORE_W-1:0] score_lower,
    output wire [SCORE_W-1:0] score_upper
);

  localparam integer PROD_W = ROT_W + BPS_C_W;
  localparam integer SUM_W = PROD_W + 1;

  // products shared by the slots below and above the axis
  wire signed [ROT_W-1:0] pair_a = a;
  wire signed [ROT_W-1:0] pair_b = b;
  wire signed [BPS_C_W-1:0] pair_c = c;
  wire signed [BPS_C_W-1:0] pair_s = s;
  wire [PROD_W-1:0] pair_ac = pair_a * pair_c;
  wire [PROD_W-1:0] pair_bs = pair_b * pair_s;
  wire [PROD_W-1:0] pair_bc = pair_b * pair_c;
  wire [PROD_W-1:0] pair_as = pair_a * pair_s;

  reg [PROD_W-1:0] score_s2_ac;
  reg [PROD_W-1:0] score_s2_bs;
  reg [PROD_W-1:0] score_s2_bc;
  reg [PROD_W-1:0] score_s2_as;

  always @(posedge clk) begin
    if (advance) begin
      score_s2_ac <= pair_ac;
      score_s2_bs <= pair_bs;
      score_s2_bc <= pair_bc;
      score_s2_as <= pair_as;
    end
  end

  // rotation by minus the angle below the axis, by plus the angle above it
  wire [SUM_W-1:0] ac = {score_s2_ac[PROD_W-1], score_s2_ac};
  wire [SUM_W-1:0] bs = {score_s2_bs[PROD_W-1], score_s2_bs};
  wire [SUM_W-1:0] bc = {score_s2_bc[PROD_W-1], score_s2_bc};
  wire [SUM_W-1:0] as = {score_s2_as[PROD_W-1], score_s2_as};

  kb_cpr_score_cell #(
      .BPS_C_W(BPS_C_W),
      .ROT_W  (ROT_W),
      .SCORE_W(SCORE_W)
  ) u_lower (
      .clk(clk),
      .advance(advance),
      .cand_re(ac - bs),
      .cand_im(bc + as),
      .qpsk_levels(qpsk_levels),
      .qam16_levels(qam16_levels),
      .score(score_lower)
  );

  kb_cpr_score_cell #(
      .BPS_C_W(BPS_C_W),
      .ROT_W  (ROT_W),
      .SCORE_W(SCORE_W)
  ) u_upper (
      .clk(clk),
      .advance(advance),
      .cand_re(ac + bs),
      .cand_im(bc - as),
      .qpsk_levels(qpsk_levels),
      .qam16_levels(qam16_levels),
      .score(score_upper)
  );

endmodule
