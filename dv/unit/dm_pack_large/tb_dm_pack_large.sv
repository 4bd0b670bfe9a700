module dm_pack_case #(
    parameter int LANES = 32,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int LLR_W = 8;
  localparam int WORD_LLRS = 12 * LANES;
  localparam int UNITS = 3 * LANES;
  localparam int PILOTS_MAX = LANES / 16;
  localparam int RANDOM_SUPERFRAMES = 60;
  localparam int LATENCY_MAX = 16;
  localparam int PAYLOAD_MAX = LANES / 4 + 8;

  logic rst_n;
  logic enable;
  logic in_valid;
  logic in_sof;
  logic [1:0] in_format;
  logic [LANES-1:0] in_payload;
  logic [WORD_LLRS*LLR_W-1:0] in_llr;
  logic llr_valid;
  logic llr_sof;
  logic [WORD_LLRS*LLR_W-1:0] llr_data;

  kb_dm_pack #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .in_valid(in_valid),
      .in_sof(in_sof),
      .in_format(in_format),
      .in_payload(in_payload),
      .in_llr(in_llr),
      .llr_valid(llr_valid),
      .llr_sof(llr_sof),
      .llr_data(llr_data)
  );

  typedef struct {
    logic sof;
    logic [WORD_LLRS*LLR_W-1:0] data;
    int clock;
    bit optional;
  } word_t;

  // packer model
  bit running;
  bit first;
  logic [LLR_W-1:0] hold[$];
  word_t expected[$];
  int clock;
  int latency;
  int words_in;
  int dropped;
  int flushes;
  int flush_firsts;
  int exact_ends;
  int fill_seen[3][UNITS];

  function automatic int bits_per_dim(logic [1:0] format);
    return (format == 2'd2) ? 3 : (format == 2'd1) ? 2 : 1;
  endfunction

  function automatic void emit(int count);
    word_t word;
    word.sof = first;
    word.data = '0;
    for (int k = 0; k < count; k++) word.data[k*LLR_W+:LLR_W] = hold.pop_front();
    word.clock = clock;
    word.optional = 0;
    expected.push_back(word);
    first = 0;
  endfunction

  // words not yet out when the enable falls or reset comes may be lost
  function automatic void lose_in_flight();
    foreach (expected[k]) expected[k].optional = 1;
    hold.delete();
    running = 0;
  endfunction

  function automatic void model_clock();
    int per_symbol;
    int fill;
    if (!rst_n || !enable) begin
      if (running || hold.size() > 0) dropped++;
      lose_in_flight();
      return;
    end
    if (!in_valid) return;
    if (in_sof) begin
      if (running && hold.size() > 0) begin
        flushes++;
        if (first) flush_firsts++;
        emit(hold.size());
      end else if (running) exact_ends++;
      running = 1;
      first = 1;
      return;
    end
    if (!running) return;
    per_symbol = bits_per_dim(in_format);
    for (int lane = 0; lane < LANES; lane++)
      if (in_payload[lane])
        for (int k = 0; k < 4 * per_symbol; k++)
          hold.push_back(in_llr[(12*lane+k)*LLR_W+:LLR_W]);
    if (hold.size() >= WORD_LLRS) emit(WORD_LLRS);
    fill = hold.size() / 4;
    fill_seen[in_format][fill]++;
  endfunction

  function automatic void check_output();
    logic signed [LLR_W-1:0] seen_llr;
    logic signed [LLR_W-1:0] want_llr;
    if (llr_sof && !llr_valid) begin
      errors++;
      $display("LANES=%0d clock %0d: llr_sof without llr_valid", LANES, clock);
    end
    if (llr_valid) begin
      while (expected.size() > 0 && expected[0].optional &&
             (expected[0].data !== llr_data || expected[0].sof !== llr_sof))
        void'(expected.pop_front());
      if (expected.size() == 0 || expected[0].data !== llr_data || expected[0].sof !== llr_sof)
      begin
        errors++;
        if (errors <= 5) begin
          $display("LANES=%0d clock %0d: unexpected word, sof %0d", LANES, clock, llr_sof);
          if (expected.size() > 0) begin
            $display("  next expected word is of clock %0d, sof %0d", expected[0].clock,
                     expected[0].sof);
            for (int k = 0; k < WORD_LLRS; k++) begin
              seen_llr = llr_data[k*LLR_W+:LLR_W];
              want_llr = expected[0].data[k*LLR_W+:LLR_W];
              if (seen_llr !== want_llr) begin
                $display("  LLR %0d seen %0d, expected %0d", k, seen_llr, want_llr);
                break;
              end
            end
          end
        end
      end else begin
        word_t word = expected.pop_front();
        checks++;
        if (latency < 0) latency = clock - word.clock;
        else if (clock - word.clock != latency) begin
          errors++;
          $display("LANES=%0d clock %0d: word of clock %0d after %0d clocks, earlier after %0d",
                   LANES, clock, word.clock, clock - word.clock, latency);
        end
      end
    end

    // a word that should have left by now
    while (expected.size() > 0 &&
           clock - expected[0].clock > (latency < 0 ? LATENCY_MAX : latency)) begin
      if (!expected[0].optional) begin
        errors++;
        $display("LANES=%0d clock %0d: word of clock %0d, sof %0d, never left", LANES, clock,
                 expected[0].clock, expected[0].sof);
      end
      void'(expected.pop_front());
    end
  endfunction

  function automatic logic [LLR_W-1:0] random_llr();
    logic [LLR_W-1:0] value;
    do value = LLR_W'($urandom); while (value == '0);
    return value;
  endfunction

  // unused LLRs of a lane are zero, as the LLR stage delivers them
  function automatic void fill_llrs(logic [1:0] format);
    int used = 4 * bits_per_dim(format);
    for (int lane = 0; lane < LANES; lane++)
      for (int k = 0; k < 12; k++)
        in_llr[(12*lane+k)*LLR_W+:LLR_W] = (k < used) ? random_llr() : '0;
  endfunction

  // a payload word with up to LANES/16 pilots, steered to fill levels not yet seen
  function automatic logic [LANES-1:0] payload_mask(logic [1:0] format);
    int per_symbol = bits_per_dim(format);
    int fill = hold.size() / 4;
    int choices[$];
    int pilots;
    logic [LANES-1:0] mask = '1;
    for (int p = 0; p <= PILOTS_MAX; p++)
      if (fill_seen[format][(fill+(LANES-p)*per_symbol)%UNITS] == 0) choices.push_back(p);
    if (choices.size() > 0 && $urandom_range(3) != 0)
      pilots = choices[$urandom_range(choices.size() - 1)];
    else pilots = $urandom_range(PILOTS_MAX);
    while ($countones(~mask) < pilots) mask[$urandom_range(LANES-1)] = 1'b0;
    return mask;
  endfunction

  function automatic logic [LANES-1:0] counted_mask(int pilots);
    logic [LANES-1:0] mask = '1;
    while ($countones(~mask) < pilots) mask[$urandom_range(LANES-1)] = 1'b0;
    return mask;
  endfunction

  // a superframe whose payload ends on the first fill level not yet reached:
  // n words with P pilots in all end on n*S*m - P*m units, modulo a word
  function automatic bit plan_directed();
    int per_symbol;
    for (int f = 0; f < 3; f++) begin
      per_symbol = bits_per_dim(2'(f));
      for (int level = 0; level < UNITS; level += per_symbol)
        if (fill_seen[f][level] == 0)
          for (int words = 1; words <= 4 * UNITS; words++)
            for (int pilots = 0; pilots <= words * PILOTS_MAX; pilots++)
              if ((words * LANES * per_symbol - pilots * per_symbol - level) % UNITS == 0) begin
                plan_word(1'b1, 2'(f), TRAINING);
                plan_word(1'b0, 2'(f), TRAINING);
                for (int k = 0; k < words; k++)
                  plan_word(1'b0, 2'(f), COUNTED, pilots / words + ((k < pilots % words) ? 1 : 0));
                superframes++;
                return 1;
              end
    end
    return 0;
  endfunction

  function automatic bit covered();
    for (int f = 0; f < 3; f++)
      for (int u = 0; u < UNITS; u += bits_per_dim(2'(f)))
        if (fill_seen[f][u] == 0) return 0;
    return 1;
  endfunction

  typedef struct {
    bit reset;
    bit enable;
    bit valid;
    bit sof;
    logic [1:0] format;
    int payload;
    int pilots;
  } step_t;

  localparam int TRAINING = 0;
  localparam int STEERED = 1;
  localparam int FULL = 2;
  localparam int NOISE = 3;
  localparam int COUNTED = 4;

  // the clocks still to run, and the enable and reset they hold
  step_t plan[$];
  bit plan_enable;
  bit plan_reset;
  int superframes;

  function automatic void plan_clock(bit valid, bit sof, logic [1:0] format, int payload,
                                     int pilots = 0);
    step_t step;
    step.reset = plan_reset;
    step.enable = plan_enable;
    step.valid = valid;
    step.sof = sof;
    step.format = format;
    step.payload = payload;
    step.pilots = pilots;
    plan.push_back(step);
  endfunction

  function automatic void plan_idle(int clocks);
    repeat (clocks) plan_clock(1'b0, 1'b0, 2'd0, NOISE);
  endfunction

  // a word, sometimes followed by idle clocks
  function automatic void plan_word(bit sof, logic [1:0] format, int payload, int pilots = 0);
    plan_clock(1'b1, sof, format, payload, pilots);
    if ($urandom_range(4) == 0) plan_idle($urandom_range(2, 1));
  endfunction

  // a superframe: start, training, payload, with the enable dropped or a
  // reset inside it when asked
  function automatic void plan_superframe(logic [1:0] format, int train_words, int payload_words,
                                          int payload, int event_kind);
    int cut = $urandom_range(payload_words - 1);
    plan_word(1'b1, format, TRAINING);
    for (int k = 1; k < train_words; k++) plan_word(1'b0, format, TRAINING);
    for (int k = 0; k < payload_words; k++) begin
      if (k == cut && event_kind == 1) begin
        plan_enable = 1'b0;
        for (int low = $urandom_range(6, 1); low > 0; low--)
          if ($urandom_range(1) != 0) plan_clock(1'b1, 1'b0, format, STEERED);
          else plan_idle(1);
        plan_enable = 1'b1;
        plan_word(1'b0, format, STEERED);
        plan_word(1'b0, format, STEERED);
        plan_idle(4);
        break;
      end
      // words offered in reset, a start among them, must not start the packer
      if (k == cut && event_kind == 2) begin
        plan_reset = 1'b1;
        plan_clock(1'b1, 1'b1, format, TRAINING);
        plan_clock(1'b1, 1'b0, format, FULL);
        plan_clock(1'b1, 1'b0, format, FULL);
        plan_idle(1);
        plan_reset = 1'b0;
        for (int word = 0; word < 4; word++) plan_word(1'b0, format, FULL);
        plan_idle(4);
        break;
      end
      plan_word(1'b0, format, payload);
    end
    superframes++;
  endfunction

  function automatic void plan_start();
    plan_reset = 1'b1;
    plan_enable = 1'b0;
    plan_idle(3);
    plan_reset = 1'b0;
    plan_idle(2);

    // the enable rises inside a superframe, so the packer waits for the next start
    for (int k = 0; k < 3; k++) plan_word(1'b0, 2'd0, FULL);
    plan_enable = 1'b1;
    plan_idle(4);
    for (int k = 0; k < 3; k++) plan_word(1'b0, 2'd0, FULL);

    // payload shorter than a word, flushed with llr_sof, in every format
    for (int f = 0; f < 3; f++) plan_superframe(2'(f), 2, 1, STEERED, 0);

    // payload of exactly one and two words, which leaves nothing to flush
    plan_superframe(2'd0, 2, 3, FULL, 0);
    plan_superframe(2'd1, 2, 3, FULL, 0);
    plan_superframe(2'd2, 3, 2, FULL, 0);

    // a drop of the enable and a reset inside the payload
    plan_superframe(2'd1, 2, 6, STEERED, 1);
    plan_superframe(2'd2, 2, 6, STEERED, 2);
  endfunction

  // random superframes, about one in ten with a drop of the enable and one in
  // forty with a reset
  function automatic void plan_random();
    int kind = $urandom_range(39);
    plan_superframe(2'($urandom_range(2)), $urandom_range(3, 2), $urandom_range(PAYLOAD_MAX, 1),
                    STEERED, (kind < 4) ? 1 : (kind == 4) ? 2 : 0);
  endfunction

  function automatic void apply(step_t step);
    rst_n = !step.reset;
    enable = step.enable;
    in_valid = step.valid;
    in_sof = step.sof;
    if (step.valid) in_format = step.format;
    case (step.payload)
      TRAINING: in_payload = '0;
      STEERED: in_payload = payload_mask(step.format);
      COUNTED: in_payload = counted_mask(step.pilots);
      FULL: in_payload = '1;
      default: in_payload = LANES'($urandom);
    endcase
    fill_llrs(in_format);
    if (step.valid) words_in++;
  endfunction

  function automatic void report();
    int reached;
    int levels;
    for (int f = 0; f < 3; f++) begin
      reached = 0;
      levels = 0;
      for (int u = 0; u < UNITS; u += bits_per_dim(2'(f))) begin
        levels++;
        if (fill_seen[f][u] > 0) reached++;
      end
      $display("LANES=%0d format %0d: %0d of %0d fill levels reached", LANES, f, reached, levels);
      if (reached != levels) begin
        errors++;
        for (int u = 0; u < UNITS; u += bits_per_dim(2'(f)))
          if (fill_seen[f][u] == 0) $display("  fill of %0d LLRs never reached", 4 * u);
      end
    end
    $display("LANES=%0d: %0d words in, %0d out, latency %0d", LANES, words_in, checks, latency);
    $display("LANES=%0d: %0d flushes (%0d with llr_sof), %0d exact ends, %0d drops", LANES,
             flushes, flush_firsts, exact_ends, dropped);
    if (flushes == 0 || flush_firsts == 0 || exact_ends == 0 || dropped == 0) errors++;
  endfunction

  initial begin
    int seed_value;
    bit ending;
    seed_value = $urandom(SEED);
    done = 0;
    errors = 0;
    checks = 0;
    clock = 0;
    latency = -1;
    words_in = 0;
    dropped = 0;
    flushes = 0;
    flush_firsts = 0;
    exact_ends = 0;
    superframes = 0;
    running = 0;
    first = 0;
    foreach (fill_seen[f, u]) fill_seen[f][u] = 0;
    in_format = 2'd0;
    in_llr = '0;
    plan_start();
    ending = 0;

    // random superframes, then one for each fill level not yet reached, then
    // the start that ends the last one
    while (plan.size() > 0) begin
      apply(plan.pop_front());
      clock++;
      model_clock();
      @(posedge clk);
      #1;
      check_output();
      if (plan.size() == 0 && !ending) begin
        if (superframes < RANDOM_SUPERFRAMES) plan_random();
        else if (!plan_directed()) begin
          plan_word(1'b1, 2'd0, TRAINING);
          plan_idle(LATENCY_MAX + 2);
          ending = 1;
        end
      end
    end

    report();
    done = 1;
  end

endmodule

module tb_dm_pack_large;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic large_done;
  logic small_done;
  int large_errors;
  int small_errors;
  int large_checks;
  int small_checks;

  dm_pack_case #(
      .LANES(128),
      .SEED (31)
  ) u_large (
      .clk(clk),
      .done(large_done),
      .errors(large_errors),
      .checks(large_checks)
  );

  dm_pack_case #(
      .LANES(32),
      .SEED (32)
  ) u_small (
      .clk(clk),
      .done(small_done),
      .errors(small_errors),
      .checks(small_checks)
  );

  build_pair_verdict #(
      .NAME ("dm_pack_large"),
      .ITEMS("words"),
      .LIMIT(100000000)
  ) u_verdict (
      .large_done(large_done),
      .small_done(small_done),
      .large_errors(large_errors),
      .small_errors(small_errors),
      .large_checks(large_checks),
      .small_checks(small_checks)
  );

endmodule
