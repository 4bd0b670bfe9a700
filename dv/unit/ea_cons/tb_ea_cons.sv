module tb_ea_cons;

  `include "ea_coef_bench.svh"
  `include "ea_cons_bench.svh"

  localparam integer PASS_CLOCKS = 80;
  // the single gradient block lands after the last read and before the first difference
  localparam integer STEP_AT = 14;

  assign shift = 2'b00;

  reg [GRAD_W-1:0] load_v[0:WORDS-1];
  reg [GRAD_W-1:0] step_g[0:WORDS-1];
  integer errors = 0;

  task automatic set_grad(input reg [GRAD_W-1:0] words[0:WORDS-1]);
    for (int i = 0; i < WORDS; i++) grad[GRAD_W*i+:GRAD_W] = words[i];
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

  // set updates and W tap sets handed to the centring, counted from reset or the last pass start
  integer applies = 0;
  integer tap_sets = 0;
  logic [7:0] applied_sets = '0;

  always @(posedge clk) begin
    if (pass_start) begin
      applies      <= 0;
      tap_sets     <= 0;
      applied_sets <= '0;
    end else if (rst_n) begin
      if (apply_valid) begin
        applies <= applies + 1;
        applied_sets[apply_set] <= 1'b1;
      end
      if (taps_valid) tap_sets <= tap_sets + 1;
    end
  end

  // a pass adds each of the four W and four V sets once and passes on the four W sets
  task automatic check_pass(input string name);
    if (applies != 8 || applied_sets != 8'hff || tap_sets != 4) begin
      $display("error: %s: %0d set updates to sets %b and %0d tap sets, expected 8, all and 4",
               name, applies, applied_sets, tap_sets);
      errors++;
    end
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
    if (applies != 0 || tap_sets != 0) begin
      $display("error: %0d set updates and %0d tap sets before the first pass", applies, tap_sets);
      errors++;
    end
    dump("a_before");
    one_pass(0, 0);
    dump("a_after");
    check_pass("span 16");

    // span 8, with a gradient block while the pass is in flight
    cfg_eq_taps <= 6'd8;
    dump("b_before");
    one_pass(STEP_AT, 0);
    dump("b_after");
    check_pass("span 8");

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
