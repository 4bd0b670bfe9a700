module kb_cpr_score_cell #(
    parameter integer BPS_C_W = 9,
    parameter integer ROT_W   = 10,
    parameter integer SCORE_W = 11
) (
    input wire clk,
    input wire advance,
    input wire [ROT_W+BPS_C_W:0] cand_re,
    input wire [ROT_W+BPS_C_W:0] cand_im,
    input wire qpsk_levels,
    input wire qam16_levels,
    output wire [SCORE_W-1:0] score
);

  localparam integer SUM_W = ROT_W + BPS_C_W + 1;
  localparam integer BPS_C_FRAC = BPS_C_W - 2;
  localparam integer DIST_W = 5;
  localparam integer MAG_W = ROT_W;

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

  /* verilator lint_off UNUSEDSIGNAL */
  function signed [ROT_W-1:0] round_cand;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] sum;
    begin
      sum = value + (1 << (BPS_C_FRAC - 1));
      round_cand = sum[BPS_C_FRAC+ROT_W-1:BPS_C_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [ROT_W-1:0] score_s3_re;
  reg [ROT_W-1:0] score_s3_im;
  reg [DIST_W-1:0] score_s4_dre;
  reg [DIST_W-1:0] score_s4_dim;
  reg [SCORE_W-1:0] score_s5;

  wire [DIST_W-1:0] score_dre;
  wire [DIST_W-1:0] score_dim;
  wire [2*DIST_W-1:0] score_sq_re;
  wire [2*DIST_W-1:0] score_sq_im;

  // distance to the nearest level, clipped
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire [ ROT_W-1:0] value;
      wire [ MAG_W-1:0] mag;
      wire [ MAG_W-1:0] level;
      wire [ MAG_W-1:0] gap;
      wire [DIST_W-1:0] clipped;

      if (part == 0) begin : g_re
        assign value = score_s3_re;
        assign score_dre = clipped;
      end else begin : g_im
        assign value = score_s3_im;
        assign score_dim = clipped;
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
  endgenerate

  // squared distance
  assign score_sq_re = score_s4_dre * score_s4_dre;
  assign score_sq_im = score_s4_dim * score_s4_dim;

  always @(posedge clk) begin
    if (advance) begin
      score_s3_re  <= round_cand(cand_re);
      score_s3_im  <= round_cand(cand_im);
      score_s4_dre <= score_dre;
      score_s4_dim <= score_dim;
      score_s5     <= {1'b0, score_sq_re} + {1'b0, score_sq_im};
    end
  end

  assign score = score_s5;

endmodule
