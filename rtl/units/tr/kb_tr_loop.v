module kb_tr_loop #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer DET_W = 33,
    parameter integer ERR_W = 16,
    parameter integer MU_WIDTH = 16,
    parameter integer SYNTH_WIDTH = 24
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          enable,
    input  wire        [            4:0] cfg_tr_kp,
    input  wire        [            4:0] cfg_tr_ki,
    input  wire        [            4:0] cfg_syn_kp,
    input  wire        [            4:0] cfg_syn_ki,
    input  wire                          cfg_acq_en,
    input  wire        [            4:0] cfg_tr_kp_acq,
    input  wire        [            4:0] cfg_syn_kp_acq,
    input  wire        [            4:0] cfg_syn_ki_acq,
    input  wire        [           15:0] cfg_tone_min,
    input  wire                          det_valid,
    input  wire signed [      DET_W-1:0] det_re,
    input  wire signed [      DET_W-1:0] det_im,
    input  wire signed [      ERR_W-1:0] det_err,
    output reg         [            5:0] norm_shift,
    output reg         [            7:0] norm_recip,
    output reg         [           15:0] tone,
    output reg                           lock,
    output reg signed  [   MU_WIDTH-1:0] farrow_mu,
    output reg                           farrow_sat,
    output reg signed  [SYNTH_WIDTH-1:0] synth_word,
    output reg                           synth_valid
);

  `include "kb_build.vh"

  localparam integer MAG_W = DET_W;
  localparam integer AVG_SHIFT = 4;
  localparam integer TONE_SHIFT = 4;
  localparam integer TONE_ACC_W = MAG_W + AVG_SHIFT + 1;
  localparam integer ERR_NORM = ERR_W - 2;
  localparam [5:0] ERR_NORM_BIT = ERR_NORM[5:0];
  localparam integer TAU_FRAC = 21;
  localparam integer TAU_W = TAU_FRAC + 2;
  localparam integer SUM_W = TAU_W + 2;
  localparam integer WI_FRAC = 16 + TR_SYN_SHIFT;
  localparam integer WI_W = SYNTH_WIDTH + WI_FRAC;
  localparam integer WI_STEP_W = TAU_W + WI_FRAC;
  localparam integer SYN_P_SHIFT = 2 + TR_SYN_SHIFT;
  localparam integer SYN_I_SHIFT = 12 + TR_SYN_SHIFT;
  localparam integer LPF_SHIFT = 8;
  localparam integer LPF_W = ERR_W + LPF_SHIFT + 1;
  localparam integer LOCK_CNT_W = 10;
  localparam integer PERIOD_W = 4;

  localparam signed [SUM_W-1:0] TAU_MAX = {4'b0001, {TAU_FRAC{1'b0}}};
  localparam signed [SUM_W-1:0] TAU_MIN = {4'b1111, {TAU_FRAC{1'b0}}};
  localparam signed [WI_W:0] WI_MAX = {2'b00, {(WI_W - 1) {1'b1}}};
  localparam signed [WI_W:0] WI_MIN = {2'b11, {(WI_W - 1) {1'b0}}};
  localparam signed [SYNTH_WIDTH:0] SYN_MAX = {2'b00, {(SYNTH_WIDTH - 1) {1'b1}}};
  localparam signed [SYNTH_WIDTH:0] SYN_MIN = {2'b11, {(SYNTH_WIDTH - 1) {1'b0}}};
  localparam signed [LPF_W-1:0] LOCK_ERR = {
    {(LPF_W - ERR_W + 3) {1'b0}}, 1'b1, {(ERR_W - 4) {1'b0}}
  };
  localparam [LOCK_CNT_W-1:0] LOCK_FULL = {LOCK_CNT_W{1'b1}};

  // tone magnitude as max plus 3/8 of min
  wire [MAG_W-1:0] loop_abs_re = det_re[DET_W-1] ? (~det_re + 1'b1) : det_re;
  wire [MAG_W-1:0] loop_abs_im = det_im[DET_W-1] ? (~det_im + 1'b1) : det_im;
  wire loop_re_larger = loop_abs_re > loop_abs_im;
  wire [MAG_W-1:0] loop_max = loop_re_larger ? loop_abs_re : loop_abs_im;
  wire [MAG_W-1:0] loop_min = loop_re_larger ? loop_abs_im : loop_abs_re;

  reg [MAG_W-1:0] loop_mag;
  reg loop_mag_valid;

  always @(posedge clk) begin
    loop_mag <= loop_max + (loop_min >> 2) + (loop_min >> 3);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_mag_valid <= 1'b0;
    end else begin
      loop_mag_valid <= det_valid;
    end
  end

  // tone average over about 16 blocks, kept while the loop is off
  reg  [TONE_ACC_W-1:0] loop_tone_acc;
  wire [TONE_ACC_W-1:0] loop_tone_avg = loop_tone_acc >> AVG_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_tone_acc <= {TONE_ACC_W{1'b0}};
    end else if (loop_mag_valid) begin
      loop_tone_acc <= loop_tone_acc - loop_tone_avg + {{(TONE_ACC_W - MAG_W) {1'b0}}, loop_mag};
    end
  end

  wire [TONE_ACC_W-1:0] loop_tone_scaled = loop_tone_avg >> TONE_SHIFT;

  // leading one of the average sets the error scale, and the four bits below it the reciprocal
  // Averages below 2^14 are treated as 2^14, which leaves the error unshifted at the first entry.
  wire [TONE_ACC_W+3:0] loop_tone_pad = {loop_tone_avg, 4'b0000};
  reg [5:0] loop_lead;
  reg [3:0] loop_frac;
  integer bit_index;

  always @(*) begin
    loop_lead = 6'd0;
    loop_frac = 4'd0;
    for (bit_index = 0; bit_index < TONE_ACC_W - AVG_SHIFT; bit_index = bit_index + 1) begin
      if (loop_tone_avg[bit_index]) begin
        loop_lead = bit_index[5:0];
        loop_frac = (bit_index >= ERR_NORM) ? loop_tone_pad[bit_index+:4] : 4'd0;
      end
    end
  end

  // floor(4096 / (17 + f))
  reg [7:0] loop_recip;

  always @(*) begin
    case (loop_frac)
      4'd0: loop_recip = 8'd240;
      4'd1: loop_recip = 8'd227;
      4'd2: loop_recip = 8'd215;
      4'd3: loop_recip = 8'd204;
      4'd4: loop_recip = 8'd195;
      4'd5: loop_recip = 8'd186;
      4'd6: loop_recip = 8'd178;
      4'd7: loop_recip = 8'd170;
      4'd8: loop_recip = 8'd163;
      4'd9: loop_recip = 8'd157;
      4'd10: loop_recip = 8'd151;
      4'd11: loop_recip = 8'd146;
      4'd12: loop_recip = 8'd141;
      4'd13: loop_recip = 8'd136;
      4'd14: loop_recip = 8'd132;
      default: loop_recip = 8'd128;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone <= 16'd0;
      norm_shift <= 6'd0;
      norm_recip <= 8'd0;
    end else begin
      tone <= (|loop_tone_scaled[TONE_ACC_W-1:16]) ? 16'hFFFF : loop_tone_scaled[15:0];
      norm_shift <= (loop_lead > ERR_NORM_BIT) ? (loop_lead - ERR_NORM_BIT) : 6'd0;
      norm_recip <= loop_recip;
    end
  end

  // acquisition gains from the enable until the first timing lock
  reg loop_acq_done;
  wire loop_acq = cfg_acq_en & enable & ~loop_acq_done & ~lock;
  wire [4:0] loop_tr_kp = loop_acq ? cfg_tr_kp_acq : cfg_tr_kp;
  wire [4:0] loop_syn_kp = loop_acq ? cfg_syn_kp_acq : cfg_syn_kp;
  wire [4:0] loop_syn_ki = loop_acq ? cfg_syn_ki_acq : cfg_syn_ki;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_acq_done <= 1'b0;
    end else if (!enable) begin
      loop_acq_done <= 1'b0;
    end else if (lock) begin
      loop_acq_done <= 1'b1;
    end
  end

  // inner loop, error integrated into the farrow delay
  reg signed [TAU_W-1:0] loop_tau;
  wire signed [SUM_W-1:0] loop_err_wide = {{(SUM_W - ERR_W) {det_err[ERR_W-1]}}, det_err};
  wire signed [SUM_W-1:0] loop_step_int = loop_err_wide >>> loop_tr_kp;
  wire signed [SUM_W-1:0] loop_step_prop = loop_err_wide >>> cfg_tr_ki;
  wire signed [SUM_W-1:0] loop_tau_wide = {{(SUM_W - TAU_W) {loop_tau[TAU_W-1]}}, loop_tau};
  wire signed [SUM_W-1:0] loop_tau_next = loop_tau_wide + loop_step_int;
  wire signed [SUM_W-1:0] loop_out_next = loop_tau_wide + loop_step_int + loop_step_prop;
  wire loop_tau_high = loop_tau_next > TAU_MAX;
  wire loop_tau_low = loop_tau_next < TAU_MIN;
  wire loop_out_high = loop_out_next > TAU_MAX;
  wire loop_out_low = loop_out_next < TAU_MIN;
  // the sign and the bits below the farrow resolution are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] loop_out_clamped = loop_out_high ? TAU_MAX : loop_out_low ? TAU_MIN : loop_out_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_tau   <= {TAU_W{1'b0}};
      farrow_mu  <= {MU_WIDTH{1'b0}};
      farrow_sat <= 1'b0;
    end else if (!enable) begin
      loop_tau   <= {TAU_W{1'b0}};
      farrow_mu  <= {MU_WIDTH{1'b0}};
      farrow_sat <= 1'b0;
    end else if (det_valid) begin
      loop_tau <= loop_tau_high ? TAU_MAX[TAU_W-1:0] : loop_tau_low ? TAU_MIN[TAU_W-1:0] : loop_tau_next[TAU_W-1:0];
      farrow_mu <= loop_out_clamped[TAU_FRAC-MU_WIDTH+2+:MU_WIDTH];
      farrow_sat <= loop_tau_high | loop_tau_low | loop_out_high | loop_out_low;
    end else begin
      farrow_sat <= 1'b0;
    end
  end

  // outer loop, proportional and integral on the farrow delay
  // A change of SYN_KP with the acquisition gains enabled moves the proportional term it
  // drops into w_i, so the word keeps its value across the switch at the timing lock.
  reg signed [WI_W-1:0] loop_wi;
  reg [4:0] loop_syn_kp_last;
  reg loop_syn_kp_seen;
  wire [5:0] loop_syn_p_shamt = {1'b0, loop_syn_kp} + SYN_P_SHIFT[5:0];
  wire [5:0] loop_last_p_shamt = {1'b0, loop_syn_kp_last} + SYN_P_SHIFT[5:0];
  wire [5:0] loop_syn_i_shamt = {1'b0, loop_syn_ki} + SYN_I_SHIFT[5:0];
  wire signed [WI_STEP_W-1:0] loop_wi_base = {loop_tau, {WI_FRAC{1'b0}}};
  wire signed [WI_STEP_W-1:0] loop_wi_step = loop_wi_base >>> loop_syn_i_shamt;
  wire signed [TAU_W-1:0] loop_wp_new = loop_tau >>> loop_syn_p_shamt;
  wire signed [TAU_W-1:0] loop_wp_last = loop_tau >>> loop_last_p_shamt;
  wire loop_kp_moved = cfg_acq_en & loop_syn_kp_seen & (loop_syn_kp_last != loop_syn_kp);
  wire signed [TAU_W:0] loop_wp_diff = {loop_wp_last[TAU_W-1], loop_wp_last} - {loop_wp_new[TAU_W-1], loop_wp_new};
  wire signed [WI_W:0] loop_wi_move = loop_kp_moved ? {
    {(WI_W - TAU_W - WI_FRAC) {loop_wp_diff[TAU_W]}}, loop_wp_diff, {WI_FRAC{1'b0}}
  } : {(WI_W + 1) {1'b0}};
  wire signed [WI_W:0] loop_wi_next = {loop_wi[WI_W-1], loop_wi} + {{(WI_W + 1 - WI_STEP_W) {loop_wi_step[WI_STEP_W-1]}}, loop_wi_step} + loop_wi_move;
  wire signed [TAU_W-1:0] loop_wp = loop_kp_moved ? loop_wp_last : loop_wp_new;
  wire signed [SYNTH_WIDTH-1:0] loop_wi_int = loop_wi[WI_W-1:WI_FRAC];
  wire signed [SYNTH_WIDTH:0] loop_w_sum = {loop_wi_int[SYNTH_WIDTH-1], loop_wi_int}
      + {{(SYNTH_WIDTH + 1 - TAU_W) {loop_wp[TAU_W-1]}}, loop_wp};
  wire signed [SYNTH_WIDTH-1:0] loop_w_sat = (loop_w_sum > SYN_MAX) ? SYN_MAX[SYNTH_WIDTH-1:0]
      : (loop_w_sum < SYN_MIN) ? SYN_MIN[SYNTH_WIDTH-1:0] : loop_w_sum[SYNTH_WIDTH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_syn_kp_last <= 5'd0;
      loop_syn_kp_seen <= 1'b0;
    end else if (!enable) begin
      loop_syn_kp_last <= 5'd0;
      loop_syn_kp_seen <= 1'b0;
    end else if (det_valid) begin
      loop_syn_kp_last <= loop_syn_kp;
      loop_syn_kp_seen <= 1'b1;
    end
  end

  reg signed [SYNTH_WIDTH-1:0] loop_w;
  reg [PERIOD_W-1:0] loop_period;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_wi <= {WI_W{1'b0}};
      loop_w <= {SYNTH_WIDTH{1'b0}};
      loop_period <= {PERIOD_W{1'b0}};
      synth_word <= {SYNTH_WIDTH{1'b0}};
      synth_valid <= 1'b0;
    end else if (!enable) begin
      loop_wi <= {WI_W{1'b0}};
      loop_w <= {SYNTH_WIDTH{1'b0}};
      loop_period <= {PERIOD_W{1'b0}};
      synth_word <= {SYNTH_WIDTH{1'b0}};
      synth_valid <= |synth_word;
    end else begin
      if (det_valid) begin
        loop_wi <= (loop_wi_next > WI_MAX) ? WI_MAX[WI_W-1:0] : (loop_wi_next < WI_MIN) ? WI_MIN[WI_W-1:0] : loop_wi_next[WI_W-1:0];
      end
      loop_w <= loop_w_sat;
      loop_period <= loop_period + 1'b1;
      synth_valid <= &loop_period;
      if (&loop_period) begin
        synth_word <= loop_w;
      end
    end
  end

  // lock from the tone, the smoothed error and the coherence of the determinant
  // The coherent mean runs over 4096 blocks because at an Es/N0 of 9 dB it is only
  // about a tenth of the tone average, and a shorter mean does not clear its own noise.
  localparam integer COH_SHIFT = 12;
  localparam integer COH_W = DET_W + COH_SHIFT + 2;
  localparam integer COH_ENTER_SHIFT = 4;
  localparam integer COH_HOLD_SHIFT = 5;
  reg signed [COH_W-1:0] loop_coh;
  wire signed [COH_W-1:0] loop_coh_in = {{(COH_W - DET_W) {det_re[DET_W-1]}}, det_re};
  wire signed [COH_W-1:0] loop_coh_mean = loop_coh >>> COH_SHIFT;
  wire signed [COH_W-1:0] loop_coh_enter = {
    {(COH_W - TONE_ACC_W) {1'b0}}, loop_tone_avg >> COH_ENTER_SHIFT
  };
  wire signed [COH_W-1:0] loop_coh_hold = {
    {(COH_W - TONE_ACC_W) {1'b0}}, loop_tone_avg >> COH_HOLD_SHIFT
  };
  reg signed [LPF_W-1:0] loop_lpf;
  reg [LOCK_CNT_W-1:0] loop_lock_count;
  wire signed [LPF_W-1:0] loop_lpf_err = {{(LPF_W - ERR_W) {det_err[ERR_W-1]}}, det_err};
  wire signed [LPF_W-1:0] loop_lpf_mean = loop_lpf >>> LPF_SHIFT;
  wire signed [LPF_W-1:0] loop_lpf_abs = loop_lpf_mean[LPF_W-1] ? -loop_lpf_mean : loop_lpf_mean;
  wire loop_tone_ok = (tone >= cfg_tone_min);
  wire loop_enter = loop_tone_ok && (loop_lpf_abs <= LOCK_ERR) && (loop_coh_mean > loop_coh_enter) && !farrow_sat;
  wire loop_hold = loop_tone_ok && (loop_coh_mean > loop_coh_hold);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_lpf <= {LPF_W{1'b0}};
      loop_coh <= {COH_W{1'b0}};
      loop_lock_count <= {LOCK_CNT_W{1'b0}};
      lock <= 1'b0;
    end else if (!enable) begin
      loop_lpf <= {LPF_W{1'b0}};
      loop_coh <= {COH_W{1'b0}};
      loop_lock_count <= {LOCK_CNT_W{1'b0}};
      lock <= 1'b0;
    end else if (det_valid) begin
      loop_lpf <= loop_lpf - loop_lpf_mean + loop_lpf_err;
      loop_coh <= loop_coh - loop_coh_mean + loop_coh_in;

      // enter after a run of qualifying blocks, leave on a lost tone or a faded mean
      if (lock) begin
        if (!loop_hold) begin
          loop_lock_count <= {LOCK_CNT_W{1'b0}};
          lock <= 1'b0;
        end
      end else if (!loop_enter) begin
        loop_lock_count <= {LOCK_CNT_W{1'b0}};
      end else if (loop_lock_count != LOCK_FULL) begin
        loop_lock_count <= loop_lock_count + 1'b1;
      end else begin
        lock <= 1'b1;
      end
    end
  end

endmodule
