module kb_ea_pmd (
    clk,
    rst_n,
    skew,
    taps_valid,
    taps_last,
    taps_near,
    span_low,
    span_high,
    moments_valid,
    dgd
);

  parameter integer SYMS_PER_CLK = 32;

  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CW = FFT_W;
  localparam integer NEAR = 32;
  localparam integer INDEX_W = 5;
  localparam integer READ_W = INDEX_W + 1;
  localparam integer STEP_W = READ_W + 1;
  localparam integer POS_W = INDEX_W + 1;
  localparam integer SPAN_W = 6;
  localparam integer SKEW_W = LOG2_S + 2;
  localparam integer PROD_W = 2 * CW;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer WEIGHT_W = SUM_W + POS_W;
  localparam integer E_W = SUM_W + INDEX_W + 1;
  localparam integer ACC_W = WEIGHT_W + INDEX_W + 2;
  localparam integer FRAC = 16;
  localparam integer Q_W = 24;
  localparam integer COUNT_W = 5;
  localparam integer NUM_W = ACC_W + FRAC;
  localparam integer OP_FRAC = 12;
  localparam integer OP_W = Q_W - FRAC + OP_FRAC + 2;
  localparam integer VAR_ACC_W = 2 * OP_W + 1;
  localparam integer VAR_W = 28;
  localparam integer ROOT_W = 14;
  localparam integer DGD_W = 16;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SUM = 3'd1;
  localparam [2:0] ST_DIVIDE = 3'd2;
  localparam [2:0] ST_PRODUCT = 3'd3;
  localparam [2:0] ST_ROOT = 3'd4;

  // The band filter (1, 4, 6, 4, 1) / 16 reaches two taps to each side, so each column is read from
  // two positions before the first tap to two past the last. The cross column starts shifted by the
  // skew and needs the positions before its first output as well.
  localparam integer BAND_REACH = 2;
  localparam integer READS = NEAR + 2 * BAND_REACH;
  localparam integer STEP_COUNT = 2 * READS - 1;
  localparam [STEP_W-1:0] STEP_LAST = STEP_COUNT[STEP_W-1:0];
  localparam integer OUT_COUNT = 2 * BAND_REACH;
  localparam [SKEW_W+1:0] READ_LEAD = BAND_REACH[SKEW_W+1:0];
  localparam [READ_W-1:0] OUT_DELAY = OUT_COUNT[READ_W-1:0];
  localparam integer LINE = 4 * BAND_REACH + 1;

  // pipeline depth of the sums, from the read of a tap to its accumulation
  localparam integer SUM_DEPTH = 6;

  input wire clk;
  input wire rst_n;
  input wire [SKEW_W-1:0] skew;
  input wire taps_valid;
  input wire taps_last;
  input wire [NEAR*2*CW-1:0] taps_near;
  input wire [SPAN_W-1:0] span_low;
  input wire [SPAN_W-1:0] span_high;
  input wire moments_valid;
  output reg [DGD_W-1:0] dgd;

  reg [2:0] ea_pmd_state;

  // taps of the four W sets, masked to the span, taken only while idle
  reg [2*CW-1:0] ea_pmd_xx[0:NEAR-1];
  reg [2*CW-1:0] ea_pmd_xy[0:NEAR-1];
  reg [2*CW-1:0] ea_pmd_yx[0:NEAR-1];
  reg [2*CW-1:0] ea_pmd_yy[0:NEAR-1];
  reg [1:0] ea_pmd_set;
  reg ea_pmd_full;

  wire signed [SPAN_W-1:0] ea_pmd_low = span_low;
  wire signed [SPAN_W-1:0] ea_pmd_high = span_high;
  wire ea_pmd_take = taps_valid && ea_pmd_state == ST_IDLE;
  wire [NEAR*2*CW-1:0] ea_pmd_masked;

  genvar t;

  generate
    for (t = 0; t < NEAR; t = t + 1) begin : g_mask
      localparam integer POSITION = t - NEAR / 2;
      localparam [SPAN_W-1:0] HERE = POSITION[SPAN_W-1:0];
      wire in_span = $signed(HERE) >= ea_pmd_low && $signed(HERE) <= ea_pmd_high;

      assign ea_pmd_masked[2*CW*t+:2*CW] = in_span ? taps_near[2*CW*t+:2*CW] : {(2 * CW) {1'b0}};
    end
  endgenerate

  integer n;

  always @(posedge clk) begin
    if (ea_pmd_take) begin
      for (n = 0; n < NEAR; n = n + 1) begin
        case (ea_pmd_set)
          2'd0: ea_pmd_xx[n] <= ea_pmd_masked[2*CW*n+:2*CW];
          2'd1: ea_pmd_xy[n] <= ea_pmd_masked[2*CW*n+:2*CW];
          2'd2: ea_pmd_yx[n] <= ea_pmd_masked[2*CW*n+:2*CW];
          default: ea_pmd_yy[n] <= ea_pmd_masked[2*CW*n+:2*CW];
        endcase
      end
    end
  end

  // a pass counts only when its four sets were all taken, in order, while idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_pmd_set  <= 2'd0;
      ea_pmd_full <= 1'b0;
    end else if (taps_valid) begin
      ea_pmd_set <= taps_last ? 2'd0 : ea_pmd_set + 2'd1;
      ea_pmd_full <= ea_pmd_take && (ea_pmd_set == 2'd0 || ea_pmd_full) &&
          (taps_last == (ea_pmd_set == 2'd3));
    end
  end

  // row sums, one tap of one input column a clock
  reg [STEP_W-1:0] ea_pmd_step;
  reg [SUM_DEPTH-1:0] ea_pmd_live;
  reg signed [SKEW_W-1:0] ea_pmd_skew;

  // raw read position, and the filtered position two taps behind it
  wire [READ_W-1:0] ea_pmd_read = ea_pmd_step[STEP_W-1:1];
  wire ea_pmd_column = ea_pmd_step[0];
  wire signed [SKEW_W+1:0] ea_pmd_place = $signed(
      {{(SKEW_W + 2 - READ_W) {1'b0}}, ea_pmd_read}
  ) - $signed(
      READ_LEAD
  );
  wire ea_pmd_read_in = ea_pmd_place[SKEW_W+1:INDEX_W] == 0;
  wire [INDEX_W-1:0] ea_pmd_index = ea_pmd_place[INDEX_W-1:0];
  wire [READ_W-1:0] ea_pmd_out = ea_pmd_read - OUT_DELAY;
  wire ea_pmd_out_valid = ea_pmd_state == ST_SUM && ea_pmd_read >= OUT_DELAY;

  wire signed [SKEW_W+1:0] ea_pmd_skew_wide = {ea_pmd_skew[SKEW_W-1], ea_pmd_skew, 1'b0};
  wire signed [SKEW_W+1:0] ea_pmd_other = ea_pmd_place - ea_pmd_skew_wide;
  wire ea_pmd_other_in = ea_pmd_other[SKEW_W+1:INDEX_W] == 0;
  wire [INDEX_W-1:0] ea_pmd_other_index = ea_pmd_other[INDEX_W-1:0];
  // only the range of the shifted output position is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SKEW_W+1:0] ea_pmd_other_out = $signed(
      {{(SKEW_W + 2 - READ_W) {1'b0}}, ea_pmd_out}
  ) - ea_pmd_skew_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ea_pmd_other_out_in = ea_pmd_other_out[SKEW_W+1:INDEX_W] == 0;

  // delay lines of the raw taps, both columns interleaved, so the taps of one column lie two apart
  reg [2*CW-1:0] ea_pmd_line_a[0:LINE-1];
  reg [2*CW-1:0] ea_pmd_line_b[0:LINE-1];
  reg [2*CW-1:0] ea_pmd_line_c[0:LINE-1];
  reg [1:0] ea_pmd_band_other;
  reg [POS_W-1:0] ea_pmd_band_pos[0:1];

  always @(posedge clk) begin
    if (ea_pmd_state == ST_SUM) begin
      for (n = 1; n < LINE; n = n + 1) begin
        ea_pmd_line_a[n] <= ea_pmd_line_a[n-1];
        ea_pmd_line_b[n] <= ea_pmd_line_b[n-1];
        ea_pmd_line_c[n] <= ea_pmd_line_c[n-1];
      end
      if (!ea_pmd_read_in) begin
        ea_pmd_line_a[0] <= {(2 * CW) {1'b0}};
        ea_pmd_line_b[0] <= {(2 * CW) {1'b0}};
      end else if (ea_pmd_column) begin
        ea_pmd_line_a[0] <= ea_pmd_xy[ea_pmd_index];
        ea_pmd_line_b[0] <= ea_pmd_yy[ea_pmd_index];
      end else begin
        ea_pmd_line_a[0] <= ea_pmd_xx[ea_pmd_index];
        ea_pmd_line_b[0] <= ea_pmd_yx[ea_pmd_index];
      end
      if (!ea_pmd_other_in) begin
        ea_pmd_line_c[0] <= {(2 * CW) {1'b0}};
      end else if (ea_pmd_column) begin
        ea_pmd_line_c[0] <= ea_pmd_yy[ea_pmd_other_index];
      end else begin
        ea_pmd_line_c[0] <= ea_pmd_yx[ea_pmd_other_index];
      end
    end
    ea_pmd_band_other  <= {ea_pmd_band_other[0], ea_pmd_other_out_in};
    ea_pmd_band_pos[0] <= {{2{~ea_pmd_out[INDEX_W-1]}}, ea_pmd_out[INDEX_W-2:0]};
    ea_pmd_band_pos[1] <= ea_pmd_band_pos[0];
  end

  // band filter, the outer and inner pairs then the weighted sum
  localparam integer PAIR_W = CW + 1;
  localparam integer BAND_W = CW + 4;

  reg signed [PAIR_W-1:0] ea_pmd_outer[0:5];
  reg signed [PAIR_W-1:0] ea_pmd_inner[0:5];
  reg signed [CW-1:0] ea_pmd_middle[0:5];
  wire signed [CW-1:0] ea_pmd_tap[0:5][0:4];
  wire signed [BAND_W-1:0] ea_pmd_band[0:5];

  genvar part;
  genvar k;

  generate
    for (k = 0; k < 5; k = k + 1) begin : g_taps
      assign ea_pmd_tap[0][k] = ea_pmd_line_a[2*k][CW-1:0];
      assign ea_pmd_tap[1][k] = ea_pmd_line_a[2*k][2*CW-1:CW];
      assign ea_pmd_tap[2][k] = ea_pmd_line_b[2*k][CW-1:0];
      assign ea_pmd_tap[3][k] = ea_pmd_line_b[2*k][2*CW-1:CW];
      assign ea_pmd_tap[4][k] = ea_pmd_line_c[2*k][CW-1:0];
      assign ea_pmd_tap[5][k] = ea_pmd_line_c[2*k][2*CW-1:CW];
    end

    for (part = 0; part < 6; part = part + 1) begin : g_band
      always @(posedge clk) begin
        ea_pmd_outer[part] <= {ea_pmd_tap[part][0][CW-1], ea_pmd_tap[part][0]} +
            {ea_pmd_tap[part][4][CW-1], ea_pmd_tap[part][4]};
        ea_pmd_inner[part] <= {ea_pmd_tap[part][1][CW-1], ea_pmd_tap[part][1]} +
            {ea_pmd_tap[part][3][CW-1], ea_pmd_tap[part][3]};
        ea_pmd_middle[part] <= ea_pmd_tap[part][2];
      end

      wire signed [BAND_W-1:0] ea_pmd_outer_wide = {
        {(BAND_W - PAIR_W) {ea_pmd_outer[part][PAIR_W-1]}}, ea_pmd_outer[part]
      };
      wire signed [BAND_W-1:0] ea_pmd_inner_wide = {
        {(BAND_W - PAIR_W) {ea_pmd_inner[part][PAIR_W-1]}}, ea_pmd_inner[part]
      };
      wire signed [BAND_W-1:0] ea_pmd_middle_wide = {
        {(BAND_W - CW) {ea_pmd_middle[part][CW-1]}}, ea_pmd_middle[part]
      };

      assign ea_pmd_band[part] = ea_pmd_outer_wide + (ea_pmd_inner_wide <<< 2) +
          (ea_pmd_middle_wide <<< 2) + (ea_pmd_middle_wide <<< 1);
    end
  endgenerate

  // the gains sum to 16, so the filtered tap keeps the tap width
  reg signed [CW-1:0] ea_pmd_a_re;
  reg signed [CW-1:0] ea_pmd_a_im;
  reg signed [CW-1:0] ea_pmd_b_re;
  reg signed [CW-1:0] ea_pmd_b_im;
  reg signed [CW-1:0] ea_pmd_c_re;
  reg signed [CW-1:0] ea_pmd_c_im;
  reg signed [POS_W-1:0] ea_pmd_pos1;

  always @(posedge clk) begin
    ea_pmd_a_re <= ea_pmd_band[0][BAND_W-1:4];
    ea_pmd_a_im <= ea_pmd_band[1][BAND_W-1:4];
    ea_pmd_b_re <= ea_pmd_band[2][BAND_W-1:4];
    ea_pmd_b_im <= ea_pmd_band[3][BAND_W-1:4];
    ea_pmd_c_re <= ea_pmd_band_other[1] ? ea_pmd_band[4][BAND_W-1:4] : {CW{1'b0}};
    ea_pmd_c_im <= ea_pmd_band_other[1] ? ea_pmd_band[5][BAND_W-1:4] : {CW{1'b0}};
    ea_pmd_pos1 <= ea_pmd_band_pos[1];
  end

  // products, a times the conjugate of the aligned y-row tap for the cross moment
  reg signed [PROD_W-1:0] ea_pmd_p[0:7];
  reg signed [POS_W-1:0] ea_pmd_pos2;

  always @(posedge clk) begin
    ea_pmd_p[0] <= ea_pmd_a_re * ea_pmd_a_re;
    ea_pmd_p[1] <= ea_pmd_a_im * ea_pmd_a_im;
    ea_pmd_p[2] <= ea_pmd_b_re * ea_pmd_b_re;
    ea_pmd_p[3] <= ea_pmd_b_im * ea_pmd_b_im;
    ea_pmd_p[4] <= ea_pmd_a_re * ea_pmd_c_re;
    ea_pmd_p[5] <= ea_pmd_a_im * ea_pmd_c_im;
    ea_pmd_p[6] <= ea_pmd_a_im * ea_pmd_c_re;
    ea_pmd_p[7] <= ea_pmd_a_re * ea_pmd_c_im;
    ea_pmd_pos2 <= ea_pmd_pos1;
  end

  reg signed [SUM_W-1:0] ea_pmd_e_a;
  reg signed [SUM_W-1:0] ea_pmd_e_b;
  reg signed [SUM_W-1:0] ea_pmd_x_re;
  reg signed [SUM_W-1:0] ea_pmd_x_im;
  reg signed [POS_W-1:0] ea_pmd_pos3;

  always @(posedge clk) begin
    ea_pmd_e_a  <= ea_pmd_p[0] + ea_pmd_p[1];
    ea_pmd_e_b  <= ea_pmd_p[2] + ea_pmd_p[3];
    ea_pmd_x_re <= ea_pmd_p[4] + ea_pmd_p[5];
    ea_pmd_x_im <= ea_pmd_p[6] - ea_pmd_p[7];
    ea_pmd_pos3 <= ea_pmd_pos2;
  end

  reg signed [SUM_W-1:0] ea_pmd_e_a4;
  reg signed [SUM_W-1:0] ea_pmd_e_b4;
  reg signed [WEIGHT_W-1:0] ea_pmd_m_a4;
  reg signed [WEIGHT_W-1:0] ea_pmd_m_b4;
  reg signed [WEIGHT_W-1:0] ea_pmd_x_re4;
  reg signed [WEIGHT_W-1:0] ea_pmd_x_im4;

  always @(posedge clk) begin
    ea_pmd_e_a4  <= ea_pmd_e_a;
    ea_pmd_e_b4  <= ea_pmd_e_b;
    ea_pmd_m_a4  <= ea_pmd_e_a * ea_pmd_pos3;
    ea_pmd_m_b4  <= ea_pmd_e_b * ea_pmd_pos3;
    ea_pmd_x_re4 <= ea_pmd_x_re * ea_pmd_pos3;
    ea_pmd_x_im4 <= ea_pmd_x_im * ea_pmd_pos3;
  end

  reg [E_W-1:0] ea_pmd_energy_a;
  reg [E_W-1:0] ea_pmd_energy_b;
  reg signed [ACC_W-1:0] ea_pmd_first_a;
  reg signed [ACC_W-1:0] ea_pmd_first_b;
  reg signed [ACC_W-1:0] ea_pmd_cross_re;
  reg signed [ACC_W-1:0] ea_pmd_cross_im;

  // quotients by restoring division, one bit a clock, six in turn
  localparam [2:0] Q_MEAN_A = 3'd0;
  localparam [2:0] Q_MEAN_B = 3'd1;
  localparam [2:0] Q_RE_A = 3'd2;
  localparam [2:0] Q_IM_A = 3'd3;
  localparam [2:0] Q_RE_B = 3'd4;
  localparam [2:0] Q_IM_B = 3'd5;

  reg [2:0] ea_pmd_which;
  reg [COUNT_W-1:0] ea_pmd_count;
  reg [NUM_W-1:0] ea_pmd_rem;
  reg [NUM_W-1:0] ea_pmd_divisor;
  reg [Q_W-2:0] ea_pmd_quotient;
  reg ea_pmd_negative;
  reg ea_pmd_load;
  reg signed [OP_W-1:0] ea_pmd_op[0:5];

  reg signed [ACC_W-1:0] ea_pmd_dividend;
  reg [E_W-1:0] ea_pmd_denominator;

  always @(*) begin
    case (ea_pmd_which)
      Q_MEAN_A: ea_pmd_dividend = ea_pmd_first_a;
      Q_MEAN_B: ea_pmd_dividend = ea_pmd_first_b;
      Q_RE_A, Q_RE_B: ea_pmd_dividend = ea_pmd_cross_re;
      default: ea_pmd_dividend = ea_pmd_cross_im;
    endcase
    case (ea_pmd_which)
      Q_MEAN_A, Q_RE_A, Q_IM_A: ea_pmd_denominator = ea_pmd_energy_a;
      default: ea_pmd_denominator = ea_pmd_energy_b;
    endcase
  end

  wire [ACC_W-1:0] ea_pmd_magnitude = ea_pmd_dividend[ACC_W-1] ? -ea_pmd_dividend : ea_pmd_dividend;
  wire ea_pmd_fits_divisor = (ea_pmd_rem >= ea_pmd_divisor);

  // quotient to a signed operand with OP_FRAC fraction bits
  localparam integer OP_DROP = FRAC - OP_FRAC;

  wire [Q_W-1:0] ea_pmd_final = {ea_pmd_quotient, ea_pmd_fits_divisor};
  wire signed [OP_W-1:0] ea_pmd_final_abs = {2'b00, ea_pmd_final[Q_W-1:OP_DROP]};
  wire signed [OP_W-1:0] ea_pmd_final_op = ea_pmd_negative ? -ea_pmd_final_abs : ea_pmd_final_abs;

  // half the difference of the row centroids, less the skew in taps
  wire signed [OP_W+1:0] ea_pmd_skew_taps = {
    {(OP_W + 1 - SKEW_W - OP_FRAC) {ea_pmd_skew[SKEW_W-1]}}, ea_pmd_skew, {(OP_FRAC + 1) {1'b0}}
  };
  wire signed [OP_W+1:0] ea_pmd_offset = ($signed(
      {{2{ea_pmd_op[Q_MEAN_A][OP_W-1]}}, ea_pmd_op[Q_MEAN_A]}
  ) - $signed(
      {{2{ea_pmd_op[Q_MEAN_B][OP_W-1]}}, ea_pmd_op[Q_MEAN_B]}
  ) - ea_pmd_skew_taps) >>> 1;
  wire ea_pmd_offset_high = ea_pmd_offset > $signed({3'b000, {(OP_W - 1) {1'b1}}});
  wire ea_pmd_offset_low = ea_pmd_offset < -$signed({3'b000, {(OP_W - 1) {1'b1}}});
  wire signed [OP_W-1:0] ea_pmd_offset_op = ea_pmd_offset_high ? {1'b0, {(OP_W - 1) {1'b1}}} :
      ea_pmd_offset_low ? {1'b1, {(OP_W - 2) {1'b0}}, 1'b1} : ea_pmd_offset[OP_W-1:0];

  // variance in taps squared, d^2 + |C|^2 / (Ea Eb)
  reg [2:0] ea_pmd_term;
  reg signed [OP_W-1:0] ea_pmd_left;
  reg signed [OP_W-1:0] ea_pmd_right;
  reg signed [2*OP_W-1:0] ea_pmd_product;
  reg signed [VAR_ACC_W-1:0] ea_pmd_var_acc;
  reg [VAR_W-1:0] ea_pmd_var;
  reg [ROOT_W-1:0] ea_pmd_root;

  localparam integer VAR_DROP = 2 * OP_FRAC - FRAC;

  wire signed [VAR_ACC_W-1:0] ea_pmd_var_q = ea_pmd_var_acc >>> VAR_DROP;
  wire ea_pmd_var_big = ea_pmd_var_q > $signed({{(VAR_ACC_W - VAR_W) {1'b0}}, {VAR_W{1'b1}}});

  always @(posedge clk) begin
    ea_pmd_product <= ea_pmd_left * ea_pmd_right;
  end

  wire [ROOT_W-1:0] ea_pmd_trial = ea_pmd_root | ({{(ROOT_W - 1) {1'b0}}, 1'b1} << ea_pmd_count);
  wire [2*ROOT_W-1:0] ea_pmd_trial_sq = ea_pmd_trial * ea_pmd_trial;
  wire ea_pmd_fits = ea_pmd_var >= ea_pmd_trial_sq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_pmd_state <= ST_IDLE;
      ea_pmd_step <= {STEP_W{1'b0}};
      ea_pmd_live <= {SUM_DEPTH{1'b0}};
      ea_pmd_skew <= {SKEW_W{1'b0}};
      ea_pmd_energy_a <= {E_W{1'b0}};
      ea_pmd_energy_b <= {E_W{1'b0}};
      ea_pmd_first_a <= {ACC_W{1'b0}};
      ea_pmd_first_b <= {ACC_W{1'b0}};
      ea_pmd_cross_re <= {ACC_W{1'b0}};
      ea_pmd_cross_im <= {ACC_W{1'b0}};
      ea_pmd_which <= 3'd0;
      ea_pmd_count <= {COUNT_W{1'b0}};
      ea_pmd_rem <= {NUM_W{1'b0}};
      ea_pmd_divisor <= {NUM_W{1'b0}};
      ea_pmd_quotient <= {(Q_W - 1) {1'b0}};
      ea_pmd_negative <= 1'b0;
      ea_pmd_load <= 1'b0;
      for (n = 0; n < 6; n = n + 1) begin
        ea_pmd_op[n] <= {OP_W{1'b0}};
      end
      ea_pmd_term <= 3'd0;
      ea_pmd_left <= {OP_W{1'b0}};
      ea_pmd_right <= {OP_W{1'b0}};
      ea_pmd_var_acc <= {VAR_ACC_W{1'b0}};
      ea_pmd_var <= {VAR_W{1'b0}};
      ea_pmd_root <= {ROOT_W{1'b0}};
      dgd <= {DGD_W{1'b0}};
    end else begin
      ea_pmd_live <= {ea_pmd_live[SUM_DEPTH-2:0], ea_pmd_out_valid};

      if (ea_pmd_live[SUM_DEPTH-1]) begin
        ea_pmd_energy_a <= ea_pmd_energy_a + {{(E_W - SUM_W) {1'b0}}, ea_pmd_e_a4};
        ea_pmd_energy_b <= ea_pmd_energy_b + {{(E_W - SUM_W) {1'b0}}, ea_pmd_e_b4};
        ea_pmd_first_a <= ea_pmd_first_a + {{(ACC_W - WEIGHT_W) {ea_pmd_m_a4[WEIGHT_W-1]}}, ea_pmd_m_a4};
        ea_pmd_first_b <= ea_pmd_first_b + {{(ACC_W - WEIGHT_W) {ea_pmd_m_b4[WEIGHT_W-1]}}, ea_pmd_m_b4};
        ea_pmd_cross_re <= ea_pmd_cross_re +
            {{(ACC_W - WEIGHT_W) {ea_pmd_x_re4[WEIGHT_W-1]}}, ea_pmd_x_re4};
        ea_pmd_cross_im <= ea_pmd_cross_im +
            {{(ACC_W - WEIGHT_W) {ea_pmd_x_im4[WEIGHT_W-1]}}, ea_pmd_x_im4};
      end

      case (ea_pmd_state)
        ST_IDLE: begin
          if (moments_valid && ea_pmd_full) begin
            ea_pmd_state <= ST_SUM;
            ea_pmd_step <= {STEP_W{1'b0}};
            ea_pmd_skew <= $signed(skew);
            ea_pmd_energy_a <= {E_W{1'b0}};
            ea_pmd_energy_b <= {E_W{1'b0}};
            ea_pmd_first_a <= {ACC_W{1'b0}};
            ea_pmd_first_b <= {ACC_W{1'b0}};
            ea_pmd_cross_re <= {ACC_W{1'b0}};
            ea_pmd_cross_im <= {ACC_W{1'b0}};
          end
        end

        ST_SUM: begin
          ea_pmd_step <= ea_pmd_step + 1'b1;
          if (ea_pmd_step == STEP_LAST) begin
            ea_pmd_state <= ST_DIVIDE;
            ea_pmd_which <= Q_MEAN_A;
            ea_pmd_load  <= 1'b1;
          end
        end

        // the load waits for the last sums to land
        ST_DIVIDE: begin
          if (ea_pmd_load) begin
            if (ea_pmd_live == {SUM_DEPTH{1'b0}}) begin
              if (ea_pmd_energy_a == 0 || ea_pmd_energy_b == 0) begin
                ea_pmd_state <= ST_IDLE;
              end
              ea_pmd_load <= 1'b0;
              ea_pmd_count <= Q_W[COUNT_W-1:0] - 1'b1;
              ea_pmd_rem <= {{(NUM_W - ACC_W - FRAC) {1'b0}}, ea_pmd_magnitude, {FRAC{1'b0}}};
              ea_pmd_divisor <= {{(NUM_W - E_W) {1'b0}}, ea_pmd_denominator} << (Q_W - 1);
              ea_pmd_negative <= ea_pmd_dividend[ACC_W-1];
              ea_pmd_quotient <= {(Q_W - 1) {1'b0}};
            end
          end else begin
            if (ea_pmd_fits_divisor) begin
              ea_pmd_rem <= ea_pmd_rem - ea_pmd_divisor;
            end
            ea_pmd_quotient <= ea_pmd_final[Q_W-2:0];
            ea_pmd_divisor <= ea_pmd_divisor >> 1;
            ea_pmd_count <= ea_pmd_count - 1'b1;
            if (ea_pmd_count == 0) begin
              ea_pmd_op[ea_pmd_which] <= ea_pmd_final_op;
              ea_pmd_which <= ea_pmd_which + 1'b1;
              ea_pmd_load <= 1'b1;
              if (ea_pmd_which == Q_IM_B) begin
                ea_pmd_state <= ST_PRODUCT;
                ea_pmd_term <= 3'd0;
                ea_pmd_var_acc <= {VAR_ACC_W{1'b0}};
                ea_pmd_load <= 1'b0;
              end
            end
          end
        end

        // three products through one multiplier, each accumulated two clocks after its operands
        ST_PRODUCT: begin
          ea_pmd_term <= ea_pmd_term + 1'b1;
          case (ea_pmd_term)
            3'd0: begin
              ea_pmd_left  <= ea_pmd_offset_op;
              ea_pmd_right <= ea_pmd_offset_op;
            end
            3'd1: begin
              ea_pmd_left  <= ea_pmd_op[Q_RE_A];
              ea_pmd_right <= ea_pmd_op[Q_RE_B];
            end
            default: begin
              ea_pmd_left  <= ea_pmd_op[Q_IM_A];
              ea_pmd_right <= ea_pmd_op[Q_IM_B];
            end
          endcase
          if (ea_pmd_term >= 3'd2 && ea_pmd_term <= 3'd4) begin
            ea_pmd_var_acc <= ea_pmd_var_acc + {ea_pmd_product[2*OP_W-1], ea_pmd_product};
          end
          if (ea_pmd_term == 3'd5) begin
            ea_pmd_var <= ea_pmd_var_q[VAR_ACC_W-1] ? {VAR_W{1'b0}} : ea_pmd_var_big ?
                {VAR_W{1'b1}} : ea_pmd_var_q[VAR_W-1:0];
            ea_pmd_root <= {ROOT_W{1'b0}};
            ea_pmd_count <= ROOT_W[COUNT_W-1:0] - 1'b1;
            ea_pmd_state <= ST_ROOT;
          end
        end

        ST_ROOT: begin
          if (ea_pmd_fits) begin
            ea_pmd_root <= ea_pmd_trial;
          end
          ea_pmd_count <= ea_pmd_count - 1'b1;
          if (ea_pmd_count == 0) begin
            ea_pmd_state <= ST_IDLE;
            dgd <= {{(DGD_W - ROOT_W) {1'b0}}, ea_pmd_fits ? ea_pmd_trial : ea_pmd_root};
          end
        end

        default: begin
          ea_pmd_state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
