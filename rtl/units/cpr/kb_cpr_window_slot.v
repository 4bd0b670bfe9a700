module kb_cpr_window_slot #(
    parameter integer LANES = 32,
    parameter integer LOG2_LANES = 5,
    parameter integer SCORE_W = 11,
    parameter integer SUM_W = 16,
    parameter integer SHIFT_BITS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire advance,
    input wire [LANES*SCORE_W-1:0] score,
    input wire [SHIFT_BITS-1:0] right_amount,
    input wire [SHIFT_BITS-1:0] left_amount,
    output wire [LANES*SUM_W-1:0] window
);

  localparam integer LEFT_SPAN = 17;
  localparam integer RIGHT_SPAN = 15;
  localparam integer EXT = LANES + LEFT_SPAN + RIGHT_SPAN;

  // prefix sums over lanes, modulo 2^SUM_W
  wire [LANES*SUM_W-1:0] win_level_in;
  genvar m;
  generate
    for (m = 0; m < LANES; m = m + 1) begin : g_cell
      assign win_level_in[m*SUM_W+:SUM_W] = {{(SUM_W - SCORE_W) {1'b0}}, score[m*SCORE_W+:SCORE_W]};
    end
  endgenerate

  genvar k;
  generate
    for (k = 0; k < LOG2_LANES; k = k + 1) begin : g_level
      wire [LANES*SUM_W-1:0] prior;
      wire [LANES*SUM_W-1:0] bus;
      wire [LANES*SUM_W-1:0] sum;
      genvar j;
      if (k == 0) begin : g_first
        assign prior = win_level_in;
      end else begin : g_later
        assign prior = g_level[k-1].bus;
      end

      for (j = 0; j < LANES; j = j + 1) begin : g_cell
        if (j >= (1 << k)) begin : g_add
          assign sum[j*SUM_W+:SUM_W] = prior[j*SUM_W+:SUM_W] + prior[(j-(1<<k))*SUM_W+:SUM_W];
        end else begin : g_pass
          assign sum[j*SUM_W+:SUM_W] = prior[j*SUM_W+:SUM_W];
        end
      end

      // a register after every third level and after the last
      if ((k % 3 == 2) || (k == LOG2_LANES - 1)) begin : g_reg
        reg [LANES*SUM_W-1:0] sum_q;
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

  wire [LANES*SUM_W-1:0] win_prefix = g_level[LOG2_LANES-1].bus;

  // running total carried between words
  reg [SUM_W-1:0] win_carry;
  reg [LANES*SUM_W-1:0] win_next;
  reg [LANES*SUM_W-1:0] win_cur;
  reg [LEFT_SPAN*SUM_W-1:0] win_prev;
  wire [LANES*SUM_W-1:0] win_cum;
  genvar n;

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_cum
      assign win_cum[n*SUM_W+:SUM_W] = win_carry + win_prefix[n*SUM_W+:SUM_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_carry <= {SUM_W{1'b0}};
    end else if (advance) begin
      win_carry <= win_cum[(LANES-1)*SUM_W+:SUM_W];
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      win_next <= win_cum;
      win_cur  <= win_next;
      win_prev <= win_cur[(LANES-LEFT_SPAN)*SUM_W+:LEFT_SPAN*SUM_W];
    end
  end

  wire [EXT*SUM_W-1:0] win_ext = {win_next[RIGHT_SPAN*SUM_W-1:0], win_cur, win_prev};

  // Both ends are selected by four multiplexer levels, one per amount bit,
  // largest first. The right end starts LEFT_SPAN lanes up, and a level keeps
  // only the entries that the smaller steps can still bring down to a lane.
  localparam integer SPAN_N = LANES + (1 << SHIFT_BITS) - 1;

  wire [SPAN_N*SUM_W-1:0] win_right_base = win_ext[LEFT_SPAN*SUM_W+:SPAN_N*SUM_W];
  wire [SPAN_N*SUM_W-1:0] win_left_base = win_ext[SPAN_N*SUM_W-1:0];

  genvar side;
  genvar level;
  genvar word;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire [SHIFT_BITS-1:0] amount = (side == 0) ? right_amount : left_amount;

      for (level = 0; level < SHIFT_BITS; level = level + 1) begin : g_mux
        localparam integer STEP = SHIFT_BITS - 1 - level;
        localparam integer DIST = 1 << STEP;
        localparam integer IN_N = LANES + 2 * DIST - 1;
        localparam integer OUT_N = LANES + DIST - 1;

        wire [ IN_N*SUM_W-1:0] prior;
        wire [OUT_N*SUM_W-1:0] sel;

        if (level == 0) begin : g_first
          assign prior = (side == 0) ? win_right_base : win_left_base;
        end else begin : g_later
          assign prior = g_mux[level-1].sel;
        end

        for (word = 0; word < OUT_N; word = word + 1) begin : g_word
          assign sel[word*SUM_W+:SUM_W] = amount[STEP] ? prior[(word+DIST)*SUM_W+:SUM_W] : prior[word*SUM_W+:SUM_W];
        end
      end
    end
  endgenerate

  wire [LANES*SUM_W-1:0] win_rsel = g_side[0].g_mux[SHIFT_BITS-1].sel;
  wire [LANES*SUM_W-1:0] win_lsel = g_side[1].g_mux[SHIFT_BITS-1].sel;

  // window sum per symbol
  reg  [LANES*SUM_W-1:0] win_right_q;
  reg  [LANES*SUM_W-1:0] win_left_q;
  wire [LANES*SUM_W-1:0] win_sum;
  reg  [LANES*SUM_W-1:0] win_sum_q;

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_sum
      assign win_sum[n*SUM_W+:SUM_W] = win_right_q[n*SUM_W+:SUM_W] - win_left_q[n*SUM_W+:SUM_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      win_right_q <= win_rsel;
      win_left_q  <= win_lsel;
      win_sum_q   <= win_sum;
    end
  end

  assign window = win_sum_q;

endmodule
