module kb_cpr_score #(
    parameter integer LANES   = 32,
    parameter integer SYM_W   = 12,
    parameter integer BPS_C_W = 9,
    parameter integer ROT_W   = 10,
    parameter integer SCORE_W = 11
) (
    input wire clk,
    input wire advance,
    input wire [LANES*2*SYM_W-1:0] sym,
    input wire [LANES-1:0] known,
    input wire [1:0] format,
    input wire [15*BPS_C_W-1:0] bps_cos,
    input wire [15*BPS_C_W-1:0] bps_sin,
    output wire [LANES*32*SCORE_W-1:0] score
);

  `include "kb_enums.vh"

  localparam integer PROD_W = ROT_W + BPS_C_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer BPS_C_FRAC = BPS_C_W - 2;
  localparam integer IN_SHIFT = SYM_W - ROT_W + 1;
  localparam integer DIST_W = 5;
  localparam integer MAG_W = ROT_W;
  localparam integer PAIRS = LANES * 15;
  localparam integer CELLS = LANES * 32;

  // cos(pi/4) in the same scaling as the table
  localparam signed [BPS_C_W-1:0] COS_EIGHTH = 91;

  // slicer levels and thresholds in units of 2^-6
  localparam [MAG_W-1:0] LEVEL_QPSK = 45;
  localparam [MAG_W-1:0] LEVEL_16_IN = 20;
  localparam [MAG_W-1:0] LEVEL_16_OUT = 61;
  localparam [MAG_W-1:0] EDGE_16 = 40;
  localparam [MAG_W-1:0] LEVEL_64_1 = 10;
  localparam [MAG_W-1:0] LEVEL_64_3 = 30;
  localparam [MAG_W-1:0] LEVEL_64_5 = 49;
  localparam [MAG_W-1:0] LEVEL_64_7 = 69;
  localparam [MAG_W-1:0] EDGE_64_2 = 20;
  localparam [MAG_W-1:0] EDGE_64_4 = 39;
  localparam [MAG_W-1:0] EDGE_64_6 = 59;
  localparam [MAG_W-1:0] DIST_MAX = 31;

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

  function signed [ROT_W-1:0] round_cand;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] sum;
    begin
      sum = value + (1 << (BPS_C_FRAC - 1));
      round_cand = sum[BPS_C_FRAC+ROT_W-1:BPS_C_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // products shared by each pair of angles
  reg [PAIRS*PROD_W-1:0] score_s2_ac;
  reg [PAIRS*PROD_W-1:0] score_s2_bs;
  reg [PAIRS*PROD_W-1:0] score_s2_bc;
  reg [PAIRS*PROD_W-1:0] score_s2_as;
  reg [LANES*SUM_W-1:0] score_s2_diag_re;
  reg [LANES*SUM_W-1:0] score_s2_diag_im;
  reg [LANES*ROT_W-1:0] score_s2_a;
  reg [LANES*ROT_W-1:0] score_s2_b;
  reg [LANES-1:0] score_s2_known;
  reg [1:0] score_s2_format;

  wire [PAIRS*PROD_W-1:0] score_ac;
  wire [PAIRS*PROD_W-1:0] score_bs;
  wire [PAIRS*PROD_W-1:0] score_bc;
  wire [PAIRS*PROD_W-1:0] score_as;
  wire [LANES*SUM_W-1:0] score_diag_re;
  wire [LANES*SUM_W-1:0] score_diag_im;
  wire [LANES*ROT_W-1:0] score_a;
  wire [LANES*ROT_W-1:0] score_b;

  genvar lane;
  genvar angle;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_product
      wire signed [ROT_W-1:0] a = round_in(sym[lane*2*SYM_W+:SYM_W]);
      wire signed [ROT_W-1:0] b = round_in(sym[lane*2*SYM_W+SYM_W+:SYM_W]);
      wire signed [  ROT_W:0] diff = {a[ROT_W-1], a} - {b[ROT_W-1], b};
      wire signed [  ROT_W:0] total = {a[ROT_W-1], a} + {b[ROT_W-1], b};

      assign score_diag_re[lane*SUM_W+:SUM_W] = diff * COS_EIGHTH;
      assign score_diag_im[lane*SUM_W+:SUM_W] = total * COS_EIGHTH;
      assign score_a[lane*ROT_W+:ROT_W] = a;
      assign score_b[lane*ROT_W+:ROT_W] = b;

      for (angle = 0; angle < 15; angle = angle + 1) begin : g_angle
        wire signed [BPS_C_W-1:0] c = bps_cos[angle*BPS_C_W+:BPS_C_W];
        wire signed [BPS_C_W-1:0] s = bps_sin[angle*BPS_C_W+:BPS_C_W];

        assign score_ac[(lane*15+angle)*PROD_W+:PROD_W] = a * c;
        assign score_bs[(lane*15+angle)*PROD_W+:PROD_W] = b * s;
        assign score_bc[(lane*15+angle)*PROD_W+:PROD_W] = b * c;
        assign score_as[(lane*15+angle)*PROD_W+:PROD_W] = a * s;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      score_s2_ac <= score_ac;
      score_s2_bs <= score_bs;
      score_s2_bc <= score_bc;
      score_s2_as <= score_as;
      score_s2_diag_re <= score_diag_re;
      score_s2_diag_im <= score_diag_im;
      score_s2_a <= score_a;
      score_s2_b <= score_b;
      score_s2_known <= known;
      score_s2_format <= format;
    end
  end

  // candidates, slot h of lane l at cell 32*l+h, slots from -pi/4 upwards
  reg [CELLS*ROT_W-1:0] score_s3_re;
  reg [CELLS*ROT_W-1:0] score_s3_im;
  reg [LANES-1:0] score_s3_known;
  reg [1:0] score_s3_format;
  reg [CELLS*DIST_W-1:0] score_s4_dre;
  reg [CELLS*DIST_W-1:0] score_s4_dim;
  reg [CELLS*SCORE_W-1:0] score_s5;

  wire [CELLS*ROT_W-1:0] score_cand_re;
  wire [CELLS*ROT_W-1:0] score_cand_im;
  wire [CELLS*DIST_W-1:0] score_dre;
  wire [CELLS*DIST_W-1:0] score_dim;
  wire [CELLS*SCORE_W-1:0] score_square;

  genvar h;
  genvar part;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire qpsk_levels = score_s3_known[lane] | (score_s3_format == FMT_QPSK);
      wire qam16_levels = score_s3_format == FMT_QAM16;

      for (h = 0; h < 32; h = h + 1) begin : g_slot
        localparam integer CELL = lane * 32 + h;

        wire signed [SUM_W-1:0] cand_re;
        wire signed [SUM_W-1:0] cand_im;
        wire [2*DIST_W-1:0] sq_re;
        wire [2*DIST_W-1:0] sq_im;

        if (h == 0) begin : g_diagonal
          assign cand_re = score_s2_diag_re[lane*SUM_W+:SUM_W];
          assign cand_im = score_s2_diag_im[lane*SUM_W+:SUM_W];
        end else if (h == 16) begin : g_axis
          assign cand_re = {{(SUM_W - ROT_W) {score_s2_a[lane*ROT_W+ROT_W-1]}}, score_s2_a[lane*ROT_W+:ROT_W]} <<<
              BPS_C_FRAC;
          assign cand_im = {{(SUM_W - ROT_W) {score_s2_b[lane*ROT_W+ROT_W-1]}}, score_s2_b[lane*ROT_W+:ROT_W]} <<<
              BPS_C_FRAC;
        end else begin : g_rotated
          // slot h uses angle |h - 16| of the table, which holds angles 1 to 15 at 0 to 14
          localparam integer PAIR = lane * 15 + ((h < 16) ? 15 - h : h - 17);

          wire signed [PROD_W-1:0] ac;
          wire signed [PROD_W-1:0] bs;
          wire signed [PROD_W-1:0] bc;
          wire signed [PROD_W-1:0] as;

          assign ac = score_s2_ac[PAIR*PROD_W+:PROD_W];
          assign bs = score_s2_bs[PAIR*PROD_W+:PROD_W];
          assign bc = score_s2_bc[PAIR*PROD_W+:PROD_W];
          assign as = score_s2_as[PAIR*PROD_W+:PROD_W];

          if (h > 16) begin : g_upper
            assign cand_re = {ac[PROD_W-1], ac} + {bs[PROD_W-1], bs};
            assign cand_im = {bc[PROD_W-1], bc} - {as[PROD_W-1], as};
          end else begin : g_lower
            assign cand_re = {ac[PROD_W-1], ac} - {bs[PROD_W-1], bs};
            assign cand_im = {bc[PROD_W-1], bc} + {as[PROD_W-1], as};
          end
        end

        assign score_cand_re[CELL*ROT_W+:ROT_W] = round_cand(cand_re);
        assign score_cand_im[CELL*ROT_W+:ROT_W] = round_cand(cand_im);

        // distance to the nearest level, clipped
        for (part = 0; part < 2; part = part + 1) begin : g_part
          wire [ ROT_W-1:0] value;
          wire [ MAG_W-1:0] mag;
          wire [ MAG_W-1:0] level;
          wire [ MAG_W-1:0] gap;
          wire [DIST_W-1:0] clipped;

          if (part == 0) begin : g_re
            assign value = score_s3_re[CELL*ROT_W+:ROT_W];
            assign score_dre[CELL*DIST_W+:DIST_W] = clipped;
          end else begin : g_im
            assign value = score_s3_im[CELL*ROT_W+:ROT_W];
            assign score_dim[CELL*DIST_W+:DIST_W] = clipped;
          end

          assign mag = value[ROT_W-1] ? (~value + 1'b1) : value;
          assign level = qpsk_levels ? LEVEL_QPSK :
              qam16_levels ? ((mag <= EDGE_16) ? LEVEL_16_IN : LEVEL_16_OUT) :
              (mag <= EDGE_64_2) ? LEVEL_64_1 :
              (mag <= EDGE_64_4) ? LEVEL_64_3 :
              (mag <= EDGE_64_6) ? LEVEL_64_5 : LEVEL_64_7;
          assign gap = (mag >= level) ? (mag - level) : (level - mag);
          assign clipped = (gap > DIST_MAX) ? DIST_MAX[DIST_W-1:0] : gap[DIST_W-1:0];
        end

        // squared distance
        assign sq_re = score_s4_dre[CELL*DIST_W+:DIST_W] * score_s4_dre[CELL*DIST_W+:DIST_W];
        assign sq_im = score_s4_dim[CELL*DIST_W+:DIST_W] * score_s4_dim[CELL*DIST_W+:DIST_W];
        assign score_square[CELL*SCORE_W+:SCORE_W] = {1'b0, sq_re} + {1'b0, sq_im};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      score_s3_re <= score_cand_re;
      score_s3_im <= score_cand_im;
      score_s3_known <= score_s2_known;
      score_s3_format <= score_s2_format;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      score_s4_dre <= score_dre;
      score_s4_dim <= score_dim;
      score_s5 <= score_square;
    end
  end

  assign score = score_s5;

endmodule
