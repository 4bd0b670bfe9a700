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
  localparam int TURN_DELAY = 6;

  // Accuracy of the control chapter: C/16 without tone noise and at CD_SETTLE = 1000, and the largest
  // error at CD_SETTLE = 64 and 8, with the tone noise (one standard deviation) seen at the top level.
  localparam int ACCURACY = COARSE / 16;
  localparam int ACCURACY_64 = (S == 32) ? 300 : 20;
  localparam int ACCURACY_8 = (S == 32) ? 1600 : 100;
  localparam real NOISE = 0.2;

  // block loss term of the control chapter, in 1/256 of log2
  localparam longint LOSS_LINEAR = (S == 32) ? 945 : 3601;
  localparam longint LOSS_SQUARE = (S == 32) ? 39 : 869;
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

  // Tone against residual dispersion: the half-sine band-edge product, weighted across the band by
  // a receiver filter when filter_edge is nonzero, with the block loss on the signal and a noise
  // floor that the compensation leaves alone. The average is garbage while cd_ready is low and for
  // 32 clocks after it rises.
  real rolloff = 0.2;
  real wander = 0.0;
  real floor_level = 0.0;
  real loss_scale = 1.0;
  real filter_edge = 0.0;
  int tone_psnm = 0;
  int tone_truth = 0;
  real tone_mean = -1.0;

  // Loss of the tone of the signal (log2) against the compensated dispersion, in steps of
  // 1,000 ps/nm at the small build and 250 ps/nm at the large build, from dv/py/scan_tone_loss.py.
  // The tables reach past the last fine candidate at the range ends.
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

  function automatic real band_of(real u);
    real x;
    real w;
    real re;
    real im;
    real total;
    re = 0.0;
    im = 0.0;
    total = 0.0;
    for (int i = 0; i < 64; i++) begin
      x = (real'(i) + 0.5) / 64.0;
      w = $sin(3.14159265 * x);
      if (filter_edge > 0.0) w = w * $exp(-((x - 0.5) / filter_edge) * ((x - 0.5) / filter_edge));
      re += w * $cos(6.2831853 * u * x);
      im += w * $sin(6.2831853 * u * x);
      total += w;
    end
    return (re * re + im * im) / (total * total);
  endfunction

  function automatic real mean_of(int c, int d);
    real u;
    u = real'(c - d) * 1.21e-3 * rolloff * RATE_SQUARED;
    return band_of(u) * $pow(2.0, loss_scale * loss_of(c)) + floor_level;
  endfunction

  function automatic int tone_of(int c, int d);
    real g;
    if (tone_mean < 0.0 || c != tone_psnm || d != tone_truth) begin
      tone_mean = mean_of(c, d);
      tone_psnm = c;
      tone_truth = d;
    end
    g = tone_mean * (1.0 + wander);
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
  longint floor_sum = 0;
  longint prev_level = 0;
  longint minus_level = 0;
  longint plus_level = 0;
  bit minus_valid = 0;
  bit plus_valid = 0;
  bit plus_pending = 0;
  int centre_step = 0;
  bit ended = 0;
  int turning = 0;
  int done_in = 0;
  int run_clocks = 0;
  int scans = 0;
  int fallbacks = 0;
  int worst_quiet = 0;
  int worst_64 = 0;
  int worst_8 = 0;
  real square_quiet = 0.0;
  real square_64 = 0.0;
  real square_8 = 0.0;
  int count_quiet = 0;
  int count_64 = 0;
  int count_8 = 0;
  int worst_1000 = 0;
  real square_1000 = 0.0;
  int count_1000 = 0;
  int misses = 0;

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

  // Centre of the fine pass: the vertex of the coarse parabola through the best candidate and its
  // neighbours, rounded to a fine step and limited to two, when neither neighbour is an end
  // candidate. The fine window may pass the range end.
  function automatic void model_centre();
    longint diff;
    longint curve;
    diff = plus_level - minus_level;
    curve = 2 * best_level - minus_level - plus_level;
    if (diff < 0) diff = -diff;
    if (!minus_valid || !plus_valid || 4 * diff <= curve) centre_step = 0;
    else if (4 * diff <= 3 * curve) centre_step = 1;
    else centre_step = 2;
    if (minus_level > plus_level) centre_step = -centre_step;
  endfunction

  function automatic void model_fine();
    center = best_psnm + centre_step * FINE;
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

  // fine sums with the smallest coarse sum taken off
  function automatic longint above_floor(longint value);
    return (value > floor_sum) ? value - floor_sum : 0;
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
        longint level;
        last = index == cands.size() - 1;
        if (scan_next !== !last) fail("scan_next wrong at a sample");
        if (pass == 0 && (index == 0 || window_sum < floor_sum)) floor_sum = window_sum;
        sums.push_back(pass == 0 ? window_sum : above_floor(window_sum));
        level = level_of(sums[index], cands[index]);
        if (index == 0 || level > best_level) begin
          if (pass == 0) begin
            minus_level = prev_level;
            minus_valid = index >= 2;
            plus_valid = 0;
            plus_pending = 1;
          end
          best_level = level;
          best_tone = int'(tr_tone);
          best_psnm = cands[index];
        end else if (pass == 0 && plus_pending) begin
          plus_level = level;
          plus_valid = !last;
          plus_pending = 0;
        end
        prev_level = level;
        high_run = 0;
        window_sum = 0;
        if (!last) index++;
        else if (pass == 0) begin
          turning = TURN_DELAY;
          model_centre();
        end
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

  // a link of the stated kind: noise floor a twentieth to a quarter of the peak, block loss within
  // 5% of the loss script, and half of the links with a receiver filter across the band
  task automatic draw_link();
    floor_level = 0.05 + 0.2 * real'($urandom_range(0, 1000)) / 1000.0;
    loss_scale = 0.95 + 0.1 * real'($urandom_range(0, 1000)) / 1000.0;
    filter_edge = ($urandom_range(0, 1) == 0) ? 0.0 : 0.4 + 0.6 * real'($urandom_range(0, 1000)) / 1000.0;
    tone_mean = -1.0;
  endtask

  // one scan from start to done, with its duration and accuracy
  task automatic one_scan(input int settle, input int truth, input real noise_level, input real beta,
                          input int want_clocks, input string front = "");
    int scans_before;
    int error;
    int bound;
    scans_before = scans;
    @(negedge clk);
    draw_link();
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
    $display("S = %0d: roll-off %.2f, noise %.3f, CD_SETTLE %0d, floor %.2f, loss %.2f, filter %.2f, %0d ps/nm found for %0d ps/nm%s, error %0d, fine centre %0d",
             S, beta, noise_level, settle, floor_level, loss_scale, filter_edge, scan_best_psnm, truth, front, error,
             center);
    if (error < 0) error = -error;
    if (noise_level == 0.0) begin
      bound = ACCURACY;
      worst_quiet = (error > worst_quiet) ? error : worst_quiet;
      square_quiet += real'(error) * real'(error);
      count_quiet++;
    end else if (settle >= 1000) begin
      bound = ACCURACY;
      worst_1000 = (error > worst_1000) ? error : worst_1000;
      square_1000 += real'(error) * real'(error);
      count_1000++;
    end else if (settle >= 64) begin
      bound = ACCURACY_64;
      worst_64 = (error > worst_64) ? error : worst_64;
      square_64 += real'(error) * real'(error);
      count_64++;
    end else begin
      bound = ACCURACY_8;
      worst_8 = (error > worst_8) ? error : worst_8;
      square_8 += real'(error) * real'(error);
      count_8++;
    end
    if (error > bound) begin
      misses++;
      fail($sformatf("scan chose %0d ps/nm for %0d ps/nm, %0d off against %0d", scan_best_psnm, truth, error, bound));
    end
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
    duration = CANDIDATES * (READY_MIN + 64 * 8 + 1) + TURN_DELAY + DONE_DELAY;
    one_scan(8, random_value(), 0.0, 0.2, duration);
    $display("S = %0d: %0d candidates, %0d clocks at CD_SETTLE = 8 with cd_ready %0d clocks after each change", S,
             CANDIDATES, run_clocks, READY_MIN);
    ready_fixed = 0;

    // the sweep without noise at both roll-offs, and a few random values
    foreach (BETAS[b]) begin
      sweep(1, 0.0, BETAS[b]);
      one_scan(3, random_value(), 0.0, BETAS[b], 0);
    end

    // the sweep with the tone noise of the timing unit, seen at the top level, at CD_SETTLE = 64
    // and at the reset value of 8
    foreach (BETAS[b]) sweep(64, NOISE, BETAS[b]);
    for (int n = 0; n < 4; n++) one_scan(64, random_value(), NOISE, BETAS[n%2], 0);
    sweep(8, NOISE, 0.1);
    for (int n = 0; n < 4; n++) one_scan(8, random_value(), NOISE, BETAS[n%2], 0);
    for (int n = 0; n < 4; n++) one_scan(1000, random_value(), NOISE, BETAS[n%2], 0);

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

    $display("S = %0d: %0d scans, %0d of them on a fine candidate, %0d outside their bound", S, scans, fallbacks,
             misses);
    $display("S = %0d: without noise largest error %0d ps/nm, rms %.0f over %0d scans", S, worst_quiet,
             $sqrt(square_quiet / real'(count_quiet)), count_quiet);
    $display("S = %0d: CD_SETTLE = 64 largest error %0d ps/nm, rms %.0f over %0d scans", S, worst_64,
             $sqrt(square_64 / real'(count_64)), count_64);
    $display("S = %0d: CD_SETTLE = 8 largest error %0d ps/nm, rms %.0f over %0d scans", S, worst_8,
             $sqrt(square_8 / real'(count_8)), count_8);
    $display("S = %0d: CD_SETTLE = 1000 largest error %0d ps/nm, rms %.0f over %0d scans", S, worst_1000,
             $sqrt(square_1000 / real'(count_1000)), count_1000);
    $display("S = %0d: %0d errors", S, errors);
    done = 1;
  end

endmodule
