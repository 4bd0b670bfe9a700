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

  localparam integer CELLS = LANES * 32;
  localparam integer LEFT_SPAN = 17;
  localparam integer RIGHT_SPAN = 15;
  localparam integer EXT = LANES + LEFT_SPAN + RIGHT_SPAN;
  localparam integer SHIFT_BITS = 4;

  // prefix sums over lanes, per slot, modulo 2^SUM_W
  reg [CELLS*SUM_W-1:0] win_level_in;
  integer m;

  always @(*) begin
    for (m = 0; m < CELLS; m = m + 1) begin
      win_level_in[m*SUM_W+:SUM_W] = {{(SUM_W - SCORE_W) {1'b0}}, score[m*SCORE_W+:SCORE_W]};
    end
  end

  genvar k;
  generate
    for (k = 0; k < LOG2_LANES; k = k + 1) begin : g_level
      wire [CELLS*SUM_W-1:0] prior;
      wire [CELLS*SUM_W-1:0] bus;
      reg [CELLS*SUM_W-1:0] sum;
      integer j;
      if (k == 0) begin : g_first
        assign prior = win_level_in;
      end else begin : g_later
        assign prior = g_level[k-1].bus;
      end

      always @(*) begin
        for (j = 0; j < CELLS; j = j + 1) begin
          if (j >= (32 << k))
            sum[j*SUM_W+:SUM_W] = prior[j*SUM_W+:SUM_W] + prior[(j-(32<<k))*SUM_W+:SUM_W];
          else sum[j*SUM_W+:SUM_W] = prior[j*SUM_W+:SUM_W];
        end
      end

      // a register after every third level and after the last
      if ((k % 3 == 2) || (k == LOG2_LANES - 1)) begin : g_reg
        reg [CELLS*SUM_W-1:0] sum_q;
        always @(posedge clk) begin
          if (advance) begin
            sum_q <= sum;
          end
        end
        assign bus = sum_q;
      end else begin : g_comb
        assign bus = sum;
      end
    end
  endgenerate

  wire [CELLS*SUM_W-1:0] win_prefix = g_level[LOG2_LANES-1].bus;

  // running total carried between words
  reg [32*SUM_W-1:0] win_carry;
  reg [CELLS*SUM_W-1:0] win_next;
  reg [CELLS*SUM_W-1:0] win_cur;
  reg [LEFT_SPAN*32*SUM_W-1:0] win_prev;
  reg [CELLS*SUM_W-1:0] win_cum;
  integer n;

  always @(*) begin
    for (n = 0; n < CELLS; n = n + 1) begin
      win_cum[n*SUM_W+:SUM_W] = win_carry[(n%32)*SUM_W+:SUM_W] + win_prefix[n*SUM_W+:SUM_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_carry <= {(32 * SUM_W) {1'b0}};
    end else if (advance) begin
      win_carry <= win_cum[(LANES-1)*32*SUM_W+:32*SUM_W];
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      win_next <= win_cum;
      win_cur  <= win_next;
      win_prev <= win_cur[(LANES-LEFT_SPAN)*32*SUM_W+:LEFT_SPAN*32*SUM_W];
    end
  end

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

  wire [EXT*32*SUM_W-1:0] win_ext = {win_next[RIGHT_SPAN*32*SUM_W-1:0], win_cur, win_prev};
  // only the first LANES positions of the shifted words are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EXT*32*SUM_W-1:0] win_rshift = win_ext >> ((LEFT_SPAN + {28'd0, win_right_amount}) * 32 * SUM_W);
  wire [EXT*32*SUM_W-1:0] win_lshift = win_ext >> ({28'd0, win_left_amount} * 32 * SUM_W);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELLS*SUM_W-1:0] win_rsel = win_rshift[CELLS*SUM_W-1:0];
  wire [CELLS*SUM_W-1:0] win_lsel = win_lshift[CELLS*SUM_W-1:0];

  // window sum per symbol and slot
  reg [CELLS*SUM_W-1:0] win_right_q;
  reg [CELLS*SUM_W-1:0] win_left_q;
  reg [CELLS*SUM_W-1:0] win_sum;
  reg [CELLS*SUM_W-1:0] win_sum_q;

  always @(*) begin
    for (n = 0; n < CELLS; n = n + 1) begin
      win_sum[n*SUM_W+:SUM_W] = win_right_q[n*SUM_W+:SUM_W] - win_left_q[n*SUM_W+:SUM_W];
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      win_right_q <= win_rsel;
      win_left_q  <= win_lsel;
      win_sum_q   <= win_sum;
    end
  end

  assign window = win_sum_q;

endmodule
