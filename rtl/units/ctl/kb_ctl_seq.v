module kb_ctl_seq #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,

    input wire seq_enable,
    input wire seq_cfg_loaded,
    input wire seq_restart_req,

    input wire               cfg_track_rde,
    input wire               cfg_cd_scan,
    input wire signed [17:0] cfg_cd_psnm,
    input wire        [15:0] cfg_tone_min,
    input wire        [15:0] cfg_cd_settle,
    input wire        [15:0] cfg_switch_settle,
    input wire        [15:0] cfg_to_cd,
    input wire        [15:0] cfg_to_timing,
    input wire        [15:0] cfg_to_cma,
    input wire        [15:0] cfg_to_frame,
    input wire        [15:0] cfg_to_freq,
    input wire        [15:0] cfg_to_phase,
    input wire        [15:0] cfg_to_switch,
    input wire        [ 7:0] cfg_pherr_count,
    input wire        [ 7:0] cfg_sing_count,
    input wire        [ 8:0] cfg_pilot_k,
    input wire        [ 6:0] cfg_train_words,

    input wire               cd_ready,
    input wire        [15:0] tr_tone,
    input wire signed [31:0] tr_slope_re,
    input wire signed [31:0] tr_slope_im,
    input wire               tr_lock,
    input wire               ea_conv,
    input wire               ea_singular,
    input wire               ea_center_fault,
    input wire               fs_lock,
    input wire               fr_lock,
    input wire               cpr_lock,
    input wire        [ 4:0] cpr_pherr_num,
    input wire               ic_underrun,

    output wire        [ 3:0] seq_state,
    output wire               seq_run,
    output wire               seq_cd_neg,
    output wire signed [17:0] seq_cd_psnm,
    output wire               seq_center_fault,
    output wire               seq_tr_en,
    output wire        [ 1:0] seq_ea_mode,
    output wire               seq_ea_seed,
    output wire               seq_fs_en,
    output wire               seq_fr_en,
    output wire               seq_cpr_en,
    output wire               seq_dm_en,

    output reg seq_ev_lock,
    output reg seq_ev_loss,
    output reg seq_ev_timeout,
    output reg seq_ev_underrun,
    output reg seq_ev_cd_neg,
    output reg seq_ev_restart,
    output reg seq_ev_center
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_enums.vh"
  `include "kb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TIMER_W = 16 + TIMEOUT_UNIT_LOG2;
  localparam integer GAP_W = 9;
  localparam integer SING_GAP_W = 17;
  localparam [SING_GAP_W-1:0] SING_WINDOW = 17'h10000;
  localparam [TIMER_W-1:0] SEED_WAIT = 8;
  localparam integer TONE_SUM_W = 16 + TIMER_W - 1;
  localparam [1:0] FALLBACK_MAX = 2'd2;
  localparam integer SLOPE_SHIFT_W = 5;
  localparam integer SLOPE_COEF_W = 17;
  localparam integer SLOPE_FRAC = 16;
  localparam integer SLOPE_MAG_W = SLOPE_NORM_W + 1;
  localparam integer SLOPE_PROD_W = SLOPE_NORM_W + SLOPE_COEF_W;
  localparam integer SLOPE_ROT_W = SLOPE_NORM_W + 1;
  localparam integer SLOPE_CROSS_W = SLOPE_ROT_W + SLOPE_MAG_W;
  localparam signed [SLOPE_SUM_W-1:0] SLOPE_SUM_MAX = {1'b0, {(SLOPE_SUM_W - 1) {1'b1}}};
  localparam signed [SLOPE_SUM_W-1:0] SLOPE_SUM_MIN = {1'b1, {(SLOPE_SUM_W - 1) {1'b0}}};
  localparam signed [SLOPE_COEF_W-1:0] SLOPE_COS = SIGN_SLOPE_COS[SLOPE_COEF_W-1:0];
  localparam signed [SLOPE_COEF_W-1:0] SLOPE_SIN = SIGN_SLOPE_SIN[SLOPE_COEF_W-1:0];
  localparam signed [17:0] SLOPE_PSNM_LIMIT = SIGN_SLOPE_MAX_PSNM[17:0];
  localparam [TIMER_W-1:0] SLOPE_SKIP_CLOCKS = SLOPE_SKIP[TIMER_W-1:0];
  localparam [TIMER_W-1:0] SLOPE_GUARD_CLOCKS = SLOPE_GUARD[TIMER_W-1:0];

  reg [3:0] state_q;
  reg [3:0] state_next;
  reg [TIMER_W-1:0] step_timer_q;
  reg [TIMER_W-1:0] settle_q;
  reg [TONE_SUM_W-1:0] tone_sum_q;
  reg [TONE_SUM_W-1:0] tone_floor_q;
  reg [TONE_SUM_W:0] tone_margin_q;
  reg pos_found_q;
  reg cd_neg_q;
  reg seed_q;
  reg [7:0] pherr_cnt_q;
  reg [GAP_W-1:0] pherr_gap_q;
  reg [7:0] sing_cnt_q;
  reg [SING_GAP_W-1:0] sing_gap_q;
  reg scan_mode_q;
  reg center_fault_q;
  reg cma_armed_q;
  reg [1:0] fallback_cnt_q;
  reg signed [SLOPE_W-1:0] slope_re_q;
  reg signed [SLOPE_W-1:0] slope_im_q;
  reg slope_add_q;
  reg signed [SLOPE_SUM_W-1:0] slope_sum_re_q;
  reg signed [SLOPE_SUM_W-1:0] slope_sum_im_q;
  reg signed [SLOPE_SUM_W-1:0] slope_re_s1_q;
  reg signed [SLOPE_SUM_W-1:0] slope_im_s1_q;
  reg [SLOPE_SHIFT_W-1:0] slope_shift_s1_q;
  reg signed [SLOPE_NORM_W-1:0] slope_re_s2_q;
  reg signed [SLOPE_NORM_W-1:0] slope_im_s2_q;
  reg signed [SLOPE_NORM_W-1:0] slope_re_s3_q;
  reg signed [SLOPE_MAG_W-1:0] slope_mag_s3_q;
  reg slope_im_neg_s3_q;
  reg signed [SLOPE_PROD_W-1:0] rot_re_cos_s3_q;
  reg signed [SLOPE_PROD_W-1:0] rot_im_sin_s3_q;
  reg signed [SLOPE_PROD_W-1:0] rot_re_sin_s3_q;
  reg signed [SLOPE_PROD_W-1:0] rot_im_cos_s3_q;
  reg signed [SLOPE_ROT_W-1:0] rot_re_s4_q;
  reg signed [SLOPE_ROT_W-1:0] rot_im_s4_q;
  reg signed [SLOPE_CROSS_W-1:0] cross_re_s5_q;
  reg signed [SLOPE_CROSS_W-1:0] cross_im_s5_q;
  reg rot_up_s5_q;
  reg slope_neg_s6_q;
  reg signed [SLOPE_NORM_W-1:0] pos_re_q;
  reg signed [SLOPE_MAG_W-1:0] pos_mag_q;

  wire running;
  wire in_cd;
  wire tracking;
  reg [15:0] step_timeout;
  wire step_expired;
  wire [15:0] settle_target;
  wire settle_done;
  wire sums_clear;
  wire tone_window;
  wire tone_found;
  wire [TIMER_W-1:0] slope_end;
  wire slope_window;
  wire slope_rule;
  wire neg_better;
  wire cd_decided;
  wire [GAP_W-1:0] pilot_words;
  wire [GAP_W-1:0] pilot_gap;
  wire pherr_any;
  wire [7:0] pherr_base;
  wire [8:0] pherr_sum;
  wire [7:0] pherr_cnt_next;
  wire [7:0] sing_cnt_next;
  wire pherr_loss;
  wire sing_loss;
  wire tone_loss;
  wire loss;
  wire scan_run;
  wire scan_next;
  wire scan_done;
  wire signed [17:0] scan_psnm;
  wire signed [17:0] scan_best_psnm;
  wire [15:0] scan_best_tone;
  wire scan_decided;
  wire step_entry;
  reg step_done;
  reg restart;
  reg ev_timeout;
  wire fallback_ok;
  wire fallback;
  wire full_restart;

  assign running = (state_q >= SEQ_CD_POS);
  assign in_cd = (state_q == SEQ_CD_POS) || (state_q == SEQ_CD_NEG);
  assign tracking = (state_q == SEQ_TRACK);

  // step timeout
  always @(*) begin
    case (state_q)
      SEQ_CD_POS, SEQ_CD_NEG: step_timeout = cfg_to_cd;
      SEQ_TIMING: step_timeout = cfg_to_timing;
      SEQ_CMA: step_timeout = cfg_to_cma;
      SEQ_FRAME: step_timeout = cfg_to_frame;
      SEQ_FREQ: step_timeout = cfg_to_freq;
      SEQ_PHASE: step_timeout = cfg_to_phase;
      SEQ_SWITCH: step_timeout = cfg_to_switch;
      default: step_timeout = 16'hFFFF;
    endcase
  end

  // at or above, so that a commit that lowers the timeout below the time spent still ends the step
  assign step_expired = running && !tracking &&
      (step_timer_q[TIMER_W-1:TIMEOUT_UNIT_LOG2] >= step_timeout);

  // settle counts cd_ready clocks in a dispersion trial and all clocks in the switch
  assign settle_target = in_cd ? cfg_cd_settle : cfg_switch_settle;
  assign settle_done = (settle_q[TIMER_W-1:TIMEOUT_UNIT_LOG2] == settle_target) && (!in_cd || cd_ready);

  // dispersion sign
  // Each trial sums the tone over the second half of its settle time, because one sample of
  // tr_tone varies by more than the tones of the two signs differ at small dispersion.
  assign tone_window = in_cd && cd_ready && !settle_done &&
      (settle_q[TIMER_W-1:TIMEOUT_UNIT_LOG2-1] >= {1'b0, cfg_cd_settle});
  assign tone_found = (tone_sum_q >= tone_floor_q);
  assign sums_clear = (state_next != state_q) || restart || (in_cd && !cd_ready);

  // The slope window ends SLOPE_GUARD clocks before settle_done, so that the angle comparison
  // has left its pipeline when the trial ends. At CD_SETTLE = 1 it is empty.
  assign slope_end = {cfg_cd_settle, {TIMEOUT_UNIT_LOG2{1'b0}}} - SLOPE_GUARD_CLOCKS;
  assign slope_window = in_cd && cd_ready && (settle_q >= SLOPE_SKIP_CLOCKS) && (settle_q < slope_end);

  // below the slope limit the phase slopes decide, at and above it the tone must beat the
  // programmed one by an eighth, and the negative sign never wins at zero dispersion
  assign slope_rule = (cfg_cd_psnm > -SLOPE_PSNM_LIMIT) && (cfg_cd_psnm < SLOPE_PSNM_LIMIT);
  assign neg_better = (cfg_cd_psnm != 18'sd0) && tone_found &&
      (!pos_found_q || (slope_rule ? slope_neg_s6_q : ({1'b0, tone_sum_q} > tone_margin_q)));
  assign cd_decided = (state_q == SEQ_CD_NEG) && settle_done && (pos_found_q || tone_found);

  // tracking loss detectors
  assign pilot_words = cfg_pilot_k >> LOG2_S;
  assign pilot_gap = pilot_words + {2'b00, cfg_train_words} + 9'd1;
  assign pherr_any = (cpr_pherr_num != 5'd0);
  assign pherr_base = ((pherr_cnt_q != 8'd0) && (pherr_gap_q <= pilot_gap)) ? pherr_cnt_q : 8'd0;
  assign pherr_sum = {1'b0, pherr_base} + {4'd0, cpr_pherr_num};
  assign pherr_cnt_next = pherr_sum[8] ? 8'hFF : pherr_sum[7:0];
  assign sing_cnt_next = ((sing_cnt_q != 8'd0) && (sing_gap_q <= SING_WINDOW)) ?
      ((sing_cnt_q == 8'hFF) ? sing_cnt_q : sing_cnt_q + 8'd1) : 8'd1;
  assign pherr_loss = pherr_any && (pherr_cnt_next >= cfg_pherr_count);
  assign sing_loss = ea_singular && (sing_cnt_next >= cfg_sing_count);
  assign tone_loss = (tr_tone < cfg_tone_min);
  assign loss = tracking &&
      (!fs_lock || !tr_lock || pherr_loss || sing_loss || tone_loss || ic_underrun || ea_center_fault);

  // blind dispersion scan, which replaces both sign trials
  assign scan_run = (state_q == SEQ_CD_POS) && scan_mode_q && (state_next == SEQ_CD_POS) && !restart;
  assign scan_decided = scan_done && (scan_best_tone >= cfg_tone_min);

  kb_ctl_scan #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .scan_run(scan_run),
      .cfg_cd_settle(cfg_cd_settle),
      .cd_ready(cd_ready),
      .tr_tone(tr_tone),
      .scan_psnm(scan_psnm),
      .scan_next(scan_next),
      .scan_done(scan_done),
      .scan_best_psnm(scan_best_psnm),
      .scan_best_tone(scan_best_tone)
  );

  // step completion
  always @(*) begin
    case (state_q)
      SEQ_CD_POS: step_done = scan_mode_q ? scan_done : settle_done;
      SEQ_CD_NEG: step_done = settle_done;
      SEQ_TIMING: step_done = tr_lock;
      SEQ_CMA: step_done = ea_conv && cma_armed_q;
      SEQ_FRAME: step_done = fs_lock;
      SEQ_FREQ: step_done = fr_lock;
      SEQ_PHASE: step_done = cpr_lock;
      SEQ_SWITCH: step_done = settle_done && fs_lock && cpr_lock;
      default: step_done = 1'b0;
    endcase
  end

  // failures from CMA on go back to CMA while timing holds
  // A failure in the seed clock restarts from the dispersion trials instead, so the seed stays a
  // single pulse.
  assign fallback_ok = (state_q >= SEQ_CMA) && tr_lock && !tone_loss && !ic_underrun && !seq_restart_req &&
      !seed_q && (fallback_cnt_q != FALLBACK_MAX);
  assign fallback = restart && fallback_ok;
  assign full_restart = restart && !fallback_ok;

  // next state
  always @(*) begin
    state_next = state_q;
    restart = 1'b0;
    ev_timeout = 1'b0;
    if (!seq_enable) begin
      state_next = SEQ_IDLE;
    end else if (!seq_cfg_loaded) begin
      state_next = SEQ_WAIT_CFG;
    end else if (!running) begin
      state_next = SEQ_CD_POS;
    end else if (ic_underrun || seq_restart_req || loss || ea_center_fault) begin
      state_next = fallback_ok ? SEQ_CMA : SEQ_CD_POS;
      restart = 1'b1;
      ev_timeout = step_expired && !step_done;
    end else if (step_done && (state_q == SEQ_CD_POS) && scan_mode_q && !scan_decided) begin
      // a scan that finds no tone fails like a timeout
      state_next = SEQ_CD_POS;
      restart = 1'b1;
      ev_timeout = 1'b1;
    end else if (step_done && !(step_expired && (state_q == SEQ_CD_POS) && !scan_mode_q)) begin
      case (state_q)
        SEQ_CD_POS: state_next = scan_mode_q ? SEQ_TIMING : SEQ_CD_NEG;
        SEQ_CD_NEG: state_next = cd_decided ? SEQ_TIMING : SEQ_CD_POS;
        SEQ_TIMING: state_next = SEQ_CMA;
        SEQ_CMA: state_next = SEQ_FRAME;
        SEQ_FRAME: state_next = SEQ_FREQ;
        SEQ_FREQ: state_next = SEQ_PHASE;
        SEQ_PHASE: state_next = SEQ_SWITCH;
        SEQ_SWITCH: state_next = SEQ_TRACK;
        default: state_next = state_q;
      endcase
    end else if (step_expired) begin
      state_next = fallback_ok ? SEQ_CMA : SEQ_CD_POS;
      restart = 1'b1;
      ev_timeout = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      step_timer_q <= {TIMER_W{1'b0}};
      settle_q <= {TIMER_W{1'b0}};
      tone_sum_q <= {TONE_SUM_W{1'b0}};
      tone_floor_q <= {TONE_SUM_W{1'b0}};
      tone_margin_q <= {(TONE_SUM_W + 1) {1'b0}};
      pos_found_q <= 1'b0;
      cd_neg_q <= 1'b0;
      seed_q <= 1'b0;
      scan_mode_q <= 1'b0;
      center_fault_q <= 1'b0;
      cma_armed_q <= 1'b0;
      fallback_cnt_q <= 2'd0;
    end else begin
      state_q <= state_next;
      seed_q  <= (state_next == SEQ_CMA) && ((state_q != SEQ_CMA) || fallback);

      if (!running || full_restart) begin
        fallback_cnt_q <= 2'd0;
      end else if (fallback) begin
        fallback_cnt_q <= fallback_cnt_q + 2'd1;
      end

      // the two dispersion trials form one step with one timer, a scan restarts it per candidate
      if (restart || !running || scan_next || (state_next != state_q &&
          !(state_next == SEQ_CD_NEG || (state_next == SEQ_CD_POS && state_q == SEQ_CD_NEG)))) begin
        step_timer_q <= {TIMER_W{1'b0}};
      end else if (!tracking) begin
        step_timer_q <= step_timer_q + 1'b1;
      end

      if (sums_clear) begin
        settle_q <= {TIMER_W{1'b0}};
        tone_sum_q <= {TONE_SUM_W{1'b0}};
        tone_floor_q <= {TONE_SUM_W{1'b0}};
      end else begin
        if (!settle_done) begin
          settle_q <= settle_q + 1'b1;
        end
        if (tone_window) begin
          tone_sum_q   <= tone_sum_q + {{(TONE_SUM_W - 16) {1'b0}}, tr_tone};
          tone_floor_q <= tone_floor_q + {{(TONE_SUM_W - 16) {1'b0}}, cfg_tone_min};
        end
      end

      if (state_q == SEQ_CD_POS && settle_done) begin
        tone_margin_q <= {1'b0, tone_sum_q} + {4'd0, tone_sum_q[TONE_SUM_W-1:3]};
        pos_found_q   <= tone_found;
      end

      if (state_next == SEQ_IDLE || state_next == SEQ_WAIT_CFG || full_restart) begin
        cd_neg_q <= 1'b0;
      end else if (cd_decided) begin
        cd_neg_q <= neg_better;
      end

      if (step_entry) begin
        scan_mode_q <= cfg_cd_scan;
      end

      // The flag can still show the last solution, or the error seen in hold, until the seed has
      // reached the adaptation unit. The step therefore ends only on a flag that was low after
      // its first SEED_WAIT clocks, which leaves room for a register on the seed.
      if (state_q != SEQ_CMA || fallback) begin
        cma_armed_q <= 1'b0;
      end else if (!ea_conv && (step_timer_q >= SEED_WAIT)) begin
        cma_armed_q <= 1'b1;
      end

      if (running && ea_center_fault) begin
        center_fault_q <= 1'b1;
      end else if ((state_q == SEQ_SWITCH) && (state_next == SEQ_TRACK)) begin
        center_fault_q <= 1'b0;
      end
    end
  end

  // phase slope sums of the sign trial
  function automatic signed [SLOPE_SUM_W-1:0] slope_add;
    input signed [SLOPE_SUM_W-1:0] sum;
    input signed [SLOPE_W-1:0] value;
    reg signed [SLOPE_SUM_W:0] total;
    begin
      total = {sum[SLOPE_SUM_W-1], sum} + {{(SLOPE_SUM_W + 1 - SLOPE_W) {value[SLOPE_W-1]}}, value};
      if (total[SLOPE_SUM_W] != total[SLOPE_SUM_W-1]) begin
        slope_add = total[SLOPE_SUM_W] ? SLOPE_SUM_MIN : SLOPE_SUM_MAX;
      end else begin
        slope_add = total[SLOPE_SUM_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_re_q <= {SLOPE_W{1'b0}};
      slope_im_q <= {SLOPE_W{1'b0}};
      slope_add_q <= 1'b0;
      slope_sum_re_q <= {SLOPE_SUM_W{1'b0}};
      slope_sum_im_q <= {SLOPE_SUM_W{1'b0}};
    end else begin
      slope_re_q  <= tr_slope_re;
      slope_im_q  <= tr_slope_im;
      slope_add_q <= slope_window && !sums_clear;
      if (sums_clear) begin
        slope_sum_re_q <= {SLOPE_SUM_W{1'b0}};
        slope_sum_im_q <= {SLOPE_SUM_W{1'b0}};
      end else if (slope_add_q) begin
        slope_sum_re_q <= slope_add(slope_sum_re_q, slope_re_q);
        slope_sum_im_q <= slope_add(slope_sum_im_q, slope_im_q);
      end
    end
  end

  // smallest shift that brings both sums into SLOPE_NORM_W signed bits
  reg [SLOPE_SHIFT_W-1:0] slope_shift;
  wire [SLOPE_SUM_W-2:0] slope_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SLOPE_SUM_W-1:0] slope_re_scaled;
  wire signed [SLOPE_SUM_W-1:0] slope_im_scaled;
  integer shift_value;
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  assign slope_bits = (slope_sum_re_q[SLOPE_SUM_W-2:0] ^ {(SLOPE_SUM_W - 1) {slope_sum_re_q[SLOPE_SUM_W-1]}}) |
      (slope_sum_im_q[SLOPE_SUM_W-2:0] ^ {(SLOPE_SUM_W - 1) {slope_sum_im_q[SLOPE_SUM_W-1]}});

  always @(*) begin
    slope_shift = {SLOPE_SHIFT_W{1'b0}};
    shift_value = 0;
    for (bit_index = SLOPE_NORM_W - 1; bit_index < SLOPE_SUM_W - 1; bit_index = bit_index + 1) begin
      if (slope_bits[bit_index]) begin
        shift_value = bit_index - (SLOPE_NORM_W - 2);
        slope_shift = shift_value[SLOPE_SHIFT_W-1:0];
      end
    end
  end

  assign slope_re_scaled = slope_re_s1_q >>> slope_shift_s1_q;
  assign slope_im_scaled = slope_im_s1_q >>> slope_shift_s1_q;

  // The negative vector is folded to the upper half plane and turned by plus the margin. The
  // products are formed with the signed imaginary part, whose sign then picks add or subtract.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ SLOPE_PROD_W:0] rot_re_sum;
  wire signed [ SLOPE_PROD_W:0] rot_im_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SLOPE_CROSS_W:0] slope_cross;

  assign rot_re_sum = slope_im_neg_s3_q ? rot_re_cos_s3_q + rot_im_sin_s3_q : rot_re_cos_s3_q - rot_im_sin_s3_q;
  assign rot_im_sum = slope_im_neg_s3_q ? rot_re_sin_s3_q - rot_im_cos_s3_q : rot_re_sin_s3_q + rot_im_cos_s3_q;
  assign slope_cross = cross_re_s5_q - cross_im_s5_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_re_s1_q <= {SLOPE_SUM_W{1'b0}};
      slope_im_s1_q <= {SLOPE_SUM_W{1'b0}};
      slope_shift_s1_q <= {SLOPE_SHIFT_W{1'b0}};
      slope_re_s2_q <= {SLOPE_NORM_W{1'b0}};
      slope_im_s2_q <= {SLOPE_NORM_W{1'b0}};
      slope_re_s3_q <= {SLOPE_NORM_W{1'b0}};
      slope_mag_s3_q <= {SLOPE_MAG_W{1'b0}};
      slope_im_neg_s3_q <= 1'b0;
      rot_re_cos_s3_q <= {SLOPE_PROD_W{1'b0}};
      rot_im_sin_s3_q <= {SLOPE_PROD_W{1'b0}};
      rot_re_sin_s3_q <= {SLOPE_PROD_W{1'b0}};
      rot_im_cos_s3_q <= {SLOPE_PROD_W{1'b0}};
      rot_re_s4_q <= {SLOPE_ROT_W{1'b0}};
      rot_im_s4_q <= {SLOPE_ROT_W{1'b0}};
      cross_re_s5_q <= {SLOPE_CROSS_W{1'b0}};
      cross_im_s5_q <= {SLOPE_CROSS_W{1'b0}};
      rot_up_s5_q <= 1'b0;
      slope_neg_s6_q <= 1'b0;
      pos_re_q <= {SLOPE_NORM_W{1'b0}};
      pos_mag_q <= {SLOPE_MAG_W{1'b0}};
    end else begin
      slope_re_s1_q <= slope_sum_re_q;
      slope_im_s1_q <= slope_sum_im_q;
      slope_shift_s1_q <= slope_shift;

      slope_re_s2_q <= slope_re_scaled[SLOPE_NORM_W-1:0];
      slope_im_s2_q <= slope_im_scaled[SLOPE_NORM_W-1:0];

      slope_re_s3_q <= slope_re_s2_q;
      slope_mag_s3_q <= slope_im_s2_q[SLOPE_NORM_W-1] ? -{slope_im_s2_q[SLOPE_NORM_W-1], slope_im_s2_q} :
          {slope_im_s2_q[SLOPE_NORM_W-1], slope_im_s2_q};
      slope_im_neg_s3_q <= slope_im_s2_q[SLOPE_NORM_W-1];
      rot_re_cos_s3_q <= slope_re_s2_q * SLOPE_COS;
      rot_im_sin_s3_q <= slope_im_s2_q * SLOPE_SIN;
      rot_re_sin_s3_q <= slope_re_s2_q * SLOPE_SIN;
      rot_im_cos_s3_q <= slope_im_s2_q * SLOPE_COS;

      rot_re_s4_q <= rot_re_sum[SLOPE_FRAC+SLOPE_ROT_W-1:SLOPE_FRAC];
      rot_im_s4_q <= rot_im_sum[SLOPE_FRAC+SLOPE_ROT_W-1:SLOPE_FRAC];

      cross_re_s5_q <= rot_re_s4_q * pos_mag_q;
      cross_im_s5_q <= rot_im_s4_q * pos_re_q;
      rot_up_s5_q <= !rot_im_s4_q[SLOPE_ROT_W-1];

      // The cross product orders the two angles only while the turned vector stays in the upper
      // half plane. Past it, the negative angle plus the margin exceeds every programmed angle.
      slope_neg_s6_q <= rot_up_s5_q && (slope_cross > 0);

      if (state_q == SEQ_CD_POS && settle_done) begin
        pos_re_q  <= slope_re_s3_q;
        pos_mag_q <= slope_mag_s3_q;
      end
    end
  end

  // the mode of the dispersion step is fixed at its entry
  assign step_entry = (state_next == SEQ_CD_POS) && (state_q != SEQ_CD_POS || restart);

  // loss counters run in tracking only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pherr_cnt_q <= 8'd0;
      pherr_gap_q <= {GAP_W{1'b0}};
      sing_cnt_q  <= 8'd0;
      sing_gap_q  <= {SING_GAP_W{1'b0}};
    end else if (!tracking) begin
      pherr_cnt_q <= 8'd0;
      pherr_gap_q <= {GAP_W{1'b0}};
      sing_cnt_q  <= 8'd0;
      sing_gap_q  <= {SING_GAP_W{1'b0}};
    end else begin
      if (pherr_any) begin
        pherr_cnt_q <= pherr_cnt_next;
        pherr_gap_q <= {{(GAP_W - 1) {1'b0}}, 1'b1};
      end else if (pherr_gap_q != {GAP_W{1'b1}}) begin
        pherr_gap_q <= pherr_gap_q + 1'b1;
      end
      if (ea_singular) begin
        sing_cnt_q <= sing_cnt_next;
        sing_gap_q <= {{(SING_GAP_W - 1) {1'b0}}, 1'b1};
      end else if (sing_gap_q != {SING_GAP_W{1'b1}}) begin
        sing_gap_q <= sing_gap_q + 1'b1;
      end
    end
  end

  // events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ev_lock <= 1'b0;
      seq_ev_loss <= 1'b0;
      seq_ev_timeout <= 1'b0;
      seq_ev_underrun <= 1'b0;
      seq_ev_cd_neg <= 1'b0;
      seq_ev_restart <= 1'b0;
      seq_ev_center <= 1'b0;
    end else begin
      seq_ev_lock <= (state_q == SEQ_SWITCH) && (state_next == SEQ_TRACK);
      seq_ev_loss <= seq_enable && seq_cfg_loaded && loss;
      seq_ev_timeout <= seq_enable && seq_cfg_loaded && ev_timeout;
      seq_ev_underrun <= seq_enable && seq_cfg_loaded && running && ic_underrun;
      seq_ev_cd_neg <= (state_next == SEQ_TIMING) && (state_q == SEQ_CD_NEG) && neg_better;
      seq_ev_restart <= seq_enable && seq_cfg_loaded && restart;
      seq_ev_center <= seq_enable && seq_cfg_loaded && running && ea_center_fault;
    end
  end

  // outputs
  assign seq_state = state_q;
  assign seq_run = running;
  assign seq_cd_neg = (state_q == SEQ_CD_NEG) ? 1'b1 : (state_q == SEQ_CD_POS) ? 1'b0 : cd_neg_q;
  assign seq_cd_psnm = (!running || !scan_mode_q) ? cfg_cd_psnm :
      (state_q == SEQ_CD_POS) ? scan_psnm : scan_best_psnm;
  assign seq_center_fault = center_fault_q;
  assign seq_tr_en = (state_q >= SEQ_TIMING);
  assign seq_ea_mode = (state_q >= SEQ_SWITCH) ? (cfg_track_rde ? EA_MODE_RDE : EA_MODE_DD) :
      (state_q >= SEQ_CMA) ? EA_MODE_CMA : EA_MODE_HOLD;
  assign seq_ea_seed = seed_q;
  assign seq_fs_en = (state_q >= SEQ_FRAME);
  assign seq_fr_en = (state_q >= SEQ_FREQ);
  assign seq_cpr_en = (state_q >= SEQ_PHASE);
  assign seq_dm_en = tracking;

endmodule
