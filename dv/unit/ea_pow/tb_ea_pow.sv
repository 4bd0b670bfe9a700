module tb_ea_pow;

  parameter integer SYMS_PER_CLK = 32;
  `include "kb_build.vh"

  localparam integer ERR_W = 16;
  localparam integer LANE_BUS_W = S * 2 * ERR_W;
  localparam integer NUM_SYM = 2 * S;
  localparam integer SMOOTH = 6;
  localparam integer WINDOW = 512;
  localparam integer FALL_LOG2 = 4;
  localparam integer NOISE_LOG2 = 5;
  localparam integer QUIET_LOG2 = 18;
  localparam integer SETTLED_WINDOWS = 3;
  localparam integer LATE_CLOCKS = 16;
  localparam integer STEP_BLOCKS = 600;
  localparam real SWING_BLOCKS = 700.0;
  localparam real ONE = 65536.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg restart = 1'b0;
  reg [15:0] cfg_cma_conv = 16'd32768;
  reg [15:0] floor = 16'd0;
  reg in_valid = 1'b0;
  reg [LANE_BUS_W-1:0] in_x = '0;
  reg [LANE_BUS_W-1:0] in_y = '0;
  wire conv;

  always #1 clk = ~clk;

  kb_ea_pow #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .cfg_cma_conv(cfg_cma_conv),
      .floor(floor),
      .in_valid(in_valid),
      .in_x(in_x),
      .in_y(in_y),
      .conv(conv)
  );

  int errors = 0;
  real swing = 0.0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // reference rule, block by block
  longint ref_acc;
  longint ref_sum;
  longint ref_low;
  longint ref_last;
  int ref_blocks;
  int ref_run;
  bit ref_conv;

  function automatic longint ref_level();
    return ref_acc >>> SMOOTH;
  endfunction

  task automatic ref_restart();
    ref_acc = 64'd65536 <<< SMOOTH;
    ref_sum = 0;
    ref_low = -1;
    ref_last = -1;
    ref_blocks = 0;
    ref_run = 0;
    ref_conv = 0;
  endtask

  task automatic ref_block(longint mean);
    longint fall;
    longint trend;
    longint bound;
    bit quiet;
    ref_acc = ref_acc + mean - ref_level();
    ref_sum += mean;
    ref_blocks++;
    if (ref_blocks % WINDOW == 0) begin
      ref_last = ref_sum;
      ref_sum = 0;
      if (ref_low < 0) begin
        ref_low = ref_last;
      end else begin
        fall = ref_low - ref_last;
        trend = ref_low - longint'(floor) * WINDOW;
        trend = (trend < 0) ? 0 : trend >>> FALL_LOG2;
        bound = (ref_low >>> NOISE_LOG2) > trend ? ref_low >>> NOISE_LOG2 : trend;
        quiet = ref_last - longint'(floor) * WINDOW < (64'd1 << QUIET_LOG2);
        if (ref_run < SETTLED_WINDOWS) ref_run = (fall > bound && !quiet) ? 0 : ref_run + 1;
        if (ref_last < ref_low) ref_low = ref_last;
      end
    end
    ref_conv = (ref_run == SETTLED_WINDOWS) && (ref_level() < cfg_cma_conv + floor);
  endtask

  // gaussian error of the given power, in 12-bit words with 8 fraction bits
  function automatic int gauss(real sigma);
    real u1;
    real u2;
    real value;
    u1 = (real'($urandom_range(32'hFFFF_FFFE, 0)) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    value = sigma * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2) * 256.0;
    if (value > 2047.0) value = 2047.0;
    if (value < -2048.0) value = -2048.0;
    return $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
  endfunction

  // one block of errors at a mean power, with a random gap before it
  longint first_conv_ref;
  longint first_conv_dut;
  longint block_cycle;

  task automatic drive_block(real power);
    int re;
    int im;
    longint sum;
    real sigma;
    sigma = $sqrt(power / 2.0);
    sum = 0;
    @(negedge clk);
    if ($urandom_range(7, 0) == 0) begin
      in_valid = 1'b0;
      @(negedge clk);
    end
    for (int k = 0; k < NUM_SYM; k++) begin
      re = gauss(sigma);
      im = gauss(sigma);
      sum += re * re + im * im;
      if (k < S) begin
        in_x[2*ERR_W*k+:ERR_W] = 16'(re * 8);
        in_x[2*ERR_W*k+ERR_W+:ERR_W] = 16'(im * 8);
      end else begin
        in_y[2*ERR_W*(k-S)+:ERR_W] = 16'(re * 8);
        in_y[2*ERR_W*(k-S)+ERR_W+:ERR_W] = 16'(im * 8);
      end
    end
    in_valid = 1'b1;
    ref_block(sum >>> (LOG2_S + 1));
    if (ref_conv && first_conv_ref < 0) first_conv_ref = cycle;
  endtask

  always @(posedge clk) begin
    if (rst_n && conv && first_conv_dut < 0) first_conv_dut = cycle;
  end

  // runs one trace and compares the first clock of conv with the reference
  task automatic run_trace(string name, int blocks, real start, real final_level, real tau,
                           real slope, real step, bit expect_conv);
    real power;
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    if (conv) begin
      errors++;
      $display("%s: conv high in the clock after the restart", name);
    end
    ref_restart();
    first_conv_ref = -1;
    first_conv_dut = -1;
    block_cycle = cycle;
    for (int b = 0; b < blocks; b++) begin
      power = final_level + (start - final_level) * $exp(-real'(b) / tau) - slope * real'(b);
      if (b >= blocks - STEP_BLOCKS) power = power + step;
      power = power * (1.0 + swing * $sin(6.283185307179586 * real'(b) / SWING_BLOCKS));
      drive_block(power);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (LATE_CLOCKS) @(posedge clk);

    if (expect_conv != (first_conv_ref >= 0)) begin
      errors++;
      $display("%s: reference conv %0b, expected %0b", name, first_conv_ref >= 0, expect_conv);
    end
    if ((first_conv_ref < 0) != (first_conv_dut < 0) ||
        (first_conv_dut >= 0 &&
         (first_conv_dut < first_conv_ref || first_conv_dut > first_conv_ref + LATE_CLOCKS))) begin
      errors++;
      $display("%s: conv first high at clock %0d, reference %0d", name,
               first_conv_dut - block_cycle, first_conv_ref - block_cycle);
    end
    if (conv != ref_conv) begin
      errors++;
      $display("%s: conv %0b at the end, reference %0b", name, conv, ref_conv);
    end
    $display("%s: level %.4f, conv after %0d clocks (reference %0d)", name, real'(ref_level()) / ONE,
             first_conv_dut < 0 ? -1 : first_conv_dut - block_cycle,
             first_conv_ref < 0 ? -1 : first_conv_ref - block_cycle);
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    if (conv) begin
      errors++;
      $display("conv high out of reset");
    end

    // settles at the QPSK level at 9 dB
    run_trace("settles", 3500, 0.7, 0.28, 300.0, 0.0, 0.0, 1'b1);

    // settled, then a step up that stays below the ceiling keeps the flag
    run_trace("step below ceiling", 4000, 0.7, 0.28, 200.0, 0.0, 0.15, 1'b1);

    // settled, then a step above the ceiling drops it
    run_trace("step above ceiling", 4000, 0.7, 0.28, 200.0, 0.0, 0.4, 1'b1);

    // keeps falling by about 9% of the level per window
    run_trace("falls slowly", 3000, 0.45, 0.45, 1.0, 0.00014, 0.0, 1'b0);

    // a noiseless cost that falls by a constant ratio until it is close to 0
    run_trace("noiseless fall", 3500, 0.05, 0.0, 500.0, 0.0, 0.0, 1'b1);

    // settled, but above the ceiling
    run_trace("above ceiling", 3000, 0.8, 0.6, 200.0, 0.0, 0.0, 1'b0);

    // the same level is below the ceiling with the 16QAM floor added
    floor = 16'd14261;
    run_trace("16QAM floor", 3000, 0.8, 0.6, 200.0, 0.0, 0.0, 1'b1);

    // falls by less than 1/8 of the whole level per window, but by more than 1/8 of the part above
    // the 16QAM floor
    run_trace("16QAM falls slowly", 2400, 0.4, 0.4, 1.0, 0.00007, 0.0, 1'b0);
    // settled just above the 16QAM floor, where the noise of the whole sum is larger than the
    // part above the floor
    run_trace("16QAM near floor", 2800, 0.26, 0.23, 100.0, 0.0, 0.0, 1'b1);
    floor = 16'd0;

    // swings by 20% as under a turning SOP, but makes no new low
    swing = 0.2;
    run_trace("swings", 4000, 0.7, 0.3, 200.0, 0.0, 0.0, 1'b1);
    swing = 0.0;

    // a restart in the middle of a settled run
    run_trace("before restart", 3200, 0.7, 0.28, 100.0, 0.0, 0.0, 1'b1);
    run_trace("after restart", 1500, 0.7, 0.28, 100.0, 0.0, 0.0, 1'b0);

    // a restart at a steady level must not count the first window against the one before it
    run_trace("steady over restart", 2600, 0.28, 0.28, 1.0, 0.0, 0.0, 1'b1);

    if (errors == 0) $display("PASS tb_ea_pow");
    else $display("FAIL tb_ea_pow, %0d errors", errors);
    $finish;
  end

endmodule
