module tb_ea_center;

  `include "ea_coef_bench.svh"
  `include "ea_cons_bench.svh"

  reg [5:0] cfg_center_win = 6'd4;
  reg fs_lock = 1'b0;

  wire center_fault;

  kb_ea_center u_center (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_center_win(cfg_center_win),
      .fs_lock(fs_lock),
      .pass_start(pass_start),
      .pass_shifted(pass_shifted),
      .stale(seed),
      .taps_valid(taps_valid),
      .taps_last(taps_last),
      .taps_near(taps_near),
      .span_low(span_low),
      .span_high(span_high),
      .shift(shift),
      .center_fault(center_fault),
      .moments_valid()
  );

  integer faults;
  integer shifts;
  integer passes;

  always @(posedge clk) begin
    if (rst_n && center_fault) faults <= faults + 1;
    if (rst_n && pass_start) passes <= passes + 1;
    if (rst_n && pass_start && shift != 0) shifts <= shifts + 1;
  end


  task automatic dump_w(input string name);
    integer fd;
    fd = $fopen({dir, "/after_", name, ".hex"}, "w");
    for (int i = 0; i < WORDS; i++) $fwrite(fd, "%06x\n", u_coef.ea_coef_w[i]);
    $fclose(fd);
  endtask

  // seed, then one gradient block from the identity to the case's taps
  task automatic load(input string name);
    seed <= 1'b1;
    @(negedge clk);
    seed <= 1'b0;
    repeat (70) @(negedge clk);
    $readmemh({dir, "/load_", name, ".hex"}, load_w);
    for (int i = 0; i < WORDS; i++) grad[GRAD_W*i+:GRAD_W] = load_w[i];
    grad_valid <= 1'b1;
    @(negedge clk);
    grad_valid <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    integer fd;
    integer out;
    string name;
    integer span;
    real centre;
    real spread;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (4) @(negedge clk);

    fd = $fopen({dir, "/cases.txt"}, "r");
    out = $fopen({dir, "/results.txt"}, "w");
    while ($fscanf(fd, "%s %d %f %f", name, span, centre, spread) == 4) begin
      cfg_eq_taps <= span[5:0];
      fs_lock <= (name != "edge" && name != "late");
      load(name);
      faults = 0;
      shifts = 0;
      passes = 0;
      run <= 1'b1;
      // the lock rises between the first centring decision and the pass that would apply it
      if (name == "late") begin
        while (u_center.ea_center_shift == 2'b00) @(negedge clk);
        fs_lock <= 1'b1;
      end
      while (passes < 16) @(negedge clk);
      run <= 1'b0;
      repeat (120) @(negedge clk);
      dump_w(name);
      $display("%s: %0d passes, %0d shifts, %0d window faults", name, passes, shifts, faults);
      $fwrite(out, "%s %0d %0d\n", name, shifts, faults);
    end
    $fclose(fd);
    $fclose(out);
    if (any_sat) $display("FAIL: saturation flagged");
    else $display("PASS");
    $finish;
  end

endmodule
