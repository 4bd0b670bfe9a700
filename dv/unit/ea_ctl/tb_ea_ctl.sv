module tb_ea_ctl;

  localparam integer MAX_BLOCKS = 4096;
  `include "ea_bench.svh"

  // adaptation share of the loop: error 4, error transform, gradient 2, store 1
  localparam integer EA_LATENCY = 4 + (LOG2_NHALF + 2 * ((LOG2_NHALF - 1) / 2)) + 2 + 1;
  localparam integer SEED_HOLD = 63;
  localparam integer ONE = 1 << WM_FRAC;

  reg input_boost = 1'b0;

  integer blocks;
  integer next_block = 0;
  integer errors = 0;
  integer cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // the direct sets hold a half-sample delay, exp(-j pi k / N) with k signed, up to |k| = 9N/32
  function automatic bit is_seed(input logic [W_BUS_W-1:0] w);
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < NFFT; k++) begin
        int signed_bin;
        bit direct;
        real angle;
        logic signed [WM_W-1:0] re;
        logic signed [WM_W-1:0] im;
        signed_bin = (k < NFFT / 2) ? k : k - NFFT;
        angle = 3.141592653589793 * signed_bin / NFFT;
        direct = (c == 0 || c == 3) && signed_bin <= 9 * NFFT / 32 && signed_bin >= -9 * NFFT / 32;
        re = direct ? WM_W'($rtoi($floor($cos(angle) * ONE + 0.5))) : '0;
        im = direct ? WM_W'($rtoi($floor(-$sin(angle) * ONE + 0.5))) : '0;
        if (w[((c*NFFT)+k)*2*WM_W+:WM_W] != re) return 0;
        if (w[((c*NFFT)+k)*2*WM_W+WM_W+:WM_W] != im) return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit rate_zero();
    for (int i = 0; i < 8 * NFFT; i++) begin
      if (u_ea.u_coef.ea_coef_v[i] != 0) return 0;
    end
    return 1;
  endfunction

  task automatic fail(input string what);
    $display("error at cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // every bin doubled and saturated, which drives the blind error far beyond its normal range
  function automatic logic [SPEC_BUS_W-1:0] boost(input logic [SPEC_BUS_W-1:0] spec);
    logic [SPEC_BUS_W-1:0] out;
    for (int i = 0; i < 2 * NFFT; i++) begin
      logic signed [FFT_W-1:0] v;
      v = spec[FFT_W*i+:FFT_W];
      if (v > 16383) out[FFT_W*i+:FFT_W] = 16'sh7fff;
      else if (v < -16384) out[FFT_W*i+:FFT_W] = 16'sh8000;
      else out[FFT_W*i+:FFT_W] = v <<< 1;
    end
    return out;
  endfunction

  // one clock of traffic, inputs change and outputs are checked at the falling edge
  task automatic step();
    cd_valid <= 1'b1;
    cd_x <= input_boost ? boost(spec_x[next_block]) : spec_x[next_block];
    cd_y <= input_boost ? boost(spec_y[next_block]) : spec_y[next_block];
    next_block = (next_block + 1) % blocks;
    @(negedge clk);
  endtask

  // clocks from the first block until the taps first move, and the equalizer's own latency
  task automatic measure_delay(output integer delay, output integer eq_latency);
    integer start;
    start = cycle;
    eq_latency = -1;
    delay = -1;
    for (int n = 0; n < 200 && delay < 0; n++) begin
      step();
      if (eq_latency < 0 && eq_valid) eq_latency = cycle - start;
      if (!is_seed(ea_w)) delay = cycle - start;
    end
  endtask

  // after a seed the taps hold for SEED_HOLD clocks and then move on the next update
  task automatic check_seed(input string where);
    logic [3:0] gen_before;
    integer moved;
    gen_before = u_ea.ea_generation;
    seq_ea_seed <= 1'b1;
    step();
    seq_ea_seed <= 1'b0;
    if (!is_seed(ea_w)) fail({where, ": taps not seeded"});
    if (u_ea.ea_generation != gen_before + 4'd1) fail({where, ": generation did not advance"});
    if (!rate_zero()) fail({where, ": rate term not cleared"});
    step();
    if (ea_conv) fail({where, ": ea_conv high after the seed"});
    moved = -1;
    for (int n = 2; n <= SEED_HOLD + 8 && moved < 0; n++) begin
      step();
      if (!is_seed(ea_w)) moved = n;
    end
    $display("%s: generation %0d, taps moved %0d clocks after the seed", where, u_ea.ea_generation,
             moved);
    if (moved != SEED_HOLD + 1) fail({where, ": update not held for exactly the seed hold"});
  endtask

  initial begin
    string dir;
    integer fd;
    integer delay;
    integer eq_latency;
    logic [W_BUS_W-1:0] frozen;
    integer sat_pulses;
    integer etx_pulses;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/blocks.txt"}, "r");
    if ($fscanf(fd, "%d", blocks) != 1) $fatal(1, "bad blocks.txt");
    $fclose(fd);
    read_spectra(dir, blocks);

    // out of reset, traffic from the first clock
    repeat (3) @(negedge clk);
    if (!is_seed(ea_w)) fail("taps not seeded in reset");
    rst_n <= 1'b1;
    measure_delay(delay, eq_latency);
    $display("loop delay %0d clocks (equalizer %0d, adaptation %0d)", delay, eq_latency,
             EA_LATENCY);
    if (delay != eq_latency + EA_LATENCY) fail("loop delay");
    if (u_ea.ea_generation != 0) fail("generation not zero after reset");
    repeat (400) step();

    // hold freezes the taps while traffic runs
    seq_ea_mode <= EA_MODE_HOLD;
    step();
    step();
    frozen = ea_w;
    for (int n = 0; n < 200; n++) begin
      step();
      if (ea_w !== frozen) begin
        fail("taps moved in hold");
        break;
      end
    end

    // seed in hold, then adapt again
    seq_ea_mode <= EA_MODE_CMA;
    check_seed("seed in hold");
    repeat (200 + $urandom_range(0, 40)) step();

    // seed while adapting, with the rate term running
    cfg_nu <= 5'd16;
    repeat (100) step();
    if (rate_zero()) fail("rate term still zero with nu set");
    check_seed("seed in CMA");
    repeat (100) step();
    cfg_nu <= 5'd0;
    step();
    step();
    if (!rate_zero()) fail("rate term not cleared with nu at zero");

    // error transform saturation must reach ea_sat, taps held meanwhile
    seq_ea_mode <= EA_MODE_HOLD;
    cfg_fft_err <= 9'h000;
    input_boost <= 1'b1;
    sat_pulses = 0;
    etx_pulses = 0;
    for (int n = 0; n < 160; n++) begin
      if (n == 120) begin
        input_boost <= 1'b0;
        cfg_fft_err <= 9'h055;
      end
      step();
      if (ea_sat) sat_pulses++;
      if (u_ea.u_etx.u_fft_x.sat || u_ea.u_etx.u_fft_y.sat) etx_pulses++;
    end
    seq_ea_mode <= EA_MODE_CMA;
    $display("error transform saturated on %0d clocks, ea_sat pulses %0d", etx_pulses, sat_pulses);
    if (etx_pulses == 0) fail("error transform never saturated");
    if (sat_pulses < etx_pulses) fail("error transform saturation not reported on ea_sat");

    // reset in mid-traffic, traffic continues through it
    repeat ($urandom_range(10, 60)) step();
    rst_n <= 1'b0;
    step();
    if (!is_seed(ea_w)) fail("taps not seeded in reset");
    if (u_ea.ea_generation != 0) fail("generation not cleared by reset");
    if (ea_conv || ea_sat || ea_singular) fail("status high in reset");
    step();
    step();
    rst_n <= 1'b1;
    measure_delay(delay, eq_latency);
    $display("loop delay after reset %0d clocks", delay);
    if (delay != eq_latency + EA_LATENCY) fail("loop delay after reset");
    repeat (300) step();
    if (ea_singular) fail("ea_singular high");

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
