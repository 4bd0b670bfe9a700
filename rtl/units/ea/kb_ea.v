module kb_ea (
    clk,
    rst_n,
    cfg_format,
    cfg_eq_taps,
    cfg_mu,
    cfg_mu_dd,
    cfg_nu,
    cfg_cma_conv,
    cfg_cons_period,
    cfg_fft_err,
    cfg_fft_cons,
    cfg_sing_thresh,
    cfg_center_win,
    seq_ea_mode,
    seq_ea_seed,
    cd_valid,
    cd_x,
    cd_y,
    eq_valid,
    eq_x,
    eq_y,
    fs_dd_valid,
    fs_dd_x,
    fs_dd_y,
    fs_lock,
    fs_skew,
    ea_w,
    ea_conv,
    ea_singular,
    ea_center_fault,
    ea_dgd,
    ea_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"
  `include "kb_regs.vh"

  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;

  // error words, input-spectrum delay and gradient
  localparam integer ERR_W = FFT_W;
  localparam integer ERR_FRAC = 11;
  localparam integer XD_W = 8;
  localparam integer XD_SHIFT = 6;
  localparam integer XD_FRAC = SAMP_FRAC + 1 - XD_SHIFT;
  localparam integer GRAD_W = 24;
  localparam integer GRAD_ALIGN = WST_W - (WM_W - WM_FRAC) - ERR_FRAC - XD_FRAC;
  localparam integer TAG_AW = 7;
  localparam integer DD_RETURN = (S == 128) ? 40 : 39;
  localparam integer GEN_W = 4;
  localparam integer SEED_HOLD = 63;
  localparam integer ERR_LATENCY = 4;
  localparam integer LANE_BUS_W = S * 2 * ERR_W;
  localparam integer HALF_BUS_W = NHALF * 2 * ERR_W;
  localparam integer XD_BUS_W = NFFT * 2 * XD_W;
  localparam integer GRAD_BUS_W = 4 * NFFT * 2 * GRAD_W;
  localparam [F_CMA_CONV_W-1:0] CMA_FLOOR_QAM16 = 16'd14261;
  localparam [F_CMA_CONV_W-1:0] CMA_FLOOR_QAM64 = 16'd20890;
  localparam integer ENTRY_LOG2 = 11;
  localparam [F_EQ_SHIFT_W-1:0] ENTRY_GEAR = 5'd2;
  localparam [F_EQ_SHIFT_W-1:0] ENTRY_SHIFT_MIN = 5'd8;
  localparam integer CONS_VEC_W = NFFT * 2 * FFT_W;
  localparam integer NEAR_BUS_W = 32 * 2 * FFT_W;

  input wire clk;
  input wire rst_n;
  input wire [F_FORMAT_W-1:0] cfg_format;
  input wire [F_EQ_TAPS_W-1:0] cfg_eq_taps;
  input wire [F_EQ_SHIFT_W-1:0] cfg_mu;
  input wire [F_EQ_SHIFT_W-1:0] cfg_mu_dd;
  input wire [F_EQ_SHIFT_W-1:0] cfg_nu;
  input wire [F_CMA_CONV_W-1:0] cfg_cma_conv;
  input wire [F_CONS_PERIOD_W-1:0] cfg_cons_period;
  input wire [F_FFT_SCALE_W-1:0] cfg_fft_err;
  input wire [F_FFT_SCALE_W-1:0] cfg_fft_cons;
  input wire [7:0] cfg_sing_thresh;
  input wire [5:0] cfg_center_win;
  input wire [1:0] seq_ea_mode;
  input wire seq_ea_seed;
  input wire cd_valid;
  input wire [SPEC_BUS_W-1:0] cd_x;
  input wire [SPEC_BUS_W-1:0] cd_y;
  input wire eq_valid;
  input wire [SYM_BUS_W-1:0] eq_x;
  input wire [SYM_BUS_W-1:0] eq_y;
  input wire fs_dd_valid;
  input wire [SYM_BUS_W-1:0] fs_dd_x;
  input wire [SYM_BUS_W-1:0] fs_dd_y;
  input wire fs_lock;
  input wire signed [LOG2_S+1:0] fs_skew;
  output wire [W_BUS_W-1:0] ea_w;
  output wire ea_conv;
  output wire ea_singular;
  output wire ea_center_fault;
  output wire [15:0] ea_dgd;
  output reg ea_sat;

  // only the low scale bits fit the transform sizes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [F_FFT_SCALE_W-1:0] ea_err_scale = cfg_fft_err;
  wire [F_FFT_SCALE_W-1:0] ea_cons_scale = cfg_fft_cons;
  /* verilator lint_on UNUSEDSIGNAL */

  // error source
  reg [1:0] ea_mode;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_mode <= EA_MODE_HOLD;
    end else begin
      ea_mode <= seq_ea_mode;
    end
  end


  wire ea_rde = (ea_mode == EA_MODE_RDE);
  wire ea_dd = (ea_mode == EA_MODE_DD);
  wire ea_freeze = (ea_mode == EA_MODE_HOLD);

  // step size, its own field in decision-directed mode
  wire [F_EQ_SHIFT_W-1:0] ea_base_step = ea_dd ? cfg_mu_dd : cfg_mu;

  // DD starts with a step four times larger for 2,048 blocks, because at 9 dB the blind solution
  // leaves DD at the reset step short of the channel SNR for the first superframes of tracking.
  // The entry shift stays at 8 or above, which keeps the DD loop stable at the large build.
  reg [ENTRY_LOG2:0] ea_entry_count;
  wire ea_entry = ea_dd & ~ea_entry_count[ENTRY_LOG2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_entry_count <= {(ENTRY_LOG2 + 1) {1'b0}};
    end else if (!ea_dd) begin
      ea_entry_count <= {(ENTRY_LOG2 + 1) {1'b0}};
    end else if (cd_valid && ea_entry) begin
      ea_entry_count <= ea_entry_count + 1'b1;
    end
  end

  wire [F_EQ_SHIFT_W-1:0] ea_entry_step =
      (cfg_mu_dd >= ENTRY_SHIFT_MIN + ENTRY_GEAR) ? cfg_mu_dd - ENTRY_GEAR :
      (cfg_mu_dd > ENTRY_SHIFT_MIN) ? ENTRY_SHIFT_MIN : cfg_mu_dd;
  wire [F_EQ_SHIFT_W-1:0] ea_step = ea_entry ? ea_entry_step : ea_base_step;

  // blind error, CMA or RDE, with the block number carried alongside
  reg [TAG_AW-1:0] ea_eq_count;
  reg [ERR_LATENCY-1:0] ea_blind_valid;
  reg [TAG_AW*ERR_LATENCY-1:0] ea_blind_tag;
  wire [LANE_BUS_W-1:0] ea_blind_x;
  wire [LANE_BUS_W-1:0] ea_blind_y;
  wire [2*S-1:0] ea_blind_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_eq_count <= {TAG_AW{1'b0}};
      ea_blind_valid <= {ERR_LATENCY{1'b0}};
    end else begin
      if (eq_valid) begin
        ea_eq_count <= ea_eq_count + 1'b1;
      end
      ea_blind_valid <= {ea_blind_valid[ERR_LATENCY-2:0], eq_valid};
    end
  end

  always @(posedge clk) begin
    ea_blind_tag <= {ea_blind_tag[TAG_AW*(ERR_LATENCY-1)-1:0], ea_eq_count};
  end

  genvar j;
  generate
    for (j = 0; j < S; j = j + 1) begin : g_lane
      kb_ea_err #(
          .ERR_W(ERR_W),
          .ERR_FRAC(ERR_FRAC)
      ) u_err_x (
          .clk(clk),
          .cfg_format(cfg_format),
          .rde(ea_rde),
          .sym(eq_x[2*SYM_W*j+:2*SYM_W]),
          .err(ea_blind_x[2*ERR_W*j+:2*ERR_W]),
          .sat(ea_blind_sat[2*j])
      );

      kb_ea_err #(
          .ERR_W(ERR_W),
          .ERR_FRAC(ERR_FRAC)
      ) u_err_y (
          .clk(clk),
          .cfg_format(cfg_format),
          .rde(ea_rde),
          .sym(eq_y[2*SYM_W*j+:2*SYM_W]),
          .err(ea_blind_y[2*ERR_W*j+:2*ERR_W]),
          .sat(ea_blind_sat[2*j+1])
      );
    end
  endgenerate

  // decision-directed error
  wire ea_dd_valid;
  wire [TAG_AW-1:0] ea_dd_tag;
  wire [LANE_BUS_W-1:0] ea_dd_x;
  wire [LANE_BUS_W-1:0] ea_dd_y;

  kb_ea_dd #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .ERR_W(ERR_W),
      .ERR_FRAC(ERR_FRAC),
      .AW(TAG_AW),
      .RETURN(DD_RETURN)
  ) u_dd (
      .clk(clk),
      .rst_n(rst_n),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .dd_valid(fs_dd_valid),
      .dd_x(fs_dd_x),
      .dd_y(fs_dd_y),
      .out_valid(ea_dd_valid),
      .out_tag(ea_dd_tag),
      .out_x(ea_dd_x),
      .out_y(ea_dd_y)
  );

  // the other source's blocks in flight are dropped at a mode switch
  wire ea_err_valid = ea_dd ? ea_dd_valid : ea_blind_valid[ERR_LATENCY-1];
  wire [TAG_AW-1:0] ea_err_tag = ea_dd ? ea_dd_tag : ea_blind_tag[TAG_AW*(ERR_LATENCY-1)+:TAG_AW];
  wire [LANE_BUS_W-1:0] ea_err_x = ea_dd ? ea_dd_x : ea_blind_x;
  wire [LANE_BUS_W-1:0] ea_err_y = ea_dd ? ea_dd_y : ea_blind_y;
  wire ea_err_sat = ea_blind_valid[ERR_LATENCY-1] & (|ea_blind_sat);

  // error transform
  wire ea_spec_valid;
  wire [HALF_BUS_W-1:0] ea_spec_x;
  wire [HALF_BUS_W-1:0] ea_spec_y;
  wire [TAG_AW-1:0] ea_next_tag;
  wire ea_etx_sat;

  kb_ea_etx #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .ERR_W(ERR_W),
      .TAG_AW(TAG_AW)
  ) u_etx (
      .clk(clk),
      .rst_n(rst_n),
      .scale(ea_err_scale[LOG2_NHALF-1:0]),
      .in_valid(ea_err_valid),
      .in_tag(ea_err_tag),
      .in_x(ea_err_x),
      .in_y(ea_err_y),
      .out_valid(ea_spec_valid),
      .out_x(ea_spec_x),
      .out_y(ea_spec_y),
      .next_tag(ea_next_tag),
      .sat(ea_etx_sat)
  );

  // equalizer input spectrum, held until its error spectrum is ready
  wire [XD_BUS_W-1:0] ea_xd_x;
  wire [XD_BUS_W-1:0] ea_xd_y;
  wire ea_xd_sat;

  kb_ea_xdly #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .XD_W(XD_W),
      .XD_SHIFT(XD_SHIFT),
      .AW(TAG_AW)
  ) u_xdly (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cd_valid),
      .in_x(cd_x),
      .in_y(cd_y),
      .raddr(ea_next_tag),
      .out_x(ea_xd_x),
      .out_y(ea_xd_y),
      .sat(ea_xd_sat)
  );

  // gradient
  wire ea_grad_valid;
  wire [GRAD_BUS_W-1:0] ea_grad;
  wire ea_grad_sat;

  kb_ea_grad #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .ERR_W(ERR_W),
      .XD_W(XD_W),
      .GRAD_W(GRAD_W)
  ) u_grad (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ea_spec_valid),
      .err_x(ea_spec_x),
      .err_y(ea_spec_y),
      .spec_x(ea_xd_x),
      .spec_y(ea_xd_y),
      .out_valid(ea_grad_valid),
      .grad(ea_grad),
      .sat(ea_grad_sat)
  );

  // coefficient store
  wire ea_reseed;
  wire [GEN_W-1:0] ea_generation;
  wire ea_coef_sat;
  wire [2:0] ea_read_set;
  wire [CONS_VEC_W-1:0] ea_read_data;
  wire ea_apply_valid;
  wire [2:0] ea_apply_set;
  wire [4:0] ea_apply_shift;
  wire [GEN_W-1:0] ea_apply_generation;
  wire [CONS_VEC_W-1:0] ea_apply_data;

  kb_ea_coef #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .GRAD_W(GRAD_W),
      .GRAD_ALIGN(GRAD_ALIGN),
      .GEN_W(GEN_W),
      .SEED_HOLD(SEED_HOLD)
  ) u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mu(ea_step),
      .cfg_nu(cfg_nu),
      .freeze(ea_freeze),
      .seed(seq_ea_seed),
      .reseed(ea_reseed),
      .in_valid(ea_grad_valid),
      .grad(ea_grad),
      .read_set(ea_read_set),
      .read_data(ea_read_data),
      .apply_valid(ea_apply_valid),
      .apply_set(ea_apply_set),
      .apply_shift(ea_apply_shift),
      .apply_generation(ea_apply_generation),
      .apply_data(ea_apply_data),
      .taps(ea_w),
      .generation(ea_generation),
      .sat(ea_coef_sat)
  );

  // span constraint pass
  wire [1:0] ea_center_shift;
  wire ea_taps_valid;
  wire ea_taps_last;
  wire [NEAR_BUS_W-1:0] ea_taps_near;
  wire signed [5:0] ea_span_low;
  wire signed [5:0] ea_span_high;
  wire ea_pass_start;
  wire ea_pass_shifted;
  wire ea_cons_sat;

  kb_ea_cons #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .GEN_W(GEN_W)
  ) u_cons (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_eq_taps(cfg_eq_taps),
      .cfg_cons_period(cfg_cons_period),
      .cfg_fft_cons(ea_cons_scale[LOG2_NFFT-1:0]),
      .block(cd_valid),
      .run(~ea_freeze),
      .shift(ea_center_shift),
      .generation(ea_generation),
      .read_set(ea_read_set),
      .read_data(ea_read_data),
      .taps_valid(ea_taps_valid),
      .taps_last(ea_taps_last),
      .taps_near(ea_taps_near),
      .span_low(ea_span_low),
      .span_high(ea_span_high),
      .apply_valid(ea_apply_valid),
      .apply_set(ea_apply_set),
      .apply_shift(ea_apply_shift),
      .apply_generation(ea_apply_generation),
      .apply_data(ea_apply_data),
      .pass_start(ea_pass_start),
      .pass_shifted(ea_pass_shifted),
      .sat(ea_cons_sat)
  );

  // tap centroid, centring and DGD
  wire ea_moments_valid;

  kb_ea_center u_center (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_center_win(cfg_center_win),
      .fs_lock(fs_lock),
      .pass_start(ea_pass_start),
      .pass_shifted(ea_pass_shifted),
      .stale(seq_ea_seed | ea_reseed),
      .taps_valid(ea_taps_valid),
      .taps_last(ea_taps_last),
      .taps_near(ea_taps_near),
      .span_low(ea_span_low),
      .span_high(ea_span_high),
      .shift(ea_center_shift),
      .center_fault(ea_center_fault),
      .moments_valid(ea_moments_valid)
  );

  kb_ea_pmd #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_pmd (
      .clk(clk),
      .rst_n(rst_n),
      .skew(fs_skew),
      .taps_valid(ea_taps_valid),
      .taps_last(ea_taps_last),
      .taps_near(ea_taps_near),
      .span_low(ea_span_low),
      .span_high(ea_span_high),
      .moments_valid(ea_moments_valid),
      .dgd(ea_dgd)
  );

  // singular solution, the Y row is rebuilt from the X row
  // The check reads the four taps of eight bins around DC, picked here so that its port
  // carries only those 1,024 bits.
  localparam integer SING_BINS = 8;
  localparam integer SING_BIN_STEP = NFFT / 32;
  localparam integer SING_BUS_W = SING_BINS * 4 * 2 * WM_W;
  wire ea_sing_found;
  wire [SING_BUS_W-1:0] ea_sing_taps;

  genvar sing_bin;
  genvar sing_tap;
  generate
    for (sing_bin = 0; sing_bin < SING_BINS; sing_bin = sing_bin + 1) begin : g_sing_bin
      for (sing_tap = 0; sing_tap < 4; sing_tap = sing_tap + 1) begin : g_sing_tap
        localparam integer BIN = ((sing_bin - SING_BINS / 2) * SING_BIN_STEP + NFFT) % NFFT;
        assign ea_sing_taps[(4*sing_bin+sing_tap)*2*WM_W+:2*WM_W] =
            ea_w[(sing_tap*NFFT+BIN)*2*WM_W+:2*WM_W];
      end
    end
  endgenerate

  kb_ea_sing #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_sing (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sing_thresh(cfg_sing_thresh),
      .check(ea_pass_start),
      .taps(ea_sing_taps),
      .singular(ea_sing_found)
  );

  assign ea_reseed   = ea_sing_found & ~ea_freeze & ~seq_ea_seed;
  assign ea_singular = ea_reseed;

  // convergence, above the CMA error floor of a noiseless constellation
  wire ea_blind_cma = ~ea_rde & ~ea_dd;
  wire [F_CMA_CONV_W-1:0] ea_cma_floor = !ea_blind_cma ? {F_CMA_CONV_W{1'b0}} :
      (cfg_format == FMT_QAM16) ? CMA_FLOOR_QAM16 : (cfg_format == FMT_QAM64) ? CMA_FLOOR_QAM64 :
      {F_CMA_CONV_W{1'b0}};

  // The DD error has no register of its own, so the convergence filter takes the error a clock
  // later and the path from the decision port ends at the error transform.
  reg ea_pow_valid;
  reg [LANE_BUS_W-1:0] ea_pow_x;
  reg [LANE_BUS_W-1:0] ea_pow_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_pow_valid <= 1'b0;
    end else begin
      ea_pow_valid <= ea_err_valid;
    end
  end

  always @(posedge clk) begin
    ea_pow_x <= ea_err_x;
    ea_pow_y <= ea_err_y;
  end

  kb_ea_pow #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .ERR_W(ERR_W),
      .ERR_FRAC(ERR_FRAC)
  ) u_pow (
      .clk(clk),
      .rst_n(rst_n),
      .restart(seq_ea_seed),
      .cfg_cma_conv(cfg_cma_conv),
      .floor(ea_cma_floor),
      .in_valid(ea_pow_valid),
      .in_x(ea_pow_x),
      .in_y(ea_pow_y),
      .conv(ea_conv)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_sat <= 1'b0;
    end else begin
      ea_sat <= ea_err_sat | ea_etx_sat | ea_xd_sat | ea_grad_sat | ea_coef_sat | ea_cons_sat;
    end
  end

endmodule
