module kb_cpr_window #(
    parameter integer LANES = 32,
    parameter integer LOG2_LANES = 5,
    parameter integer SCORE_W = 11,
    parameter integer SUM_W = 16,
    parameter integer WIN_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire advance,
    input wire [LANES*32*SCORE_W-1:0] score,
    input wire [WIN_W-1:0] win,
    output wire [LANES*32*SUM_W-1:0] window
);

  localparam integer SHIFT_BITS = 4;

  // window edges: right end n+R and the entry before the left end n-L-1
  wire [WIN_W-1:0] win_clamped = (win < 6'd4) ? 6'd4 : (win > 6'd32) ? 6'd32 : win;
  wire [WIN_W-1:0] win_left = {1'b0, win_clamped[WIN_W-1:1]};
  wire [WIN_W-1:0] win_right = win_clamped - win_left - 1'b1;
  wire [WIN_W-1:0] win_left_shift = 6'd16 - win_left;

  // both shifts are below 16 once the window is clamped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIN_W-1:0] win_right_full = win_right;
  wire [WIN_W-1:0] win_left_full = win_left_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_BITS-1:0] win_right_amount = win_right_full[SHIFT_BITS-1:0];
  wire [SHIFT_BITS-1:0] win_left_amount = win_left_full[SHIFT_BITS-1:0];

  // one prefix and window per slot, cell n = 32 * lane + slot
  genvar slot;
  genvar lane;
  generate
    for (slot = 0; slot < 32; slot = slot + 1) begin : g_slot
      wire [LANES*SCORE_W-1:0] slot_score;
      wire [  LANES*SUM_W-1:0] slot_window;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign slot_score[lane*SCORE_W+:SCORE_W]   = score[(lane*32+slot)*SCORE_W+:SCORE_W];
        assign window[(lane*32+slot)*SUM_W+:SUM_W] = slot_window[lane*SUM_W+:SUM_W];
      end

      kb_cpr_window_slot #(
          .LANES(LANES),
          .LOG2_LANES(LOG2_LANES),
          .SCORE_W(SCORE_W),
          .SUM_W(SUM_W),
          .SHIFT_BITS(SHIFT_BITS)
      ) u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .advance(advance),
          .score(slot_score),
          .right_amount(win_right_amount),
          .left_amount(win_left_amount),
          .window(slot_window)
      );
    end
  endgenerate

endmodule
