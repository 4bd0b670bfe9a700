module tb_ea_cons;

  parameter integer SYMS_PER_CLK = 8;
  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer GRAD_W = 24;
  localparam integer GEN_W = 4;
  localparam integer WORDS = 4 * NFFT * 2;
  localparam integer VEC_W = NFFT * 2 * FFT_W;
  localparam integer PASS_CLOCKS = 80;
  // the single gradient block lands after the last read and before the first difference
  localparam integer STEP_AT = 14;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [5:0] cfg_eq_taps = 6'd16;
  reg [7:0] cfg_cons_period = 8'd4;
  reg [LOG2_NFFT-1:0] cfg_fft_cons = 5'b01010;
  reg [4:0] cfg_mu = 5'd6;
  reg [4:0] cfg_nu = 5'd0;
  reg run = 1'b0;
  reg seed = 1'b0;
  reg grad_valid = 1'b0;
  reg [WORDS*GRAD_W-1:0] grad = '0;

  wire [2:0] read_set;
  wire [VEC_W-1:0] read_data;
  wire apply_valid;
  wire [2:0] apply_set;
  wire [4:0] apply_shift;
  wire [GEN_W-1:0] apply_generation;
  wire [VEC_W-1:0] apply_data;
  wire [GEN_W-1:0] generation;
  wire [4*NFFT*2*WM_W-1:0] taps;
  wire coef_sat;
  wire cons_sat;
  wire pass_start;
  wire pass_shifted;
  wire taps_valid;
  wire taps_last;
  wire [32*2*FFT_W-1:0] taps_near;
  wire signed [5:0] span_low;
  wire signed [5:0] span_high;

  always #1 clk = ~clk;

  kb_ea_coef #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .GRAD_W(GRAD_W),
      .GRAD_ALIGN(6),
      .GEN_W(GEN_W),
      .SEED_HOLD(63)
  ) u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mu(cfg_mu),
      .cfg_nu(cfg_nu),
      .freeze(1'b0),
      .seed(seed),
      .reseed(1'b0),
      .in_valid(grad_valid),
      .grad(grad),
      .read_set(read_set),
      .read_data(read_data),
      .apply_valid(apply_valid),
      .apply_set(apply_set),
      .apply_shift(apply_shift),
      .apply_generation(apply_generation),
      .apply_data(apply_data),
      .taps(taps),
      .generation(generation),
      .sat(coef_sat)
  );

  kb_ea_cons #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .GEN_W(GEN_W)
  ) u_cons (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_eq_taps(cfg_eq_taps),
      .cfg_cons_period(cfg_cons_period),
      .cfg_fft_cons(cfg_fft_cons),
      .block(1'b1),
      .run(run),
      .shift(2'b00),
      .generation(generation),
      .read_set(read_set),
      .read_data(read_data),
      .taps_valid(taps_valid),
      .taps_last(taps_last),
      .taps_near(taps_near),
      .span_low(span_low),
      .span_high(span_high),
      .apply_valid(apply_valid),
      .apply_set(apply_set),
      .apply_shift(apply_shift),
      .apply_generation(apply_generation),
      .apply_data(apply_data),
      .pass_start(pass_start),
      .pass_shifted(pass_shifted),
      .sat(cons_sat)
  );

  reg [GRAD_W-1:0] load_w[0:WORDS-1];
  reg [GRAD_W-1:0] load_v[0:WORDS-1];
  reg [GRAD_W-1:0] step_g[0:WORDS-1];
  string dir;
  integer errors = 0;
  bit any_sat = 0;

  always @(posedge clk) if (rst_n && (coef_sat || cons_sat)) any_sat <= 1;

  task automatic set_grad(input reg [GRAD_W-1:0] words[0:WORDS-1]);
    for (int i = 0; i < WORDS; i++) grad[GRAD_W*i+:GRAD_W] = words[i];
  endtask

  task automatic dump(input string name);
    integer fd;
    fd = $fopen({dir, "/", name, ".hex"}, "w");
    for (int i = 0; i < WORDS; i++) $fwrite(fd, "%06x %06x\n", u_coef.ea_coef_w[i], u_coef.ea_coef_v[i]);
    $fclose(fd);
  endtask

  // W from the seed plus one gradient, then V from a second one at a negligible step
  task automatic load();
    cfg_mu <= 5'd6;
    cfg_nu <= 5'd0;
    repeat (2) @(negedge clk);
    set_grad(load_w);
    grad_valid <= 1'b1;
    @(negedge clk);
    grad_valid <= 1'b0;
    cfg_mu <= 5'd24;
    cfg_nu <= 5'd6;
    repeat (2) @(negedge clk);
    set_grad(load_v);
    grad_valid <= 1'b1;
    @(negedge clk);
    grad_valid <= 1'b0;
    cfg_mu <= 5'd6;
    repeat (2) @(negedge clk);
  endtask

  // one pass, optionally with a gradient block or a seed at a given clock of the pass
  task automatic one_pass(input integer step_at, input integer seed_at);
    run <= 1'b1;
    while (!pass_start) @(negedge clk);
    run <= 1'b0;
    for (int n = 1; n < PASS_CLOCKS; n++) begin
      @(negedge clk);
      grad_valid <= 1'b0;
      seed <= 1'b0;
      if (n == step_at) begin
        set_grad(step_g);
        grad_valid <= 1'b1;
      end
      if (n == seed_at) seed <= 1'b1;
    end
  endtask

  function automatic bit is_seed();
    for (int i = 0; i < WORDS; i++) begin
      if (u_coef.ea_coef_v[i] != 0) return 0;
      if (u_coef.ea_coef_w[i] != u_coef.ea_coef_seed[WST_W*i+:WST_W]) return 0;
    end
    return 1;
  endfunction

  initial begin
    integer passes;
    logic [GEN_W-1:0] gen_before;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    $readmemh({dir, "/load_w.hex"}, load_w);
    $readmemh({dir, "/load_v.hex"}, load_v);
    $readmemh({dir, "/step.hex"}, step_g);
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (70) @(negedge clk);

    // plain pass at span 16
    load();
    dump("a_before");
    one_pass(0, 0);
    dump("a_after");

    // span 8, with a gradient block while the pass is in flight
    cfg_eq_taps <= 6'd8;
    dump("b_before");
    one_pass(STEP_AT, 0);
    dump("b_after");

    // restart in the middle of a pass, the stale differences must not land
    cfg_eq_taps <= 6'd32;
    load();
    gen_before = generation;
    one_pass(0, STEP_AT);
    if (generation != gen_before + 1'b1) begin
      $display("error: generation did not advance");
      errors++;
    end
    if (!is_seed()) begin
      $display("error: W or V not at the seed after a restart during the pass");
      errors++;
    end

    // restart while the pass is still reading the sets
    repeat (70) @(negedge clk);
    load();
    one_pass(0, 4);
    if (!is_seed()) begin
      $display("error: W or V not at the seed after a restart during the reads");
      errors++;
    end

    // back-to-back passes with the span switched while they run
    repeat (70) @(negedge clk);
    load();
    cfg_cons_period <= 8'd1;
    run <= 1'b1;
    passes = 0;
    for (int n = 0; n < 600; n++) begin
      @(negedge clk);
      if (pass_start) passes++;
      if (n == 217) cfg_eq_taps <= 6'd12;
      if (n == 405) cfg_eq_taps <= 6'd20;
    end
    run <= 1'b0;
    repeat (PASS_CLOCKS) @(negedge clk);
    $display("%0d back-to-back passes", passes);
    dump("c_after");

    if (any_sat) begin
      $display("error: saturation flagged");
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
