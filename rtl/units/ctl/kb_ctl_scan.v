module kb_ctl_scan #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        scan_run,
    input wire [15:0] cfg_cd_settle,
    input wire        cd_ready,
    input wire [15:0] tr_tone,

    output reg signed [17:0] scan_psnm,
    output wire              scan_next,
    output reg               scan_done,
    output reg signed [17:0] scan_best_psnm,
    output reg        [15:0] scan_best_tone
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PSNM_W = 18;
  localparam integer CAND_W = PSNM_W + 1;
  localparam integer SETTLE_W = 16 + TIMEOUT_UNIT_LOG2;
  localparam integer COUNT_W = 8;

  // step sizes keep the largest offset from the tone peak within a quarter of its main lobe
  localparam integer LOG2_COARSE = (S == 32) ? 11 : 7;
  localparam integer LOG2_FINE = LOG2_COARSE - 2;
  localparam integer COARSE_SIDE = (CD_MAX_PSNM + (1 << LOG2_COARSE) - 1) >> LOG2_COARSE;
  localparam integer FINE_SIDE = 8;
  localparam integer COARSE_LAST = 2 * COARSE_SIDE;
  localparam integer FINE_LAST = 2 * FINE_SIDE;
  localparam integer COARSE_FIRST = -(COARSE_SIDE << LOG2_COARSE);

  // centre of the fine pass against the best coarse candidate, and its first candidate
  localparam signed [PSNM_W-1:0] SHIFT_ONE = 1 << LOG2_FINE;
  localparam signed [PSNM_W-1:0] SHIFT_TWO = 2 << LOG2_FINE;
  localparam integer NONE_FIRST = -(FINE_SIDE << LOG2_FINE);
  localparam integer UP_ONE_FIRST = -((FINE_SIDE - 1) << LOG2_FINE);
  localparam integer UP_TWO_FIRST = -((FINE_SIDE - 2) << LOG2_FINE);
  localparam integer DOWN_ONE_FIRST = -((FINE_SIDE + 1) << LOG2_FINE);
  localparam integer DOWN_TWO_FIRST = -((FINE_SIDE + 2) << LOG2_FINE);
  localparam signed [PSNM_W-1:0] FIRST_NONE = NONE_FIRST[PSNM_W-1:0];
  localparam signed [PSNM_W-1:0] FIRST_UP_ONE = UP_ONE_FIRST[PSNM_W-1:0];
  localparam signed [PSNM_W-1:0] FIRST_UP_TWO = UP_TWO_FIRST[PSNM_W-1:0];
  localparam signed [PSNM_W-1:0] FIRST_DOWN_ONE = DOWN_ONE_FIRST[PSNM_W-1:0];
  localparam signed [PSNM_W-1:0] FIRST_DOWN_TWO = DOWN_TWO_FIRST[PSNM_W-1:0];

  // tone sum over the second half of the settle time
  localparam integer SUM_W = 16 + SETTLE_W - 1;

  // log2 of a sum in LEAD_W integer and MANT_W fraction bits
  localparam integer LEAD_W = 6;
  localparam integer MANT_W = 8;
  localparam integer LOG_W = LEAD_W + MANT_W;
  localparam integer TOP_INDEX = SUM_W - 1;
  localparam [LEAD_W-1:0] TOP_BIT = TOP_INDEX[LEAD_W-1:0];

  // Compensating D ps/nm smears the ends of each transform block and lowers the tone of the signal
  // whatever the residual, a little faster than linearly in D. The loss is added back to the log as
  // (A D + B D^2 / 2^12) / 2^16, because on the flat top of the curve it pulls the peak towards
  // zero by up to 1,000 ps/nm at roll-off 0.1. The noise floor of the tone does not lose, so the
  // fine sums have the smallest coarse sum taken off first and the term is the block loss itself.
  localparam [12:0] LOSS_LINEAR = (S == 32) ? 13'd945 : 13'd3601;
  localparam [9:0] LOSS_SQUARE = (S == 32) ? 10'd39 : 10'd869;
  localparam integer ABS_W = 15;
  localparam integer SQUARE_W = 2 * ABS_W - 12;
  localparam integer LOSS_ACC_W = 28;

  // fit sums and the serial divider
  localparam integer S1_W = LOG_W + 8;
  localparam integer S2_W = LOG_W + 10;
  localparam integer QUOT_W = LOG2_FINE + 4;
  localparam integer NUM_W = S1_W + 4 + LOG2_FINE;
  localparam integer DIV_W = S2_W + QUOT_W;
  localparam integer DRAIN = 5;
  localparam integer DRAIN_INDEX = DRAIN - 1;
  localparam integer QUOT_INDEX = QUOT_W - 1;
  localparam [4:0] DRAIN_LAST = DRAIN_INDEX[4:0];
  localparam [4:0] QUOT_LAST = QUOT_INDEX[4:0];

  // A vertex more than 5F from the centre has the peak near the edge of the window, where the log
  // of the tone is no longer quadratic. The fine candidate with the largest log is kept then.
  localparam integer FIT_REACH = 5 << LOG2_FINE;

  localparam [2:0] FIT_IDLE = 3'd0;
  localparam [2:0] FIT_DRAIN = 3'd1;
  localparam [2:0] FIT_LOAD = 3'd2;
  localparam [2:0] FIT_DIVIDE = 3'd3;
  localparam [2:0] FIT_APPLY = 3'd4;
  localparam [2:0] FIT_DONE = 3'd5;

  reg [CAND_W-1:0] cand_q;
  reg [COUNT_W-1:0] count_q;
  reg fine_q;
  reg [4:0] wait_q;
  reg turn_q;
  reg ended_q;
  reg [SETTLE_W-1:0] settle_q;
  reg [SUM_W-1:0] sum_q;
  reg signed [PSNM_W-1:0] center_q;

  reg [2:0] fit_valid_q;
  reg [2:0] fit_first_q;
  reg [2:0] fit_last_q;
  reg [SUM_W-1:0] fit_sum_q;
  reg [15:0] fit_tone_q;
  reg signed [PSNM_W-1:0] fit_psnm_q;
  reg [4:0] fit_index_q;
  reg [4:0] fit_index_q2;
  reg [4:0] fit_index_q3;
  reg [LEAD_W-1:0] fit_lead_q;
  reg [MANT_W-1:0] fit_mant_q;
  reg [LOG_W-1:0] fit_loss_q;
  reg [LOG_W-1:0] fit_loss_q2;
  reg [LOG_W-1:0] fit_log_q;
  reg [LOG_W-1:0] top_log_q;
  reg signed [PSNM_W-1:0] top_psnm_q;
  reg [15:0] top_tone_q;
  reg signed [PSNM_W-1:0] center_offset_q;
  reg signed [PSNM_W-1:0] center_first_q;

  wire summing;
  wire sample;
  wire last;
  wire signed [31:0] top_wide;
  wire signed [31:0] cand_wide;
  wire signed [31:0] next_wide;
  wire [CAND_W-1:0] first_cand;
  wire signed [PSNM_W-1:0] first_psnm;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] fine_center;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CAND_W-1:0] fine_first;

  // candidates are worked in 32 bits and kept in 19, the adders trim to the kept width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [PSNM_W-1:0] clamp(input signed [31:0] value);
    reg signed [31:0] limited;
    begin
      if (value > CD_MAX_PSNM) begin
        limited = CD_MAX_PSNM;
      end else if (value < -CD_MAX_PSNM) begin
        limited = -CD_MAX_PSNM;
      end else begin
        limited = value;
      end
      clamp = limited[PSNM_W-1:0];
    end
  endfunction

  function automatic [CAND_W-1:0] narrow(input signed [31:0] value);
    begin
      narrow = value[CAND_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_cand = narrow(COARSE_FIRST);
  assign first_psnm = clamp(COARSE_FIRST);
  assign cand_wide = {{(32 - CAND_W) {cand_q[CAND_W-1]}}, cand_q};
  assign next_wide = cand_wide + (fine_q ? (1 << LOG2_FINE) : (1 << LOG2_COARSE));

  // tone summed from half the settle time, sampled at its end
  assign summing = cd_ready && (settle_q[SETTLE_W-1:TIMEOUT_UNIT_LOG2-1] >= {1'b0, cfg_cd_settle});
  assign sample = scan_run && !ended_q && !turn_q && (wait_q == 5'd0) && cd_ready &&
      (settle_q[SETTLE_W-1:TIMEOUT_UNIT_LOG2] == cfg_cd_settle);
  assign last = fine_q ? ({{(32 - COUNT_W) {1'b0}}, count_q} == FINE_LAST) :
      ({{(32 - COUNT_W) {1'b0}}, count_q} == COARSE_LAST);
  assign scan_next = (sample && !last) || turn_q;

  // The fine pass waits for the log of the last coarse sum and the centring step worked from it,
  // so that the compare and the centring are not one path. At a range end it runs past the range
  // by up to the half window, so that the fit sees both sides of the peak.
  assign top_wide = {{(32 - PSNM_W) {top_psnm_q[PSNM_W-1]}}, top_psnm_q};
  assign fine_center = top_wide + {{(32 - PSNM_W) {center_offset_q[PSNM_W-1]}}, center_offset_q};
  assign fine_first = narrow(
      top_wide + {{(32 - PSNM_W) {center_first_q[PSNM_W-1]}}, center_first_q}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= first_cand;
      scan_psnm <= first_psnm;
      count_q <= {COUNT_W{1'b0}};
      fine_q <= 1'b0;
      wait_q <= 5'd0;
      turn_q <= 1'b0;
      ended_q <= 1'b0;
      center_q <= {PSNM_W{1'b0}};
    end else begin
      wait_q <= {wait_q[3:0], 1'b0};

      if (!scan_run) begin
        cand_q <= first_cand;
        scan_psnm <= first_psnm;
        count_q <= {COUNT_W{1'b0}};
        fine_q <= 1'b0;
        wait_q <= 5'd0;
        turn_q <= 1'b0;
        ended_q <= 1'b0;
      end else if (turn_q) begin
        cand_q <= fine_first;
        scan_psnm <= fine_first[PSNM_W-1:0];
        center_q <= fine_center[PSNM_W-1:0];
        count_q <= {COUNT_W{1'b0}};
        fine_q <= 1'b1;
        turn_q <= 1'b0;
      end else if (wait_q[4]) begin
        turn_q <= 1'b1;
      end else if (sample) begin
        if (last && fine_q) begin
          ended_q <= 1'b1;
        end else if (last) begin
          wait_q <= 5'd1;
        end else begin
          cand_q <= narrow(next_wide);
          scan_psnm <= fine_q ? next_wide[PSNM_W-1:0] : clamp(next_wide);
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // settle counter and tone sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= {SETTLE_W{1'b0}};
      sum_q <= {SUM_W{1'b0}};
    end else if (!scan_run || sample || turn_q || !cd_ready) begin
      settle_q <= {SETTLE_W{1'b0}};
      sum_q <= {SUM_W{1'b0}};
    end else if (!ended_q) begin
      settle_q <= settle_q + 1'b1;
      if (summing) begin
        sum_q <= sum_q + {{(SUM_W - 16) {1'b0}}, tr_tone};
      end
    end
  end

  // smallest coarse sum, the noise floor of the tone, taken off every fine sum
  reg  [SUM_W-1:0] floor_q;
  wire [  SUM_W:0] sum_above = {1'b0, sum_q} - {1'b0, floor_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q <= {SUM_W{1'b0}};
    end else if (fit_valid_q[0] && !fine_q && (fit_first_q[0] || fit_sum_q < floor_q)) begin
      floor_q <= fit_sum_q;
    end
  end

  // log2 of each sum
  reg [LEAD_W-1:0] fit_lead;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] fit_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  always @(*) begin
    fit_lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (fit_sum_q[bit_index]) begin
        fit_lead = bit_index[LEAD_W-1:0];
      end
    end
    fit_norm = fit_sum_q << (TOP_BIT - fit_lead);
  end

  // Loss term of the candidate on show, in four steps that run every clock. A candidate is held
  // for at least 64 clocks before its sample, so the term has settled when the sum is taken.
  reg [ABS_W-1:0] loss_abs_q;
  reg [SQUARE_W-1:0] loss_square_q;
  reg [LOSS_ACC_W-1:0] loss_linear_q;
  reg [LOSS_ACC_W-1:0] loss_linear_q2;
  reg [LOSS_ACC_W-1:0] loss_weighted_q;
  reg [LOG_W-1:0] loss_q;

  // candidates stay within 2^15 ps/nm, and the term within 2^10
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PSNM_W-1:0] loss_abs = scan_psnm[PSNM_W-1] ? -scan_psnm : scan_psnm;
  wire [2*ABS_W-1:0] loss_square = loss_abs_q * loss_abs_q;
  wire [LOSS_ACC_W-1:0] loss_sum = loss_linear_q2 + loss_weighted_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_abs_q <= {ABS_W{1'b0}};
      loss_square_q <= {SQUARE_W{1'b0}};
      loss_linear_q <= {LOSS_ACC_W{1'b0}};
      loss_linear_q2 <= {LOSS_ACC_W{1'b0}};
      loss_weighted_q <= {LOSS_ACC_W{1'b0}};
      loss_q <= {LOG_W{1'b0}};
    end else begin
      loss_abs_q <= loss_abs[ABS_W-1:0];
      loss_square_q <= loss_square[2*ABS_W-1:12];
      loss_linear_q <= loss_abs_q * LOSS_LINEAR;
      loss_linear_q2 <= loss_linear_q;
      loss_weighted_q <= loss_square_q * LOSS_SQUARE;
      loss_q <= {{(LOG_W + 16 - LOSS_ACC_W) {1'b0}}, loss_sum[LOSS_ACC_W-1:16]};
    end
  end

  // log2(1 + m) is taken as m + 11/32 m (1 - m), within 0.012 of the true value
  wire [MANT_W:0] fit_rest = {1'b1, {MANT_W{1'b0}}} - {1'b0, fit_mant_q};
  wire [2*MANT_W:0] fit_bend = fit_mant_q * fit_rest;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MANT_W+4:0] fit_bend_scaled = fit_bend * 4'd11;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOG_W-1:0] fit_log = {fit_lead_q, fit_mant_q} +
      {{(LOG_W - 8) {1'b0}}, fit_bend_scaled[2*MANT_W+4:2*MANT_W-3]} + fit_loss_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_valid_q <= 3'd0;
      fit_first_q <= 3'd0;
      fit_last_q <= 3'd0;
      fit_sum_q <= {SUM_W{1'b0}};
      fit_tone_q <= 16'd0;
      fit_psnm_q <= {PSNM_W{1'b0}};
      fit_index_q <= 5'd0;
      fit_index_q2 <= 5'd0;
      fit_index_q3 <= 5'd0;
      fit_lead_q <= {LEAD_W{1'b0}};
      fit_mant_q <= {MANT_W{1'b0}};
      fit_loss_q <= {LOG_W{1'b0}};
      fit_loss_q2 <= {LOG_W{1'b0}};
      fit_log_q <= {LOG_W{1'b0}};
    end else begin
      fit_valid_q <= {fit_valid_q[1:0], sample};
      fit_first_q <= {fit_first_q[1:0], count_q == {COUNT_W{1'b0}}};
      fit_last_q  <= {fit_last_q[1:0], last};
      if (sample) begin
        fit_sum_q   <= !fine_q ? sum_q : sum_above[SUM_W] ? {SUM_W{1'b0}} : sum_above[SUM_W-1:0];
        fit_tone_q  <= tr_tone;
        fit_psnm_q  <= scan_psnm;
        fit_index_q <= count_q[4:0];
        fit_loss_q  <= loss_q;
      end
      fit_lead_q <= fit_lead;
      fit_mant_q <= fit_norm[SUM_W-2-:MANT_W];
      fit_loss_q2 <= fit_loss_q;
      fit_index_q2 <= fit_index_q;
      fit_log_q <= fit_log;
      fit_index_q3 <= fit_index_q2;
    end
  end

  // candidate of each pass with the largest log, the first of equal ones
  wire top_take = fit_valid_q[2] && (fit_first_q[2] || fit_log_q > top_log_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_log_q  <= {LOG_W{1'b0}};
      top_psnm_q <= {PSNM_W{1'b0}};
      top_tone_q <= 16'd0;
    end else if (top_take) begin
      top_log_q  <= fit_log_q;
      top_psnm_q <= fit_psnm_q;
      top_tone_q <= fit_tone_q;
    end
  end

  // Logs of the coarse neighbours of the best candidate. The range limits the end candidates, so
  // they are closer than C to their neighbours and are not used.
  reg [LOG_W-1:0] prev_log_q;
  reg prev_first_q;
  reg [LOG_W-1:0] minus_log_q;
  reg [LOG_W-1:0] plus_log_q;
  reg minus_valid_q;
  reg plus_valid_q;
  reg plus_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_log_q <= {LOG_W{1'b0}};
      prev_first_q <= 1'b0;
      minus_log_q <= {LOG_W{1'b0}};
      plus_log_q <= {LOG_W{1'b0}};
      minus_valid_q <= 1'b0;
      plus_valid_q <= 1'b0;
      plus_pending_q <= 1'b0;
    end else if (fit_valid_q[2] && !fine_q) begin
      prev_log_q   <= fit_log_q;
      prev_first_q <= fit_first_q[2];
      if (top_take) begin
        minus_log_q <= prev_log_q;
        minus_valid_q <= !fit_first_q[2] && !prev_first_q;
        plus_valid_q <= 1'b0;
        plus_pending_q <= 1'b1;
      end else if (plus_pending_q) begin
        plus_log_q <= fit_log_q;
        plus_valid_q <= !fit_last_q[2];
        plus_pending_q <= 1'b0;
      end
    end
  end

  // The fine pass is centred on the vertex of the coarse parabola through the best candidate and its
  // neighbours, rounded to a fine step and limited to two. The fit is least biased with the peak near
  // the middle of its window, because the log of the tone is not a parabola out to its edges.
  reg [LOG_W-1:0] center_diff_q;
  reg center_negative_q;
  reg [LOG_W+1:0] center_curve_q;
  reg center_known_q;

  wire [LOG_W+1:0] center_curve = {1'b0, top_log_q, 1'b0} - {2'b00, minus_log_q} - {2'b00, plus_log_q};
  wire [LOG_W+3:0] center_four = {2'b00, center_diff_q, 2'b00};
  wire [LOG_W+3:0] center_three = {2'b00, center_curve_q} + {1'b0, center_curve_q, 1'b0};
  wire center_none = !center_known_q || (center_four <= {2'b00, center_curve_q});
  wire center_one = center_four <= center_three;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      center_diff_q <= {LOG_W{1'b0}};
      center_negative_q <= 1'b0;
      center_curve_q <= {(LOG_W + 2) {1'b0}};
      center_known_q <= 1'b0;
      center_offset_q <= {PSNM_W{1'b0}};
      center_first_q <= FIRST_NONE;
    end else begin
      center_negative_q <= minus_log_q > plus_log_q;
      center_diff_q <= (minus_log_q > plus_log_q) ? minus_log_q - plus_log_q : plus_log_q - minus_log_q;
      center_curve_q <= center_curve;
      center_known_q <= minus_valid_q && plus_valid_q;
      if (center_none) begin
        center_offset_q <= {PSNM_W{1'b0}};
        center_first_q  <= FIRST_NONE;
      end else if (center_one) begin
        center_offset_q <= center_negative_q ? -SHIFT_ONE : SHIFT_ONE;
        center_first_q  <= center_negative_q ? FIRST_DOWN_ONE : FIRST_UP_ONE;
      end else begin
        center_offset_q <= center_negative_q ? -SHIFT_TWO : SHIFT_TWO;
        center_first_q  <= center_negative_q ? FIRST_DOWN_TWO : FIRST_UP_TWO;
      end
    end
  end

  // weights j and j^2 - 24 of a quadratic fit over j = -8 to 8
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [5:0] fit_linear_wide = $signed({1'b0, fit_index_q3}) - 6'sd8;
  wire signed [7:0] fit_square_wide = fit_linear_wide * fit_linear_wide - 8'sd24;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [4:0] fit_linear = fit_linear_wide[4:0];
  wire signed [6:0] fit_square = fit_square_wide[6:0];

  reg signed [S1_W-1:0] fit_term1_q;
  reg signed [S2_W-1:0] fit_term2_q;
  reg fit_term_valid_q;
  reg signed [S1_W-1:0] fit_s1_q;
  reg signed [S2_W-1:0] fit_s2_q;
  wire signed [LOG_W:0] fit_log_signed = {1'b0, fit_log_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_term1_q <= {S1_W{1'b0}};
      fit_term2_q <= {S2_W{1'b0}};
      fit_term_valid_q <= 1'b0;
      fit_s1_q <= {S1_W{1'b0}};
      fit_s2_q <= {S2_W{1'b0}};
    end else begin
      fit_term1_q <= fit_log_signed * fit_linear;
      fit_term2_q <= fit_log_signed * fit_square;
      fit_term_valid_q <= fit_valid_q[2] && fine_q;
      if (turn_q) begin
        fit_s1_q <= {S1_W{1'b0}};
        fit_s2_q <= {S2_W{1'b0}};
      end else if (fit_term_valid_q) begin
        fit_s1_q <= fit_s1_q + fit_term1_q;
        fit_s2_q <= fit_s2_q + fit_term2_q;
      end
    end
  end

  // vertex offset 19/2 x F x S1 / -S2, one quotient bit per clock
  reg [2:0] fit_state_q;
  reg [4:0] fit_step_q;
  reg fit_negative_q;
  reg fit_curved_q;
  reg [NUM_W-1:0] fit_rem_q;
  reg [DIV_W-1:0] fit_div_q;
  reg [QUOT_W-1:0] fit_quot_q;

  wire [S1_W-1:0] fit_s1_abs = fit_s1_q[S1_W-1] ? -fit_s1_q : fit_s1_q;
  wire [S2_W-1:0] fit_s2_neg = -fit_s2_q;
  wire [NUM_W-1:0] fit_s1_wide = {{(NUM_W - S1_W) {1'b0}}, fit_s1_abs};
  wire [NUM_W-1:0] fit_num = ((fit_s1_wide << 4) + (fit_s1_wide << 1) + fit_s1_wide) << (LOG2_FINE - 1);
  wire fit_fits = {{(DIV_W - NUM_W) {1'b0}}, fit_rem_q} >= fit_div_q;
  wire fit_usable = fit_curved_q && ({{(32 - QUOT_W) {1'b0}}, fit_quot_q} <= FIT_REACH);
  wire signed [PSNM_W:0] fit_magnitude = {{(PSNM_W - QUOT_W + 1) {1'b0}}, fit_quot_q};
  wire signed [PSNM_W:0] fit_offset = fit_negative_q ? -fit_magnitude : fit_magnitude;

  // the remainder stays below the divisor, and the result lies inside the range
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIV_W-1:0] fit_rem_wide = {{(DIV_W - NUM_W) {1'b0}}, fit_rem_q} - fit_div_q;
  wire signed [PSNM_W:0] fit_result = center_q + fit_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [31:0] fit_result_wide = {{(31 - PSNM_W) {fit_result[PSNM_W]}}, fit_result};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_state_q <= FIT_IDLE;
      fit_step_q <= 5'd0;
      fit_negative_q <= 1'b0;
      fit_curved_q <= 1'b0;
      fit_rem_q <= {NUM_W{1'b0}};
      fit_div_q <= {DIV_W{1'b0}};
      fit_quot_q <= {QUOT_W{1'b0}};
      scan_done <= 1'b0;
      scan_best_psnm <= {PSNM_W{1'b0}};
      scan_best_tone <= 16'd0;
    end else begin
      scan_done <= 1'b0;

      if (!scan_run) begin
        fit_state_q <= FIT_IDLE;
      end else begin
        case (fit_state_q)
          FIT_IDLE: begin
            if (sample && last && fine_q) begin
              fit_state_q <= FIT_DRAIN;
              fit_step_q  <= 5'd0;
            end
          end
          FIT_DRAIN: begin
            fit_step_q <= fit_step_q + 1'b1;
            if (fit_step_q == DRAIN_LAST) begin
              fit_state_q <= FIT_LOAD;
            end
          end
          FIT_LOAD: begin
            fit_negative_q <= fit_s1_q[S1_W-1];
            fit_curved_q <= fit_s2_q[S2_W-1];
            fit_rem_q <= fit_num;
            fit_div_q <= {{(DIV_W - S2_W) {1'b0}}, fit_s2_neg} << (QUOT_W - 1);
            fit_quot_q <= {QUOT_W{1'b0}};
            fit_step_q <= 5'd0;
            fit_state_q <= FIT_DIVIDE;
          end
          FIT_DIVIDE: begin
            if (fit_fits) begin
              fit_rem_q <= fit_rem_wide[NUM_W-1:0];
            end
            fit_quot_q <= {fit_quot_q[QUOT_W-2:0], fit_fits};
            fit_div_q  <= fit_div_q >> 1;
            fit_step_q <= fit_step_q + 1'b1;
            if (fit_step_q == QUOT_LAST) begin
              fit_state_q <= FIT_APPLY;
            end
          end
          FIT_APPLY: begin
            scan_best_psnm <= fit_usable ? clamp(fit_result_wide) : clamp(top_wide);
            scan_best_tone <= top_tone_q;
            scan_done <= 1'b1;
            fit_state_q <= FIT_DONE;
          end
          default: begin
          end
        endcase
      end
    end
  end

endmodule
