  // S comes from the including testbench
  localparam int N = 4 * S;
  localparam int SPC = 2 * S;
  localparam int SAMP_BUS = 2 * 12 * SPC;
  localparam int SPEC_BUS = 2 * 16 * N;
  localparam int MAXS = 8;
  localparam int MAXB = 64;
  localparam int MAXNB = 64;
  // clocks from the farrow delay register to cd_x: farrow 5 plus the kb_cd latency of 15
  // (19 at the large build), and 8 more for the conditioner ahead of the farrow
  localparam int FARROW_DELAY = S == 128 ? 24 : 20;
  localparam int CLOCK_DELAY = FARROW_DELAY + 8;
  localparam int HIST = 64;
  localparam int RUN_CLOCKS = 24000;
  localparam int MEASURE = 4000;
  localparam int OFF_CLOCKS = 200;
  localparam real LAG = 64.0;
  localparam logic [15:0] TONE_MIN = 16'd256;
  // the outer loop shifts by log2(S / 32) more, and w_i carries as many more fraction bits
  localparam int SYN_SHIFT = S == 128 ? 2 : 0;
  localparam int WI_FRAC = 16 + SYN_SHIFT;

  // loop gains, the register defaults unless a test changes them
  logic [4:0] tr_kp = 5'd2;
  logic [4:0] tr_ki = 5'd24;
  logic [4:0] syn_kp = 5'd2;
  logic [4:0] syn_ki = 5'd3;
  // acquisition gains, the TR_ACQ reset values
  logic acq_en = 1'b1;
  logic [4:0] tr_kp_acq = 5'd1;
  logic [4:0] syn_kp_acq = 5'd1;
  logic [4:0] syn_ki_acq = 5'd4;

  logic clk = 0;
  logic rst_n = 0;
  logic seq_tr_en = 0;
  logic ic_valid = 0;
  logic [SAMP_BUS-1:0] ic_x = '0, ic_y = '0;
  logic tr_valid;
  logic [SAMP_BUS-1:0] tr_x, tr_y;
  logic cd_valid = 0;
  logic [SPEC_BUS-1:0] cd_x, cd_y;
  logic [15:0] tr_tone;
  logic tr_lock;
  logic signed [15:0] tr_farrow_mu;
  logic tr_farrow_sat;
  logic signed [23:0] synth_word;
  logic synth_valid;

  always #1.3 clk = ~clk;

  kb_tr #(
      .SYMS_PER_CLK(S)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_tr_en(seq_tr_en),
      .cfg_tr_kp(tr_kp),
      .cfg_tr_ki(tr_ki),
      .cfg_syn_kp(syn_kp),
      .cfg_syn_ki(syn_ki),
      .cfg_tr_acq_en(acq_en),
      .cfg_tr_kp_acq(tr_kp_acq),
      .cfg_syn_kp_acq(syn_kp_acq),
      .cfg_syn_ki_acq(syn_ki_acq),
      .cfg_tone_min(TONE_MIN),
      .ic_valid(ic_valid),
      .ic_x(ic_x),
      .ic_y(ic_y),
      .tr_valid(tr_valid),
      .tr_x(tr_x),
      .tr_y(tr_y),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .tr_tone(tr_tone),
      .tr_lock(tr_lock),
      .tr_farrow_mu(tr_farrow_mu),
      .tr_farrow_sat(tr_farrow_sat),
      .synth_word(synth_word),
      .synth_valid(synth_valid)
  );

  real base_re [MAXS] [MAXB][2][N];
  real base_im [MAXS] [MAXB][2][N];
  real noise_re[MAXS][MAXNB][2][N];
  real noise_im[MAXS][MAXNB][2][N];
  int  scen_ppm[MAXS];
  real scen_dgd[MAXS];
  int nscen, nblocks;
  int nnoise = 0;
  int errors = 0;
  string vecdir;

  // plant: synthesizer lag, clock phase, pipeline delays
  real eps = 0.0;
  real freq = 0.0;
  real phase = 0.0;
  real phase_hist[HIST];
  int mu_hist[HIST];
  int extra = 0;
  int scen = 0;
  int cycle = 0;
  bit plant_on = 0;
  bit silent = 0;
  bit noise_alone = 0;
  real noise_gain = 1.0;
  int sat_pulses = 0;
  int late_sat = 0;

  task automatic fail(string what);
    errors++;
    $display("FAIL scenario %0d: %s", scen, what);
  endtask

  // integrators against the model arithmetic on every block, with the acquisition gains from the
  // enable to the first lock and the dropped proportional term moved into w_i at the switch
  bit acq_done = 0;
  bit kp_seen = 0;
  int kp_last = 0;
  bit step_due = 0;
  longint tau_expected, wi_expected;
  int switches = 0;
  int step_errors = 0;

  function automatic longint clamp(longint value, longint low, longint high);
    return value < low ? low : value > high ? high : value;
  endfunction

  always @(posedge clk) begin : integrator_check
    bit acquiring;
    int kp, syn_kp_now, syn_ki_now;
    longint t, move;
    if (step_due && rst_n) begin
      if (longint'(u_dut.u_loop.loop_tau) != tau_expected || longint'(u_dut.u_loop.loop_wi) != wi_expected) begin
        step_errors++;
        if (step_errors <= 4)
          $display("integrators at clock %0d: t %0d w_i %0d, expected %0d %0d", cycle, u_dut.u_loop.loop_tau,
                   u_dut.u_loop.loop_wi, tau_expected, wi_expected);
      end
    end
    step_due = 0;
    acquiring = acq_en && seq_tr_en && !acq_done && !tr_lock;
    kp = acquiring ? tr_kp_acq : tr_kp;
    syn_kp_now = acquiring ? syn_kp_acq : syn_kp;
    syn_ki_now = acquiring ? syn_ki_acq : syn_ki;
    if (rst_n && seq_tr_en && u_dut.tr_det_valid) begin
      t = u_dut.u_loop.loop_tau;
      tau_expected = clamp(t + (longint'(u_dut.tr_det_err) >>> kp), -(64'sd1 <<< 21), 64'sd1 <<< 21);
      move = 0;
      if (acq_en && kp_seen && kp_last != syn_kp_now) begin
        move = ((t >>> (kp_last + 2 + SYN_SHIFT)) - (t >>> (syn_kp_now + 2 + SYN_SHIFT))) <<< WI_FRAC;
        switches++;
      end
      wi_expected = clamp(longint'(u_dut.u_loop.loop_wi) + ((t <<< WI_FRAC) >>> (syn_ki_now + 12 + SYN_SHIFT)) + move,
                          -(64'sd1 <<< (23 + WI_FRAC)), (64'sd1 <<< (23 + WI_FRAC)) - 1);
      step_due = 1;
      kp_last  = syn_kp_now;
      kp_seen  = 1;
    end
    if (!rst_n || !seq_tr_en) begin
      acq_done = 0;
      kp_seen  = 0;
    end else if (tr_lock) begin
      acq_done = 1;
    end
  end

  always @(posedge clk) begin
    if (plant_on) begin
      real psi, step_re, step_im, rot_re, rot_im, t;
      int b, n;
      cycle++;
      freq = freq + (real'(synth_word) - freq) / LAG;
      phase = phase + SPC * (eps + freq * 2.0 ** -32);
      phase_hist[cycle%HIST] = phase;
      mu_hist[cycle%HIST] = tr_farrow_mu;
      psi = phase_hist[(cycle-CLOCK_DELAY-extra+HIST)%HIST]
          + real'(mu_hist[(cycle-FARROW_DELAY-extra+HIST)%HIST]) / 16384.0;
      b = cycle % nblocks;
      n = nnoise > 0 ? cycle % nnoise : 0;
      // bin k of frequency f_k turns by -2 pi f_k psi
      step_re = $cos(-2.0 * 3.14159265358979 * psi / N);
      step_im = $sin(-2.0 * 3.14159265358979 * psi / N);
      for (int half = 0; half < 2; half++) begin
        rot_re = half ? $cos(2.0 * 3.14159265358979 * psi / 2.0) : 1.0;
        rot_im = half ? $sin(2.0 * 3.14159265358979 * psi / 2.0) : 0.0;
        for (int k = half * N / 2; k < (half + 1) * N / 2; k++) begin
          for (int p = 0; p < 2; p++) begin
            real vr, vi;
            vr = base_re[scen][b][p][k] * rot_re - base_im[scen][b][p][k] * rot_im;
            vi = base_re[scen][b][p][k] * rot_im + base_im[scen][b][p][k] * rot_re;
            if (nnoise > 0) begin
              vr += noise_re[scen][n][p][k];
              vi += noise_im[scen][n][p][k];
            end
            if (noise_alone) begin
              vr = noise_gain * noise_re[scen][n][p][k];
              vi = noise_gain * noise_im[scen][n][p][k];
            end
            if (silent) begin
              vr = 0.0;
              vi = 0.0;
            end
            if (p == 0) begin
              cd_x[32*k+:16] <= 16'($rtoi(vr < 0 ? vr - 0.5 : vr + 0.5));
              cd_x[32*k+16+:16] <= 16'($rtoi(vi < 0 ? vi - 0.5 : vi + 0.5));
            end else begin
              cd_y[32*k+:16] <= 16'($rtoi(vr < 0 ? vr - 0.5 : vr + 0.5));
              cd_y[32*k+16+:16] <= 16'($rtoi(vi < 0 ? vi - 0.5 : vi + 0.5));
            end
          end
          t = rot_re * step_re - rot_im * step_im;
          rot_im = rot_re * step_im + rot_im * step_re;
          rot_re = t;
        end
      end
      cd_valid <= 1;
      ic_valid <= 1;
    end else begin
      cd_valid <= 0;
      ic_valid <= 0;
    end
  end

  // spectra.txt holds the signal blocks of a scenario, then its noise blocks if any
  task automatic read_signal(int fd, int s);
    for (int b = 0; b < nblocks; b++)
    for (int p = 0; p < 2; p++)
    for (int k = 0; k < N; k++)
    void'($fscanf(fd, "%f %f", base_re[s][b][p][k], base_im[s][b][p][k]));
  endtask

  task automatic read_noise(int fd, int s);
    for (int b = 0; b < nnoise; b++)
    for (int p = 0; p < 2; p++)
    for (int k = 0; k < N; k++)
    void'($fscanf(fd, "%f %f", noise_re[s][b][p][k], noise_im[s][b][p][k]));
  endtask

  // reset in the middle of the previous run's traffic, which keeps flowing
  task automatic restart();
    @(posedge clk);
    rst_n <= 0;
    seq_tr_en <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
  endtask

  task automatic run_scenario(string setup, bit check_late_sat);
    real target, w_sum, mu_sum, mu_abs;
    int lock_clocks, valid_gap, last_valid, lock_at;
    bit lock_seen;
    eps   = scen_ppm[scen] * 1.0e-6;
    freq  = 0.0;
    phase = 0.37;
    foreach (phase_hist[i]) phase_hist[i] = phase;
    foreach (mu_hist[i]) mu_hist[i] = 0;
    cycle = 0;
    plant_on = 1;
    switches = 0;
    step_errors = 0;

    // loop off: word held at zero, no strobe, no lock, and no limit pulse at the nominal level
    repeat (OFF_CLOCKS) begin
      @(posedge clk);
      if (synth_word !== 0 || synth_valid || tr_lock || tr_farrow_mu !== 0 || tr_farrow_sat !== 0)
        fail("activity while seq_tr_en is low");
    end

    seq_tr_en <= 1;
    w_sum = 0;
    mu_sum = 0;
    mu_abs = 0;
    lock_clocks = 0;
    lock_seen = 0;
    lock_at = -1;
    last_valid = -1;
    valid_gap = 0;
    sat_pulses = 0;
    late_sat = 0;
    for (int c = 0; c < RUN_CLOCKS; c++) begin
      @(posedge clk);
      if (synth_valid) begin
        if (last_valid >= 0 && c - last_valid != 16) valid_gap++;
        last_valid = c;
      end
      if (tr_farrow_sat) sat_pulses++;
      if (tr_lock && !lock_seen) begin
        lock_seen = 1;
        lock_at   = c;
      end
      if (c >= RUN_CLOCKS - MEASURE) begin
        w_sum += real'(synth_word);
        mu_sum += real'(tr_farrow_mu);
        mu_abs += (tr_farrow_mu < 0) ? -real'(tr_farrow_mu) : real'(tr_farrow_mu);
        if (tr_lock) lock_clocks++;
        if (tr_farrow_sat) late_sat++;
      end
    end
    target = -eps * 2.0 ** 32;
    w_sum /= MEASURE;
    mu_sum /= MEASURE * 16384.0;
    mu_abs /= MEASURE * 16384.0;
    $display(
        "scenario %0d: %s: synth %.0f (target %.0f), farrow mean %.4f |%.4f| samples, tone %0d, lock from clock %0d, locked %0d of %0d, %0d delay limit pulses, %0d gain switches",
        scen, setup, w_sum, target, mu_sum, mu_abs, tr_tone, lock_at, lock_clocks, MEASURE, sat_pulses, switches);
    if (step_errors != 0) fail($sformatf("%0d blocks with integrators off the model arithmetic", step_errors));
    if (acq_en && syn_kp_acq != syn_kp && switches != 1) fail("not one gain switch at the timing lock");
    if ((w_sum - target) > 0.01 * (target < 0 ? -target : target) + 1000.0 || (target - w_sum) > 0.01 * (target < 0 ? -target : target) + 1000.0)
      fail("synthesizer word did not settle on the clock offset");
    if (mu_abs > 0.05) fail("farrow delay did not return to the centre");
    if (lock_clocks < MEASURE) fail("timing lock not held at the end");
    if (check_late_sat && late_sat != 0) fail("delay limit or saturation after acquisition");
    if (valid_gap != 0) fail("synth_valid not periodic");
    if (tr_tone < TONE_MIN) fail("tone below its minimum");
  endtask

  // loss of signal: the tone falls below its minimum and lock drops
  task automatic lose_signal();
    int lost_at;
    scen = nscen - 1;
    silent = 1;
    lost_at = -1;
    for (int c = 0; c < 400; c++) begin
      @(posedge clk);
      if (lost_at < 0 && tr_tone < TONE_MIN && !tr_lock) lost_at = c;
    end
    $display("loss of signal: tone %0d and lock %0d after 400 clocks, lost from clock %0d", tr_tone, tr_lock, lost_at);
    if (lost_at < 0 || lost_at > 200) fail("tone or lock not lost on a silent input");
  endtask
