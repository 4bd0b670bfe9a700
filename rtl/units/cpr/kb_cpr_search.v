module kb_cpr_search #(
    parameter integer LANES = 32,
    parameter integer LOG2_LANES = 5,
    parameter integer SYM_W = 12,
    parameter integer BPS_C_W = 9,
    parameter integer ROT_W = 10,
    parameter integer SCORE_W = 11,
    parameter integer SUM_W = 16,
    parameter integer WIN_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire advance,
    input wire [LANES*2*SYM_W-1:0] sym,
    input wire [LANES-1:0] known,
    input wire [1:0] format,
    input wire [15*BPS_C_W-1:0] bps_cos,
    input wire [15*BPS_C_W-1:0] bps_sin,
    input wire [WIN_W-1:0] win,
    input wire [31:0] active,
    output wire [LANES*5-1:0] slot
);

  wire [LANES*32*SCORE_W-1:0] search_score;
  wire [  LANES*32*SUM_W-1:0] search_window;

  kb_cpr_score #(
      .LANES  (LANES),
      .SYM_W  (SYM_W),
      .BPS_C_W(BPS_C_W),
      .ROT_W  (ROT_W),
      .SCORE_W(SCORE_W)
  ) u_score (
      .clk(clk),
      .advance(advance),
      .sym(sym),
      .known(known),
      .format(format),
      .bps_cos(bps_cos),
      .bps_sin(bps_sin),
      .score(search_score)
  );

  kb_cpr_window #(
      .LANES(LANES),
      .LOG2_LANES(LOG2_LANES),
      .SCORE_W(SCORE_W),
      .SUM_W(SUM_W),
      .WIN_W(WIN_W)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .score(search_score),
      .win(win),
      .window(search_window)
  );

  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_winner
      kb_cpr_winner #(
          .SUM_W(SUM_W)
      ) u_winner (
          .clk(clk),
          .advance(advance),
          .window(search_window[i*32*SUM_W+:32*SUM_W]),
          .active(active),
          .slot(slot[i*5+:5])
      );
    end
  endgenerate

endmodule
