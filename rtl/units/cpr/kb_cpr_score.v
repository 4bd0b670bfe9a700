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

  // slot h of lane l at cell 32*l+h
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kb_cpr_score_lane #(
          .SYM_W  (SYM_W),
          .BPS_C_W(BPS_C_W),
          .ROT_W  (ROT_W),
          .SCORE_W(SCORE_W)
      ) u_lane (
          .clk(clk),
          .advance(advance),
          .sym(sym[lane*2*SYM_W+:2*SYM_W]),
          .known(known[lane]),
          .format(format),
          .bps_cos(bps_cos),
          .bps_sin(bps_sin),
          .score(score[lane*32*SCORE_W+:32*SCORE_W])
      );
    end
  endgenerate

endmodule
