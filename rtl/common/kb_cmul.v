module kb_cmul #(
    parameter integer A_W   = 16,
    parameter integer B_W   = 16,
    parameter integer P_W   = 16,
    parameter integer SHIFT = 15
) (
    input  wire                  clk,
    input  wire signed [A_W-1:0] a_re,
    input  wire signed [A_W-1:0] a_im,
    input  wire signed [B_W-1:0] b_re,
    input  wire signed [B_W-1:0] b_im,
    output reg         [P_W-1:0] p_re,
    output reg         [P_W-1:0] p_im,
    output reg                   sat
);

  localparam integer PROD_W = A_W + B_W;
  localparam integer SUM_W = PROD_W + 1;

  // products
  reg signed [PROD_W-1:0] cmul_s1_rr;
  reg signed [PROD_W-1:0] cmul_s1_ii;
  reg signed [PROD_W-1:0] cmul_s1_ri;
  reg signed [PROD_W-1:0] cmul_s1_ir;

  always @(posedge clk) begin
    cmul_s1_rr <= a_re * b_re;
    cmul_s1_ii <= a_im * b_im;
    cmul_s1_ri <= a_re * b_im;
    cmul_s1_ir <= a_im * b_re;
  end

  // sums, round and saturate
  wire signed [SUM_W-1:0] cmul_s2_sum_re = {cmul_s1_rr[PROD_W-1], cmul_s1_rr} - {cmul_s1_ii[PROD_W-1], cmul_s1_ii};
  wire signed [SUM_W-1:0] cmul_s2_sum_im = {cmul_s1_ri[PROD_W-1], cmul_s1_ri} + {cmul_s1_ir[PROD_W-1], cmul_s1_ir};
  wire [P_W-1:0] cmul_s2_re;
  wire [P_W-1:0] cmul_s2_im;
  wire cmul_s2_sat_re;
  wire cmul_s2_sat_im;

  kb_round_sat #(
      .IN_W (SUM_W),
      .OUT_W(P_W),
      .SHIFT(SHIFT)
  ) u_round_re (
      .din (cmul_s2_sum_re),
      .dout(cmul_s2_re),
      .sat (cmul_s2_sat_re)
  );

  kb_round_sat #(
      .IN_W (SUM_W),
      .OUT_W(P_W),
      .SHIFT(SHIFT)
  ) u_round_im (
      .din (cmul_s2_sum_im),
      .dout(cmul_s2_im),
      .sat (cmul_s2_sat_im)
  );

  always @(posedge clk) begin
    p_re <= cmul_s2_re;
    p_im <= cmul_s2_im;
    sat  <= cmul_s2_sat_re | cmul_s2_sat_im;
  end

endmodule
