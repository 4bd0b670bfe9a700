module tb_ea_sing;

  parameter integer SYMS_PER_CLK = 8;
  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer GRAD_W = 24;
  localparam integer GEN_W = 4;
  localparam integer WORDS = 4 * NFFT * 2;
  localparam integer VEC_W = NFFT * 2 * FFT_W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [4:0] cfg_mu = 5'd6;
  reg [4:0] cfg_nu = 5'd0;
  reg seed = 1'b0;
  reg check = 1'b0;
  reg grad_valid = 1'b0;
  reg [WORDS*GRAD_W-1:0] grad = '0;
  wire singular;
  wire [VEC_W-1:0] read_data;
  wire [GEN_W-1:0] generation;
  wire [4*NFFT*2*WM_W-1:0] taps;
  wire coef_sat;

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
      .reseed(singular),
      .in_valid(grad_valid),
      .grad(grad),
      .read_set(3'd0),
      .read_data(read_data),
      .apply_valid(1'b0),
      .apply_set(3'd0),
      .apply_shift(5'd0),
      .apply_generation('0),
      .apply_data('0),
      .taps(taps),
      .generation(generation),
      .sat(coef_sat)
  );

  kb_ea_sing #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_sing (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sing_thresh(8'd32),
      .check(check),
      .taps(taps),
      .singular(singular)
  );

  reg [GRAD_W-1:0] load_w[0:WORDS-1];
  string dir;
  integer pulses;

  always @(posedge clk) if (rst_n && singular) pulses <= pulses + 1;

  task automatic dump(input string name);
    integer fd;
    fd = $fopen({dir, "/", name, ".hex"}, "w");
    for (int i = 0; i < WORDS; i++) $fwrite(fd, "%06x %06x\n", u_coef.ea_coef_w[i], u_coef.ea_coef_v[i]);
    $fclose(fd);
  endtask

  // W from one gradient block, then a V from a second block at the rate step
  task automatic load(input string name);
    seed <= 1'b1;
    @(negedge clk);
    seed <= 1'b0;
    cfg_mu <= 5'd6;
    cfg_nu <= 5'd0;
    repeat (70) @(negedge clk);
    $readmemh({dir, "/load_", name, ".hex"}, load_w);
    for (int i = 0; i < WORDS; i++) grad[GRAD_W*i+:GRAD_W] = load_w[i];
    grad_valid <= 1'b1;
    @(negedge clk);
    grad_valid <= 1'b0;
    cfg_mu <= 5'd24;
    cfg_nu <= 5'd24;
    repeat (2) @(negedge clk);
    grad_valid <= 1'b1;
    @(negedge clk);
    grad_valid <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    integer fd;
    integer out;
    string name;
    logic [GEN_W-1:0] gen_before;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    fd = $fopen({dir, "/cases.txt"}, "r");
    out = $fopen({dir, "/results.txt"}, "w");
    while ($fscanf(fd, "%s", name) == 1) begin
      load(name);
      dump({"before_", name});
      gen_before = generation;
      pulses = 0;
      check <= 1'b1;
      @(negedge clk);
      check <= 1'b0;
      repeat (30) @(negedge clk);
      dump({"after_", name});
      $display("%s: %0d singular pulses, generation advanced by %0d", name, pulses,
               generation - gen_before);
      $fwrite(out, "%s %0d %0d\n", name, pulses, generation - gen_before);
    end
    $fclose(fd);
    $fclose(out);
    $display("PASS");
    $finish;
  end

endmodule
