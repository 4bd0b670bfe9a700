module tb_ea_center;

  parameter integer SYMS_PER_CLK = 8;
  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer GRAD_W = 24;
  localparam integer GEN_W = 4;
  localparam integer WORDS = 4 * NFFT * 2;
  localparam integer VEC_W = NFFT * 2 * FFT_W;
  localparam integer NEAR_W = 32 * 2 * FFT_W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [5:0] cfg_eq_taps = 6'd16;
  reg [5:0] cfg_center_win = 6'd4;
  reg [4:0] cfg_mu = 5'd6;
  reg fs_lock = 1'b0;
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
  wire [NEAR_W-1:0] taps_near;
  wire signed [5:0] span_low;
  wire signed [5:0] span_high;
  wire [1:0] shift;
  wire center_fault;
  wire moments_valid;
  wire [31:0] energy;
  wire signed [35:0] weighted;
  wire [39:0] squared;
  wire [15:0] dgd;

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
      .cfg_nu(5'd0),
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
      .cfg_cons_period(8'd4),
      .cfg_fft_cons(5'b01010),
      .block(1'b1),
      .run(run),
      .shift(shift),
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
      .moments_valid(moments_valid),
      .energy(energy),
      .weighted(weighted),
      .squared(squared)
  );

  kb_ea_dgd u_dgd (
      .clk(clk),
      .rst_n(rst_n),
      .moments_valid(moments_valid),
      .energy(energy),
      .weighted(weighted),
      .squared(squared),
      .dgd(dgd)
  );

  reg [GRAD_W-1:0] load_w[0:WORDS-1];
  string dir;
  integer faults;
  integer shifts;
  integer passes;
  bit any_sat = 0;

  always @(posedge clk) if (rst_n && (coef_sat || cons_sat)) any_sat <= 1;

  always @(posedge clk) begin
    if (rst_n && center_fault) faults <= faults + 1;
    if (rst_n && pass_start) passes <= passes + 1;
    if (rst_n && pass_start && shift != 0) shifts <= shifts + 1;
  end


  task automatic dump(input string name);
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
      dump(name);
      $display("%s: %0d passes, %0d shifts, %0d window faults, dgd %0d", name, passes, shifts,
               faults, dgd);
      $fwrite(out, "%s %0d %0d %0d\n", name, shifts, faults, dgd);
    end
    $fclose(fd);
    $fclose(out);
    if (any_sat) $display("FAIL: saturation flagged");
    else $display("PASS");
    $finish;
  end

endmodule
