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
  reg grad_valid = 1'b0;
  reg [WORDS*GRAD_W-1:0] grad = '0;

  wire reseed;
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
      .reseed(reseed),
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

  reg [GRAD_W-1:0] load_w[0:WORDS-1];
  string dir;

  task automatic dump(input string name);
    integer fd;
    fd = $fopen({dir, "/", name, ".hex"}, "w");
    for (int i = 0; i < WORDS; i++) $fwrite(fd, "%06x %07x\n", u_coef.ea_coef_w[i], u_coef.ea_coef_v[i]);
    $fclose(fd);
  endtask
