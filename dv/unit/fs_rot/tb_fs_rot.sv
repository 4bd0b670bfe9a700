module fs_rot_case #(
    parameter int LANES = 32,
    parameter int SHIFT_W = 7,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ELEM_W = 24;
  localparam int MAX_DELAY = 2 * LANES;
  localparam int HOLD = 5;
  localparam int PASSES = 2;

  logic in_valid;
  logic [SHIFT_W-1:0] in_delay;
  logic [LANES*ELEM_W-1:0] in_data;
  logic [LANES*ELEM_W-1:0] out_data;

  kb_fs_rot #(
      .LANES  (LANES),
      .ELEM_W (ELEM_W),
      .SHIFT_W(SHIFT_W)
  ) dut (
      .clk(clk),
      .in_valid(in_valid),
      .in_delay(in_delay),
      .in_data(in_data),
      .out_data(out_data)
  );

  // every word taken so far and the delay it was given
  logic [LANES*ELEM_W-1:0] words[$];
  int delays[$];
  int delay_seen[MAX_DELAY+1];

  function automatic logic [ELEM_W-1:0] symbol_at(longint position);
    longint word_index = position / LANES;
    int lane = int'(position % LANES);
    return words[word_index][lane*ELEM_W+:ELEM_W];
  endfunction

  // lane i of word w is the symbol d places before it in the stream
  function automatic logic [LANES*ELEM_W-1:0] expected(int word_index, int delay);
    logic [LANES*ELEM_W-1:0] word;
    for (int lane = 0; lane < LANES; lane++)
      word[lane*ELEM_W+:ELEM_W] = symbol_at(longint'(word_index) * LANES + lane - delay);
    return word;
  endfunction

  function automatic logic [LANES*ELEM_W-1:0] random_word();
    logic [LANES*ELEM_W-1:0] word;
    for (int lane = 0; lane < LANES; lane++) word[lane*ELEM_W+:ELEM_W] = ELEM_W'($urandom);
    return word;
  endfunction

  // a word is compared once its delay has held for three words, so that the
  // delay may be taken a clock ahead of the data
  task automatic check_word(int word_index);
    logic [LANES*ELEM_W-1:0] want;
    int delay = delays[word_index];
    if (word_index < 2) return;
    if (delays[word_index-1] != delay || delays[word_index-2] != delay) return;
    want = expected(word_index, delay);
    checks++;
    delay_seen[delay]++;
    if (out_data !== want) begin
      errors++;
      if (errors <= 5) begin
        for (int lane = 0; lane < LANES; lane++)
          if (out_data[lane*ELEM_W+:ELEM_W] !== want[lane*ELEM_W+:ELEM_W]) begin
            $display("mismatch LANES=%0d word %0d delay %0d lane %0d: seen %h, expected %h",
                     LANES, word_index, delay, lane, out_data[lane*ELEM_W+:ELEM_W],
                     want[lane*ELEM_W+:ELEM_W]);
            break;
          end
      end
    end
  endtask

  task automatic send(int delay);
    in_valid = 1'b1;
    in_delay = SHIFT_W'(delay);
    in_data = random_word();
    words.push_back(in_data);
    delays.push_back(delay);
    @(posedge clk);
    #1;
    check_word(words.size() - 1);

    // idle clocks between words
    in_valid = 1'b0;
    in_data = random_word();
    if ($urandom_range(3) == 0) begin
      repeat ($urandom_range(3, 1)) @(posedge clk);
      #1;
    end
  endtask

  initial begin
    int order[$];
    int seed_value;
    seed_value = $urandom(SEED);
    done = 0;
    errors = 0;
    checks = 0;
    in_valid = 1'b0;
    in_delay = '0;
    in_data = '0;
    foreach (delay_seen[d]) delay_seen[d] = 0;
    @(posedge clk);
    #1;

    // every delay, held for a few words, in two shuffled orders
    for (int pass = 0; pass < PASSES; pass++) begin
      order.delete();
      for (int d = 0; d <= MAX_DELAY; d++) order.push_back(d);
      order.shuffle();
      foreach (order[k]) repeat (HOLD) send(order[k]);
    end

    // the ends of the range back to back
    repeat (HOLD) send(MAX_DELAY);
    repeat (HOLD) send(0);
    repeat (HOLD) send(MAX_DELAY);

    foreach (delay_seen[d])
      if (delay_seen[d] == 0) begin
        errors++;
        $display("LANES=%0d: delay %0d never checked", LANES, d);
      end
    done = 1;
  end

endmodule

module tb_fs_rot;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic large_done;
  logic small_done;
  int large_errors;
  int small_errors;
  int large_checks;
  int small_checks;

  // the large build, then the small one
  fs_rot_case #(
      .LANES  (128),
      .SHIFT_W(9),
      .SEED   (11)
  ) u_large (
      .clk(clk),
      .done(large_done),
      .errors(large_errors),
      .checks(large_checks)
  );

  fs_rot_case #(
      .LANES  (32),
      .SHIFT_W(7),
      .SEED   (12)
  ) u_small (
      .clk(clk),
      .done(small_done),
      .errors(small_errors),
      .checks(small_checks)
  );

  build_pair_verdict #(
      .NAME ("fs_rot"),
      .ITEMS("words"),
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
