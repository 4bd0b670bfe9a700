module kb_ic_lagrange #(
    parameter integer MU_W = 8
) (
    input  wire                  clk,
    input  wire       [MU_W-1:0] mu,
    output reg signed [    15:0] coef_0,
    output reg signed [    15:0] coef_1,
    output reg signed [    15:0] coef_2,
    output reg signed [    15:0] coef_3
);

  localparam integer COEF_FRAC = 14;
  localparam integer WORK_W = 18;
  localparam [15:0] SIXTH = 16'd10923;
  localparam signed [WORK_W-1:0] ONE = {{(WORK_W - 1) {1'b0}}, 1'b1} << MU_W;

  // powers of mu, mu/6 and mu^3/6, all with MU_W fraction bits
  // low product bits are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MU_W-1:0] lag_s1_square_full = mu * mu;
  wire [MU_W+15:0] lag_s1_sixth_full = mu * SIXTH;
  wire [2*MU_W-1:0] lag_s2_cube_full;
  wire signed [WORK_W-1:0] lag_s3_c0;
  wire signed [WORK_W-1:0] lag_s3_c1;
  wire signed [WORK_W-1:0] lag_s3_c2;
  wire signed [WORK_W-1:0] lag_s3_c3;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [MU_W-1:0] lag_s1_mu;
  reg [MU_W-1:0] lag_s1_square;
  reg [MU_W-1:0] lag_s1_sixth;

  always @(posedge clk) begin
    lag_s1_mu <= mu;
    lag_s1_square <= lag_s1_square_full[2*MU_W-1:MU_W];
    lag_s1_sixth <= lag_s1_sixth_full[MU_W+15:16];
  end

  assign lag_s2_cube_full = lag_s1_square * lag_s1_sixth;

  reg [MU_W-1:0] lag_s2_mu;
  reg [MU_W-1:0] lag_s2_square;
  reg [MU_W-1:0] lag_s2_sixth;
  reg [MU_W-1:0] lag_s2_cube;

  always @(posedge clk) begin
    lag_s2_mu <= lag_s1_mu;
    lag_s2_square <= lag_s1_square;
    lag_s2_sixth <= lag_s1_sixth;
    lag_s2_cube <= lag_s2_cube_full[2*MU_W-1:MU_W];
  end

  // cubic lagrange weights for nodes at delays 0 to 3, evaluated at 1 + mu
  wire signed [WORK_W-1:0] lag_mu = {{(WORK_W - MU_W) {1'b0}}, lag_s2_mu};
  wire signed [WORK_W-1:0] lag_square = {{(WORK_W - MU_W) {1'b0}}, lag_s2_square};
  wire signed [WORK_W-1:0] lag_sixth = {{(WORK_W - MU_W) {1'b0}}, lag_s2_sixth};
  wire signed [WORK_W-1:0] lag_cube = {{(WORK_W - MU_W) {1'b0}}, lag_s2_cube};
  wire signed [WORK_W-1:0] lag_triple_cube = lag_cube + (lag_cube <<< 1);
  wire signed [WORK_W-1:0] lag_double_sixth = lag_sixth <<< 1;
  wire signed [WORK_W-1:0] lag_half_square = lag_square >>> 1;
  wire signed [WORK_W-1:0] lag_half_mu = lag_mu >>> 1;

  wire signed [WORK_W-1:0] lag_s3_l0 = lag_half_square - lag_cube - lag_double_sixth;
  wire signed [WORK_W-1:0] lag_s3_l1 = lag_triple_cube - lag_square - lag_half_mu + ONE;
  wire signed [WORK_W-1:0] lag_s3_l2 = lag_half_square + lag_mu - lag_triple_cube;
  wire signed [WORK_W-1:0] lag_s3_l3 = lag_cube - lag_sixth;

  assign lag_s3_c0 = lag_s3_l0 <<< (COEF_FRAC - MU_W);
  assign lag_s3_c1 = lag_s3_l1 <<< (COEF_FRAC - MU_W);
  assign lag_s3_c2 = lag_s3_l2 <<< (COEF_FRAC - MU_W);
  assign lag_s3_c3 = lag_s3_l3 <<< (COEF_FRAC - MU_W);

  always @(posedge clk) begin
    coef_0 <= lag_s3_c0[15:0];
    coef_1 <= lag_s3_c1[15:0];
    coef_2 <= lag_s3_c2[15:0];
    coef_3 <= lag_s3_c3[15:0];
  end

endmodule
