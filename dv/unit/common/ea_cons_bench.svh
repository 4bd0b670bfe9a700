  reg [5:0] cfg_eq_taps = 6'd16;
  reg [7:0] cfg_cons_period = 8'd4;
  reg [LOG2_NFFT-1:0] cfg_fft_cons = 5'b01010;
  reg run = 1'b0;

  wire [1:0] shift;
  wire cons_sat;
  wire pass_start;
  wire pass_shifted;
  wire taps_valid;
  wire taps_last;
  wire [32*2*FFT_W-1:0] taps_near;
  wire signed [5:0] span_low;
  wire signed [5:0] span_high;

  assign reseed = 1'b0;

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

  bit any_sat = 0;

  always @(posedge clk) if (rst_n && (coef_sat || cons_sat)) any_sat <= 1;
