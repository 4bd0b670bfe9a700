module cpr_window_case #(
    parameter int LANES = 32,
    parameter int LOG2_LANES = 5,
    parameter int LATENCY = 6,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int SLOTS = 32;
  localparam int SCORE_W = 11;
  localparam int SUM_W = 16;
  localparam int WIN_W = 6;
  localparam int CELLS = LANES * SLOTS;
  localparam int SCORE_MAX = 1922;
  localparam int WIN_MIN = 4;
  localparam int WIN_MAX = 32;
  localparam int SEGMENT = LATENCY + 8;
  localparam int LAG_MAX = 16;

  logic rst_n;
  logic advance;
  logic [CELLS*SCORE_W-1:0] score;
  logic [WIN_W-1:0] win;
  logic [CELLS*SUM_W-1:0] window;

  kb_cpr_window #(
      .LANES(LANES),
      .LOG2_LANES(LOG2_LANES),
      .SCORE_W(SCORE_W),
      .SUM_W(SUM_W),
      .WIN_W(WIN_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .score(score),
      .win(win),
      .window(window)
  );

  // scores and window of every word taken since the last reset
  int scores[$][CELLS];
  int wins[$];
  int advances;
  int win_checked[WIN_MAX+1];
  int lag;
  int lag_checks[LAG_MAX+1];
  int lag_errors[LAG_MAX+1];

  function automatic int score_at(longint position, int slot);
    longint word_index = position / LANES;
    int lane = int'(position % LANES);
    return scores[word_index][lane*SLOTS+slot];
  endfunction

  // sum over n - L to n + R, modulo 2^16
  function automatic int window_sum(int word_index, int lane, int slot, int width);
    int left = width / 2;
    int right = width - left - 1;
    longint centre = longint'(word_index) * LANES + lane;
    int sum = 0;
    for (longint m = centre - left; m <= centre + right; m++) sum += score_at(m, slot);
    return sum % 65536;
  endfunction

  function automatic int window_at(int lane, int slot);
    return int'(window[(lane*SLOTS+slot)*SUM_W+:SUM_W]);
  endfunction

  // a word is compared once its window lies in words taken since reset and
  // the window length held from the word before it until it left
  function automatic bit comparable(int word_index, int lag_value);
    if (word_index < 2 || word_index + 1 >= advances) return 0;
    for (int j = word_index - 2; j < word_index + lag_value + 2 && j < wins.size(); j++)
      if (wins[j] != wins[word_index]) return 0;
    return 1;
  endfunction

  // the lag is found on a few lanes of the first words, then every cell is
  // compared at that lag
  function automatic void find_lag();
    int lanes[4];
    lanes = '{0, 1, LANES / 2, LANES - 1};
    for (int k = 1; k <= LAG_MAX; k++) begin
      int word_index = advances - k;
      if (!comparable(word_index, k)) continue;
      lag_checks[k]++;
      foreach (lanes[n])
        for (int slot = 0; slot < SLOTS; slot += 7)
          if (window_at(lanes[n], slot) != window_sum(word_index, lanes[n], slot, wins[word_index]))
            lag_errors[k]++;
    end
  endfunction

  function automatic void check_window();
    int word_index = advances - lag;
    int width;
    int wrong = 0;
    if (!comparable(word_index, lag)) return;
    width = wins[word_index];
    checks++;
    win_checked[width]++;
    for (int lane = 0; lane < LANES; lane++)
      for (int slot = 0; slot < SLOTS; slot++) begin
        int want = window_sum(word_index, lane, slot, width);
        int seen = window_at(lane, slot);
        if (seen != want) begin
          wrong++;
          if (errors + wrong <= 5)
            $display("mismatch LANES=%0d word %0d W %0d lane %0d slot %0d: seen %0d, expected %0d",
                     LANES, word_index, width, lane, slot, seen, want);
        end
      end
    if (wrong > 0) errors++;
  endfunction

  function automatic void fill_scores(int kind, output int cells[CELLS]);
    for (int c = 0; c < CELLS; c++)
      case (kind)
        0: cells[c] = SCORE_MAX;
        1: cells[c] = 0;
        2: cells[c] = $urandom_range(1) ? SCORE_MAX - $urandom_range(15) : $urandom_range(15);
        default: cells[c] = $urandom_range(SCORE_MAX);
      endcase
  endfunction

  typedef struct {
    bit reset;
    bit take;
    int width;
  } step_t;

  // every clock of the run, planned ahead
  step_t plan[$];

  function automatic void plan_clock(bit reset, bit take, int width);
    step_t step;
    step.reset = reset;
    step.take = take;
    step.width = width;
    plan.push_back(step);
  endfunction

  // a segment of words at one window length, with pauses
  function automatic void plan_segment(int width, int words);
    int sent = 0;
    while (sent < words) begin
      bit take = $urandom_range(3) != 0;
      plan_clock(1'b0, take, width);
      if (take) sent++;
    end
  endfunction

  function automatic void plan_run();
    int order[$];
    repeat (3) plan_clock(1'b1, 1'b0, WIN_MAX);

    // lag at the longest window
    plan_segment(WIN_MAX, LAG_MAX + 8);

    // every window length upwards, then shuffled, with a reset in mid-traffic
    for (int width = WIN_MIN; width <= WIN_MAX; width++) plan_segment(width, SEGMENT);
    for (int width = WIN_MIN; width <= WIN_MAX; width++) order.push_back(width);
    order.shuffle();
    foreach (order[k]) begin
      plan_segment(order[k], SEGMENT);
      if (k == WIN_MAX / 2) begin
        plan_segment(order[k], 3);
        repeat (3) plan_clock(1'b1, 1'b0, order[k]);
      end
    end

    // the shortest and longest back to back
    plan_segment(WIN_MIN, SEGMENT);
    plan_segment(WIN_MAX, SEGMENT);
    plan_segment(WIN_MIN, SEGMENT);
  endfunction

  function automatic void apply(step_t step);
    int cells[CELLS];
    rst_n = !step.reset;
    advance = step.take;
    if (step.reset) begin
      scores.delete();
      wins.delete();
      advances = 0;
    end
    if (step.take) begin
      win = WIN_W'(step.width);
      fill_scores($urandom_range(19) < 17 ? 3 : $urandom_range(2), cells);
      for (int c = 0; c < CELLS; c++) score[c*SCORE_W+:SCORE_W] = SCORE_W'(cells[c]);
      scores.push_back(cells);
      wins.push_back(step.width);
    end else begin
      for (int c = 0; c < CELLS; c++) score[c*SCORE_W+:SCORE_W] = SCORE_W'($urandom);
    end
  endfunction

  function automatic void settle_lag();
    lag = 0;
    for (int k = 1; k <= LAG_MAX; k++)
      if (lag == 0 && lag_checks[k] > 0 && lag_errors[k] == 0) lag = k;
    if (lag != LATENCY) begin
      errors++;
      $display("LANES=%0d: window of a word found %0d words later, expected %0d", LANES, lag,
               LATENCY);
      for (int k = 1; k <= LAG_MAX; k++)
        if (lag_checks[k] > 0)
          $display("  lag %0d: %0d of %0d sampled words wrong", k, lag_errors[k], lag_checks[k]);
    end
    if (lag == 0) lag = LATENCY;
  endfunction

  function automatic void report();
    for (int width = WIN_MIN; width <= WIN_MAX; width++)
      if (win_checked[width] == 0) begin
        errors++;
        $display("LANES=%0d: window length %0d never checked", LANES, width);
      end
  endfunction

  initial begin
    int seed_value;
    step_t step;
    seed_value = $urandom(SEED);
    done = 0;
    errors = 0;
    checks = 0;
    lag = 0;
    advances = 0;
    win = WIN_W'(WIN_MAX);
    score = '0;
    foreach (win_checked[w]) win_checked[w] = 0;
    foreach (lag_checks[k]) begin
      lag_checks[k] = 0;
      lag_errors[k] = 0;
    end
    plan_run();

    // the lag is settled once the first segment has passed
    while (plan.size() > 0) begin
      step = plan.pop_front();
      apply(step);
      @(posedge clk);
      #1;
      if (step.take && !step.reset) advances++;
      if (lag == 0 && advances == LAG_MAX + 8) settle_lag();
      if (lag == 0) find_lag();
      else if (!step.reset) check_window();
    end

    report();
    done = 1;
  end

endmodule

module tb_cpr_window;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic large_done;
  logic small_done;
  int large_errors;
  int small_errors;
  int large_checks;
  int small_checks;

  // the prefix over the lanes holds one register stage more at 128 lanes
  cpr_window_case #(
      .LANES(128),
      .LOG2_LANES(7),
      .LATENCY(7),
      .SEED(21)
  ) u_large (
      .clk(clk),
      .done(large_done),
      .errors(large_errors),
      .checks(large_checks)
  );

  cpr_window_case #(
      .LANES(32),
      .LOG2_LANES(5),
      .LATENCY(6),
      .SEED(22)
  ) u_small (
      .clk(clk),
      .done(small_done),
      .errors(small_errors),
      .checks(small_checks)
  );

  build_pair_verdict #(
      .NAME ("cpr_window"),
      .ITEMS("clocks compared"),
      .LIMIT(10000000)
  ) u_verdict (
      .large_done(large_done),
      .small_done(small_done),
      .large_errors(large_errors),
      .small_errors(small_errors),
      .large_checks(large_checks),
      .small_checks(small_checks)
  );

endmodule
