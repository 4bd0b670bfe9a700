module kb_cpr_score_lane #(
    parameter integer SYM_W   = 12,
    parameter integer BPS_C_W = 9,
    parameter integer ROT_W   = 10,
    parameter integer SCORE_W = 11
) (
    input wire clk,
    input wire advance,
    input wire [2*SYM_W-1:0] sym,
    input wire known,
    input wire [1:0] format,
    input wire [15*BPS_C_W-1:0] bps_cos,
    input wire [15*BPS_C_W-1:0] bps_sin,
    output wire [32*SCORE_W-1:0] score
);

  `include "kb_enums.vh"

  localparam integer PROD_W = ROT_W + BPS_C_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer BPS_C_FRAC = BPS_C_W - 2;
  localparam integer IN_SHIFT = SYM_W - ROT_W + 1;

  // cos(pi/4) in the same scaling as the table
  localparam signed [BPS_C_W-1:0] COS_EIGHTH = 91;

  // the search works at 2^-6 with one spare integer bit, so that no rounding
  // step here can overflow and none needs to saturate
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [ROT_W-1:0] round_in;
    input signed [SYM_W-1:0] value;
    reg signed [SYM_W:0] sum;
    begin
      sum = {value[SYM_W-1], value} + (1 << (IN_SHIFT - 1));
      round_in = sum[SYM_W:IN_SHIFT];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // diagonal and axis slots
  wire signed [ROT_W-1:0] score_a = round_in(sym[0+:SYM_W]);
  wire signed [ROT_W-1:0] score_b = round_in(sym[SYM_W+:SYM_W]);
  wire signed [ROT_W:0] score_diff = {score_a[ROT_W-1], score_a} - {score_b[ROT_W-1], score_b};
  wire signed [ROT_W:0] score_total = {score_a[ROT_W-1], score_a} + {score_b[ROT_W-1], score_b};
  wire [SUM_W-1:0] score_diag_re = score_diff * COS_EIGHTH;
  wire [SUM_W-1:0] score_diag_im = score_total * COS_EIGHTH;

  reg [SUM_W-1:0] score_s2_diag_re;
  reg [SUM_W-1:0] score_s2_diag_im;
  reg [ROT_W-1:0] score_s2_a;
  reg [ROT_W-1:0] score_s2_b;
  reg score_s2_known;
  reg [1:0] score_s2_format;
  reg score_s3_known;
  reg [1:0] score_s3_format;

  always @(posedge clk) begin
    if (advance) begin
      score_s2_diag_re <= score_diag_re;
      score_s2_diag_im <= score_diag_im;
      score_s2_a <= score_a;
      score_s2_b <= score_b;
      score_s2_known <= known;
      score_s2_format <= format;
      score_s3_known <= score_s2_known;
      score_s3_format <= score_s2_format;
    end
  end

  wire qpsk_levels = score_s3_known | (score_s3_format == FMT_QPSK);
  wire qam16_levels = score_s3_format == FMT_QAM16;

  wire [SUM_W-1:0] score_axis_re = {{(SUM_W - ROT_W) {score_s2_a[ROT_W-1]}}, score_s2_a} <<< BPS_C_FRAC;
  wire [SUM_W-1:0] score_axis_im = {{(SUM_W - ROT_W) {score_s2_b[ROT_W-1]}}, score_s2_b} <<< BPS_C_FRAC;

  // slots from -pi/4 upwards, slot 0 on the diagonal and slot 16 on the axis
  kb_cpr_score_cell #(
      .BPS_C_W(BPS_C_W),
      .ROT_W  (ROT_W),
      .SCORE_W(SCORE_W)
  ) u_diagonal (
      .clk(clk),
      .advance(advance),
      .cand_re(score_s2_diag_re),
      .cand_im(score_s2_diag_im),
      .qpsk_levels(qpsk_levels),
      .qam16_levels(qam16_levels),
      .score(score[0+:SCORE_W])
  );

  kb_cpr_score_cell #(
      .BPS_C_W(BPS_C_W),
      .ROT_W  (ROT_W),
      .SCORE_W(SCORE_W)
  ) u_axis (
      .clk(clk),
      .advance(advance),
      .cand_re(score_axis_re),
      .cand_im(score_axis_im),
      .qpsk_levels(qpsk_levels),
      .qam16_levels(qam16_levels),
      .score(score[16*SCORE_W+:SCORE_W])
  );

  // angle p + 1 of the table serves slots 15 - p and 17 + p
  genvar angle;
  generate
    for (angle = 0; angle < 15; angle = angle + 1) begin : g_angle
      kb_cpr_score_pair #(
          .BPS_C_W(BPS_C_W),
          .ROT_W  (ROT_W),
          .SCORE_W(SCORE_W)
      ) u_pair (
          .clk(clk),
          .advance(advance),
          .a(score_a),
          .b(score_b),
          .c(bps_cos[angle*BPS_C_W+:BPS_C_W]),
          .s(bps_sin[angle*BPS_C_W+:BPS_C_W]),
          .qpsk_levels(qpsk_levels),
          .qam16_levels(qam16_levels),
          .score_lower(score[(15-angle)*SCORE_W+:SCORE_W]),
          .score_upper(score[(17+angle)*SCORE_W+:SCORE_W])
      );
    end
  endgenerate

endmodule
