module scan_bench #(
    parameter int S = 32,
    parameter int CD_MAX = 12000,
    parameter int READY_MIN = 146,
    parameter int READY_MAX = 158,
    parameter real RATE_SQUARED = 1.0
) (
    input logic clk,
    output bit done,
    output int errors
);

  // candidate grid, tone window and fit of the control chapter
  localparam int COARSE = (S == 32) ? 2048 : 128;
  localparam int FINE = COARSE / 4;
  localparam int SIDE = (CD_MAX + COARSE - 1) / COARSE;
  localparam int CANDIDATES = 2 * SIDE + 1 + 17;
  localparam int QUOTIENT_BITS = $clog2(FINE) + 4;
  localparam int DONE_DELAY = QUOTIENT_BITS + 8;

  // accuracy, and the tone noise (one standard deviation) seen at the top level
  localparam int ACCURACY = COARSE / 16;
  localparam real NOISE = 0.2;

  // block loss term of the control chapter, in 1/256 of log2
  localparam longint LOSS_LINEAR = (S == 32) ? 841 : 3205;
  localparam longint LOSS_SQUARE = (S == 32) ? 34 : 774;
  localparam real BETAS[2] = '{0.2, 0.1};

  logic rst_n = 0;
  logic scan_run = 0;
  logic [15:0] cfg_cd_settle = 16'd1;
  logic cd_ready = 0;
  logic [15:0] tr_tone;
  logic signed [17:0] scan_psnm;
  logic scan_next;
  logic scan_done;
  logic signed [17:0] scan_best_psnm;
  logic [15:0] scan_best_tone;

  kb_ctl_scan #(
      .SYMS_PER_CLK(S)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .scan_run(scan_run),
      .cfg_cd_settle(cfg_cd_settle),
      .cd_ready(cd_ready),
      .tr_tone(tr_tone),
      .scan_psnm(scan_psnm),
      .scan_next(scan_next),
      .scan_done(scan_done),
      .scan_best_psnm(scan_best_psnm),
      .scan_best_tone(scan_best_tone)
  );

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("S = %0d, error at %0t: %s", S, $time, what);
  endtask

  // dispersion unit: the value in use is the candidate during the scan and the programmed value
  // outside it, cd_ready falls on the clock after a change and rises ready_clocks after the change
  int programmed = 0;
  int cd_true = 0;
  real noise = 0.0;
  int ready_fixed = 0;
  logic signed [17:0] psnm_in;
  logic signed [17:0] psnm_seen = '0;
  int remain = 0;
  int since_ready = 0;
  int ready_clocks = READY_MIN;

  assign psnm_in = scan_run ? scan_psnm : 18'(programmed);

  always @(posedge clk) begin
    psnm_seen <= psnm_in;
    if (psnm_in != psnm_seen) begin
      ready_clocks = (ready_fixed != 0) ? ready_fixed : $urandom_range(READY_MIN, READY_MAX);
      cd_ready <= 0;
      remain <= ready_clocks - 1;
    end else if (remain > 1) begin
      remain <= remain - 1;
    end else if (remain == 1) begin
      remain <= 0;
      cd_ready <= 1;
    end
    since_ready <= cd_ready ? since_ready + 1 : 0;
  end

  // tone against residual dispersion, a half-sine band-edge product; the average is garbage while
  // cd_ready is low and for 32 clocks after it rises
  real rolloff = 0.2;
  real wander = 0.0;

  // Loss of the tone (log2) against the compensated dispersion, in steps of 1,000 ps/nm at the small
  // build and 250 ps/nm at the large build, from dv/py/scan_tone_loss.py. The tables reach past the
  // last fine candidate at the range ends. The top level sees NET of it, because the tone floor
  // loses less than the signal.
  localparam real NET = 0.89;
  localparam real LOSS_SMALL[18] = '{0.0, -0.076, -0.113, -0.182, -0.234, -0.299, -0.357, -0.420, -0.477, -0.549,
                                     -0.622, -0.686, -0.757, -0.830, -0.899, -0.970, -1.057, -1.112};
  localparam real LOSS_LARGE[23] = '{0.0, -0.053, -0.112, -0.172, -0.238, -0.288, -0.351, -0.412, -0.482, -0.555,
                                     -0.617, -0.690, -0.758, -0.826, -0.901, -0.983, -1.057, -1.131, -1.214, -1.308,
                                     -1.389, -1.481, -1.569};

  function automatic real loss_of(int c);
    real x;
    int i;
    x = real'(c < 0 ? -c : c) / ((S == 32) ? 1000.0 : 250.0);
    i = int'($floor(x));
    if (S == 32) begin
      if (i >= 17) i = 16;
      return LOSS_SMALL[i] + (x - real'(i)) * (LOSS_SMALL[i+1] - LOSS_SMALL[i]);
    end
    if (i >= 22) i = 21;
    return LOSS_LARGE[i] + (x - real'(i)) * (LOSS_LARGE[i+1] - LOSS_LARGE[i]);
  endfunction

  function automatic int tone_of(int c, int d);
    real u;
    real g;
    u = real'(c - d) * 1.21e-3 * rolloff * RATE_SQUARED;
    if ((1.0 - 4.0 * u * u) < 1e-6 && (1.0 - 4.0 * u * u) > -1e-6) g = 0.785398 * 0.785398;
    else begin
      g = $cos(3.14159265 * u) / (1.0 - 4.0 * u * u);
      g = g * g;
    end
    g = g * $pow(2.0, NET * loss_of(c)) * (1.0 + wander);
    if (g < 0.0) g = 0.0;
    return $rtoi(15000.0 * g);
  endfunction

  // The relative noise is uniform white noise through a first-order low-pass of 16 clocks, like the
  // tone average of the timing unit. Its standard deviation is noise.
  always @(negedge clk) begin
    wander = wander + ((real'($urandom_range(0, 2000)) / 1000.0 - 1.0) * noise * 9.64 - wander) / 16.0;
    if (cd_ready && since_ready >= 32) tr_tone <= 16'(tone_of(int'(psnm_seen), cd_true));
    else tr_tone <= 16'($urandom_range(0, 65535));
  end

  // reference model of the candidate search, stepped on the values before each edge
  int cands[$];
  longint sums[$];
  int pass = 0;
  int index = 0;
  int high_run = 0;
  longint window_sum = 0;
  int best_psnm = 0;
  longint best_level = 0;
  int best_tone = 0;
  int center = 0;
  int fitted = 0;
  bit ended = 0;
  int turning = 0;
  int done_in = 0;
  int run_clocks = 0;
  int scans = 0;
  int fallbacks = 0;
  int worst_quiet = 0;
  int worst_noisy = 0;

  function automatic int limit(int value, int bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  function automatic void model_start();
    cands.delete();
    sums.delete();
    for (int k = -SIDE; k <= SIDE; k++) cands.push_back(limit(k * COARSE, CD_MAX));
    pass = 0;
    index = 0;
    high_run = 0;
    window_sum = 0;
    ended = 0;
    turning = 0;
    done_in = 0;
    run_clocks = 0;
  endfunction

  // the fine window may pass the range end
  function automatic void model_fine();
    center = best_psnm;
    cands.delete();
    sums.delete();
    for (int j = -8; j <= 8; j++) cands.push_back(center + j * FINE);
    pass = 1;
    index = 0;
  endfunction

  // log2 in 8 fraction bits: leading one, the next 8 bits, and 11/32 m (1 - m) added
  function automatic longint log_of(longint value);
    int lead;
    longint mant;
    lead = 0;
    for (int b = 0; b < 40; b++) if (value >= (longint'(1) << b)) lead = b;
    if (lead >= 8) mant = (value >> (lead - 8)) & 255;
    else mant = (value << (8 - lead)) & 255;
    return longint'(lead) * 256 + mant + ((mant * (256 - mant) * 11) >> 13);
  endfunction

  // log of a sum with the block loss of its candidate added back
  function automatic longint level_of(longint value, int c);
    longint v;
    v = c < 0 ? -c : c;
    return log_of(value) + ((LOSS_LINEAR * v + LOSS_SQUARE * ((v * v) >> 12)) >> 16);
  endfunction

  // vertex of the quadratic through the levels of the fine pass
  function automatic int fit_of();
    longint s1;
    longint s2;
    longint num;
    longint den;
    longint quotient;
    s1 = 0;
    s2 = 0;
    for (int j = -8; j <= 8; j++) begin
      s1 += j * level_of(sums[j+8], center + j * FINE);
      s2 += (j * j - 24) * level_of(sums[j+8], center + j * FINE);
    end
    den = -s2;
    num = (s1 < 0 ? -s1 : s1) * 19 * FINE / 2;
    if (den <= 0) return limit(best_psnm, CD_MAX);
    quotient = num / den;
    if (quotient > 5 * FINE) return limit(best_psnm, CD_MAX);
    return limit(center + int'(s1 < 0 ? -quotient : quotient), CD_MAX);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !scan_run) begin
      model_start();
      if (rst_n && scan_done) fail("scan_done outside a scan");
    end else begin
      run_clocks++;
      if (scan_done !== (done_in == 1)) fail($sformatf("scan_done %b, expected %b", scan_done, done_in == 1));
      if (done_in == 1) begin
        if (scan_best_psnm !== 18'(fitted) || scan_best_tone !== 16'(best_tone))
          fail($sformatf("best %0d (tone %0d), expected %0d (tone %0d)", scan_best_psnm, scan_best_tone, fitted,
                         best_tone));
        scans++;
      end
      if (done_in > 0) done_in--;
      if (scan_psnm !== 18'(cands[index]))
        fail($sformatf("candidate %0d of pass %0d is %0d, expected %0d", index, pass, scan_psnm, cands[index]));
      if (turning > 1) begin
        if (scan_next !== 1'b0) fail("scan_next while the last coarse level is formed");
        turning--;
      end else if (turning == 1) begin
        // the turn clock counts as a step of the timer
        if (scan_next !== 1'b1) fail("scan_next missing between the passes");
        model_fine();
        turning = 0;
        high_run = 0;
        window_sum = 0;
      end else if (!ended && cd_ready && high_run == 64 * int'(cfg_cd_settle)) begin
        bit last;
        last = index == cands.size() - 1;
        if (scan_next !== !last) fail("scan_next wrong at a sample");
        sums.push_back(window_sum);
        if (index == 0 || level_of(window_sum, cands[index]) > best_level) begin
          best_level = level_of(window_sum, cands[index]);
          best_tone = int'(tr_tone);
          best_psnm = cands[index];
        end
        high_run = 0;
        window_sum = 0;
        if (!last) index++;
        else if (pass == 0) turning = 4;
        else begin
          ended = 1;
          fitted = fit_of();
          if ((fitted - center) % FINE == 0) fallbacks++;
          done_in = DONE_DELAY;
        end
      end else begin
        if (scan_next !== 1'b0) fail("scan_next without a sample");
        if (!ended && cd_ready && high_run >= 32 * int'(cfg_cd_settle)) window_sum += longint'(tr_tone);
        if (!cd_ready) window_sum = 0;
        high_run = cd_ready ? high_run + 1 : 0;
      end
    end
  end

  task automatic clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  // one scan from start to done, with its duration and accuracy
  task automatic one_scan(input int settle, input int truth, input real noise_level, input real beta,
                          input int want_clocks, input string front = "");
    int scans_before;
    int error;
    scans_before = scans;
    @(negedge clk);
    cfg_cd_settle = 16'(settle);
    cd_true = truth;
    noise = noise_level;
    rolloff = beta;
    programmed = $urandom_range(0, 2 * CD_MAX) - CD_MAX;
    if (programmed == -CD_MAX) programmed = 0;
    clocks(READY_MAX + 40);
    @(negedge clk);
    scan_run = 1;
    while (!scan_done) @(posedge clk);
    @(negedge clk);
    scan_run = 0;
    if (scans != scans_before + 1) fail("scan not completed against the model");
    error = int'(scan_best_psnm) - truth;
    $display("S = %0d: roll-off %.2f, noise %.3f, %0d ps/nm found for %0d ps/nm%s, error %0d, fine centre %0d",
             S, beta, noise_level, scan_best_psnm, truth, front, error, center);
    if (error < 0) error = -error;
    if (noise_level > 0.0) worst_noisy = (error > worst_noisy) ? error : worst_noisy;
    else worst_quiet = (error > worst_quiet) ? error : worst_quiet;
    if (error > ACCURACY) fail($sformatf("scan chose %0d ps/nm for %0d ps/nm", scan_best_psnm, truth));
    if (want_clocks != 0 && run_clocks != want_clocks)
      fail($sformatf("scan took %0d clocks, expected %0d", run_clocks, want_clocks));
  endtask

  function automatic int random_value();
    return $urandom_range(0, 2 * CD_MAX) - CD_MAX;
  endfunction

  // magnitudes of the sweep: zero, the range end, 4,400 and 7,300 ps/nm where the range holds them,
  // and points between
  function automatic int sweep_value(int i);
    int small_build[8] = '{0, 1000, 2600, 4400, 7300, 9000, 10500, 12000};
    int large_build[8] = '{0, 700, 1600, 2600, 3500, 4400, 4800, 5000};
    return (S == 32) ? small_build[i] : large_build[i];
  endfunction

  // each value at both signs, the negative one as an inverted front end sees the positive channel value
  task automatic sweep(input int settle, input real noise_level, input real beta);
    for (int i = 0; i < 8; i++) begin
      one_scan(settle, sweep_value(i), noise_level, beta, 0);
      if (i != 0) one_scan(settle, -sweep_value(i), noise_level, beta, 0, " (inverted front end)");
    end
  endtask

  initial begin
    int duration;
    int stop_at;
    clocks(3);
    @(negedge clk);
    rst_n = 1;
    clocks(5);

    // duration at CD_SETTLE = 8 and the fastest coefficient update
    ready_fixed = READY_MIN;
    duration = CANDIDATES * (READY_MIN + 64 * 8 + 1) + 4 + DONE_DELAY;
    one_scan(8, random_value(), 0.0, 0.2, duration);
    $display("S = %0d: %0d candidates, %0d clocks at CD_SETTLE = 8 with cd_ready %0d clocks after each change", S,
             CANDIDATES, run_clocks, READY_MIN);
    ready_fixed = 0;

    // the sweep without noise at both roll-offs, and a few random values
    foreach (BETAS[b]) begin
      sweep(1, 0.0, BETAS[b]);
      one_scan(3, random_value(), 0.0, BETAS[b], 0);
    end

    // the sweep with the tone noise of the timing unit, seen at the top level
    foreach (BETAS[b]) sweep(64, NOISE, BETAS[b]);
    for (int n = 0; n < 4; n++) one_scan(64, random_value(), NOISE, BETAS[n%2], 0);

    // a scan dropped part way starts again from the first candidate
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      cfg_cd_settle = 16'd1;
      scan_run = 1;
      stop_at = $urandom_range(1, CANDIDATES * (READY_MAX + 66));
      clocks(stop_at);
      @(negedge clk);
      scan_run = 0;
      clocks($urandom_range(1, 3));
      one_scan(1, random_value(), 0.0, 0.2, 0);
    end

    $display("S = %0d: %0d scans, %0d of them on a fine candidate, largest error %0d ps/nm without noise and %0d with",
             S, scans, fallbacks, worst_quiet, worst_noisy);
    $display("S = %0d: %0d errors", S, errors);
    done = 1;
  end

endmodule
