module kb_dm_snr #(
    parameter integer LANES  = 32,
    parameter integer SYM_W  = 12,
    parameter integer GAIN_W = 16,
    parameter integer KINV_W = 14
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire in_count,
    input wire [LANES*2*SYM_W-1:0] in_x,
    input wire [LANES*2*SYM_W-1:0] in_y,
    input wire [LANES*2-1:0] in_tag,
    input wire [LANES*2-1:0] in_ref_x,
    input wire [LANES*2-1:0] in_ref_y,
    output wire [15:0] noise,
    output wire [7:0] pilot_bits,
    output wire [7:0] pilot_errs,
    output reg [3*GAIN_W-1:0] gain,
    output reg [3*KINV_W-1:0] level_scale
);

  `include "kb_enums.vh"

  localparam integer GROUPS = LANES / 16;
  localparam integer ENTRIES = 2 * GROUPS;
  localparam integer DIFF_W = SYM_W + 1;
  localparam integer SQ_W = 2 * DIFF_W + 1;
  localparam integer E_W = 16;
  localparam integer SUM_W = E_W + 5;
  localparam integer CNT_W = 6;
  localparam integer ACC_W = 24;
  localparam integer SMOOTH = 8;
  localparam [ACC_W-1:0] ACC_RESET = 24'd4194304;
  localparam signed [DIFF_W-1:0] PILOT_LEVEL = 362;

  localparam integer FLAG_LEVELS = $clog2(LANES);
  localparam integer ERR_BITS = 4 * LANES;
  localparam integer ERR_LEVELS = $clog2(ERR_BITS);
  localparam integer ENTRY_LEVELS = $clog2(ENTRIES);
  localparam integer COUNT_STAGES = 3;
  localparam integer SNR_STAGES = 2;
  localparam integer RISE_DELAY = 3 + SNR_STAGES;
  localparam integer SEEN_W = SMOOTH + 2;
  localparam [SEEN_W-1:0] SEEN_FULL = 1 << SMOOTH;

  integer g;
  integer i;

  // pilot flags and hard-decision errors per lane
  reg [LANES-1:0] cnt_flag;
  reg [ERR_BITS-1:0] cnt_err;
  reg [LANES-1:0] cnt_s1_flag;
  reg [ERR_BITS-1:0] cnt_s1_err;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      cnt_flag[i] = in_valid & in_count & (in_tag[i*2+:2] == TAG_PILOT);
      cnt_err[4*i] = cnt_flag[i] & (in_x[i*2*SYM_W+SYM_W-1] != in_ref_x[i*2]);
      cnt_err[4*i+1] = cnt_flag[i] & (in_x[i*2*SYM_W+2*SYM_W-1] != in_ref_x[i*2+1]);
      cnt_err[4*i+2] = cnt_flag[i] & (in_y[i*2*SYM_W+SYM_W-1] != in_ref_y[i*2]);
      cnt_err[4*i+3] = cnt_flag[i] & (in_y[i*2*SYM_W+2*SYM_W-1] != in_ref_y[i*2+1]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_s1_flag <= {LANES{1'b0}};
      cnt_s1_err  <= {ERR_BITS{1'b0}};
    end else begin
      cnt_s1_flag <= cnt_flag;
      cnt_s1_err  <= cnt_err;
    end
  end

  // population counts, three register stages each so both counts stay aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLAG_LEVELS:0] cnt_flag_count;
  wire [ ERR_LEVELS:0] cnt_err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_add_tree #(
      .IN_W  (1),
      .INPUTS(LANES),
      .STAGES(COUNT_STAGES)
  ) u_flag_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (cnt_s1_flag),
      .sum  (cnt_flag_count)
  );

  kb_add_tree #(
      .IN_W  (1),
      .INPUTS(ERR_BITS),
      .STAGES(COUNT_STAGES)
  ) u_err_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (cnt_s1_err),
      .sum  (cnt_err_count)
  );

  // both counts wrap at 8 bits
  assign pilot_bits = {cnt_flag_count[5:0], 2'b00};
  assign pilot_errs = cnt_err_count[7:0];

  // pilot of each group of 16 lanes
  reg [ENTRIES-1:0] snr_s1_valid;
  reg [ENTRIES*2*SYM_W-1:0] snr_s1_sym;
  reg [ENTRIES*2-1:0] snr_s1_ref;
  reg [ENTRIES*2*SYM_W-1:0] snr_pick_sym;
  reg [ENTRIES*2-1:0] snr_pick_ref;
  reg [ENTRIES-1:0] snr_pick_valid;

  always @(*) begin
    snr_pick_sym   = {(ENTRIES * 2 * SYM_W) {1'b0}};
    snr_pick_ref   = {(ENTRIES * 2) {1'b0}};
    snr_pick_valid = {ENTRIES{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (i = 15; i >= 0; i = i - 1) begin
        if (in_tag[(16*g+i)*2+:2] == TAG_PILOT) begin
          snr_pick_valid[2*g] = in_valid;
          snr_pick_valid[2*g+1] = in_valid;
          snr_pick_sym[(2*g)*2*SYM_W+:2*SYM_W] = in_x[(16*g+i)*2*SYM_W+:2*SYM_W];
          snr_pick_sym[(2*g+1)*2*SYM_W+:2*SYM_W] = in_y[(16*g+i)*2*SYM_W+:2*SYM_W];
          snr_pick_ref[(2*g)*2+:2] = in_ref_x[(16*g+i)*2+:2];
          snr_pick_ref[(2*g+1)*2+:2] = in_ref_y[(16*g+i)*2+:2];
        end
      end
    end
  end

  always @(posedge clk) begin
    snr_s1_sym <= snr_pick_sym;
    snr_s1_ref <= snr_pick_ref;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snr_s1_valid <= {ENTRIES{1'b0}};
    else snr_s1_valid <= snr_pick_valid;
  end

  // squared distance to the known point in 2^-16, clipped at one
  reg [ENTRIES*2*DIFF_W-1:0] snr_sq_re;
  reg [ENTRIES*2*DIFF_W-1:0] snr_sq_im;
  reg [ENTRIES*2*DIFF_W-1:0] snr_s2_sq_re;
  reg [ENTRIES*2*DIFF_W-1:0] snr_s2_sq_im;
  reg [ENTRIES-1:0] snr_s2_valid;
  reg [ENTRIES*E_W-1:0] snr_err;
  reg [ENTRIES*E_W-1:0] snr_s3_err;
  reg [ENTRIES-1:0] snr_s3_valid;
  reg signed [DIFF_W-1:0] dre;
  reg signed [DIFF_W-1:0] dim;
  reg [SQ_W-1:0] square;
  reg [SQ_W-1:0] rounded;

  always @(*) begin
    for (g = 0; g < ENTRIES; g = g + 1) begin
      dre = $signed(snr_s1_sym[g*2*SYM_W+:SYM_W]) - (snr_s1_ref[2*g] ? -PILOT_LEVEL : PILOT_LEVEL);
      dim = $signed(snr_s1_sym[g*2*SYM_W+SYM_W+:SYM_W]) -
          (snr_s1_ref[2*g+1] ? -PILOT_LEVEL : PILOT_LEVEL);
      snr_sq_re[g*2*DIFF_W+:2*DIFF_W] = dre * dre;
      snr_sq_im[g*2*DIFF_W+:2*DIFF_W] = dim * dim;
    end
  end

  always @(posedge clk) begin
    snr_s2_sq_re <= snr_sq_re;
    snr_s2_sq_im <= snr_sq_im;
  end

  // The squares are registered before the sum and the clip because the two
  // together do not fit in one clock at the slow corner.
  always @(*) begin
    for (g = 0; g < ENTRIES; g = g + 1) begin
      square = {1'b0, snr_s2_sq_re[g*2*DIFF_W+:2*DIFF_W]} + {1'b0, snr_s2_sq_im[g*2*DIFF_W+:2*DIFF_W]};
      rounded = (square + 2) >> 2;
      if (!snr_s2_valid[g]) snr_err[g*E_W+:E_W] = {E_W{1'b0}};
      else if (rounded > 65535) snr_err[g*E_W+:E_W] = 16'hFFFF;
      else snr_err[g*E_W+:E_W] = rounded[E_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_s2_valid <= {ENTRIES{1'b0}};
      snr_s3_valid <= {ENTRIES{1'b0}};
      snr_s3_err   <= {(ENTRIES * E_W) {1'b0}};
    end else begin
      snr_s2_valid <= snr_s1_valid;
      snr_s3_valid <= snr_s2_valid;
      snr_s3_err   <= snr_err;
    end
  end

  // sum and count of the errors in two register stages
  wire [E_W+ENTRY_LEVELS-1:0] snr_tree_sum;
  wire [ENTRY_LEVELS:0] snr_tree_count;

  kb_add_tree #(
      .IN_W  (E_W),
      .INPUTS(ENTRIES),
      .STAGES(SNR_STAGES)
  ) u_sum_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (snr_s3_err),
      .sum  (snr_tree_sum)
  );

  kb_add_tree #(
      .IN_W  (1),
      .INPUTS(ENTRIES),
      .STAGES(SNR_STAGES)
  ) u_count_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (snr_s3_valid),
      .sum  (snr_tree_count)
  );

  wire [SUM_W-1:0] snr_s5_sum = {{(SUM_W - E_W - ENTRY_LEVELS) {1'b0}}, snr_tree_sum};
  wire [CNT_W-1:0] snr_s5_count = {{(CNT_W - ENTRY_LEVELS - 1) {1'b0}}, snr_tree_count};

  // rise of the enable, delayed to the sums of its word
  reg snr_count_q;
  reg [RISE_DELAY-1:0] snr_rise_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_count_q <= 1'b0;
      snr_rise_q  <= {RISE_DELAY{1'b0}};
    end else begin
      snr_count_q <= in_count;
      snr_rise_q  <= {snr_rise_q[RISE_DELAY-2:0], in_count & ~snr_count_q};
    end
  end

  wire snr_s5_rise = snr_rise_q[RISE_DELAY-1];

  // smoothing over up to 2^SMOOTH pilots, two words per update
  reg snr_phase;
  reg [SUM_W:0] snr_pair_sum;
  reg [CNT_W:0] snr_pair_count;
  reg snr_pair_rise;
  reg [SUM_W:0] snr_u1_sum;
  reg [ACC_W+CNT_W:0] snr_u1_prod;
  reg [3:0] snr_u1_shift;
  reg snr_u1_restart;
  reg snr_u1_valid;
  reg [ACC_W-1:0] snr_acc;
  reg snr_waiting;
  reg [SEEN_W-1:0] snr_seen;

  // The estimate restarts at the first update with pilots after the enable
  // rises. The shift then follows the pilots seen since, so the first
  // superframes in tracking do not carry the noise of the acquisition.
  wire [CNT_W:0] snr_count_next = snr_pair_count + {1'b0, snr_s5_count};
  wire snr_restart = snr_waiting | snr_pair_rise | snr_s5_rise;
  wire [SEEN_W-1:0] snr_seen_sum = (snr_restart ? {SEEN_W{1'b0}} : snr_seen) +
      {{(SEEN_W - CNT_W - 1) {1'b0}}, snr_count_next};
  wire [SEEN_W-1:0] snr_seen_next = (snr_seen_sum > SEEN_FULL) ? SEEN_FULL : snr_seen_sum;
  wire [SEEN_W-1:0] snr_seen_less = snr_seen_next - 1'b1;
  reg [3:0] snr_shift_next;

  always @(*) begin
    snr_shift_next = 4'd0;
    for (i = 0; i < SMOOTH; i = i + 1) begin
      if (snr_seen_less[i]) snr_shift_next = i[3:0] + 4'd1;
    end
  end

  wire signed [ACC_W+CNT_W+2:0] snr_delta = $signed(
      {2'b00, snr_u1_sum, 8'd0}
  ) - $signed(
      {2'b00, snr_u1_prod}
  );
  wire signed [ACC_W+CNT_W+2:0] snr_step = snr_delta >>> snr_u1_shift;
  wire [ACC_W-1:0] snr_base = snr_u1_restart ? {ACC_W{1'b0}} : snr_acc;
  wire signed [ACC_W+CNT_W+2:0] snr_next = $signed({{(CNT_W + 3) {1'b0}}, snr_base}) + snr_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_phase <= 1'b0;
      snr_pair_sum <= {(SUM_W + 1) {1'b0}};
      snr_pair_count <= {(CNT_W + 1) {1'b0}};
      snr_pair_rise <= 1'b0;
      snr_u1_sum <= {(SUM_W + 1) {1'b0}};
      snr_u1_prod <= {(ACC_W + CNT_W + 1) {1'b0}};
      snr_u1_shift <= SMOOTH[3:0];
      snr_u1_restart <= 1'b0;
      snr_u1_valid <= 1'b0;
      snr_acc <= ACC_RESET;
      snr_waiting <= 1'b0;
      snr_seen <= SEEN_FULL;
    end else begin
      snr_phase <= ~snr_phase;
      snr_u1_valid <= snr_phase;
      if (!snr_phase) begin
        snr_pair_sum   <= {1'b0, snr_s5_sum};
        snr_pair_count <= {1'b0, snr_s5_count};
        snr_pair_rise  <= snr_s5_rise;
      end else begin
        snr_u1_sum <= snr_pair_sum + {1'b0, snr_s5_sum};
        snr_u1_prod <= snr_restart ? {(ACC_W + CNT_W + 1) {1'b0}} :
            {{(ACC_W) {1'b0}}, snr_count_next} * {{(CNT_W + 1) {1'b0}}, snr_acc};
        snr_u1_shift <= snr_shift_next;
        snr_u1_restart <= snr_restart & (snr_count_next != 0);
        // a restart without pilots waits for the next update that has some
        snr_waiting <= snr_restart & (snr_count_next == 0);
        if (snr_count_next != 0) snr_seen <= snr_seen_next;
      end
      if (snr_u1_valid) begin
        snr_acc <= snr_next[ACC_W+CNT_W+2] ? {ACC_W{1'b0}} : snr_next[ACC_W-1:0];
      end
    end
  end

  // Unbiased noise from the pilot error power P. The DD equalizer settles at
  // its MMSE solution, which scales the symbols by 1 - P, so the noise is
  // P / (1 - P), formed as P (1 + P) (1 + P^2) (1 + P^4).
  wire [15:0] snr_power = snr_acc[ACC_W-1:ACC_W-16];
  reg [32:0] snr_b1_sum;
  reg [31:0] snr_b1_square;
  reg [16:0] snr_b2_sum;
  reg [15:0] snr_b2_square;
  reg [33:0] snr_b3_product;
  reg [31:0] snr_b3_fourth;
  reg [17:0] snr_b4_product;
  reg [15:0] snr_b4_fourth;
  reg [34:0] snr_b5_noise;
  reg [15:0] snr_b6_noise;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] snr_b1_sum_rounded = snr_b1_sum + 33'd32768;
  wire [31:0] snr_b1_square_rounded = snr_b1_square + 32'd32768;
  wire [33:0] snr_b3_product_rounded = snr_b3_product + 34'd32768;
  wire [31:0] snr_b3_fourth_rounded = snr_b3_fourth + 32'd32768;
  wire [34:0] snr_b5_noise_rounded = snr_b5_noise + 35'd32768;
  /* verilator lint_on UNUSEDSIGNAL */

  // reset values are the pipeline contents for the reset power of 16384
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_b1_sum <= 33'd1342177280;
      snr_b1_square <= 32'd268435456;
      snr_b2_sum <= 17'd20480;
      snr_b2_square <= 16'd4096;
      snr_b3_product <= 34'd1426063360;
      snr_b3_fourth <= 32'd16777216;
      snr_b4_product <= 18'd21760;
      snr_b4_fourth <= 16'd256;
      snr_b5_noise <= 35'd1431633920;
      snr_b6_noise <= 16'd21845;
    end else begin
      snr_b1_sum <= snr_power * {1'b1, snr_power};
      snr_b1_square <= snr_power * snr_power;
      snr_b2_sum <= snr_b1_sum_rounded[32:16];
      snr_b2_square <= snr_b1_square_rounded[31:16];
      snr_b3_product <= snr_b2_sum * {1'b1, snr_b2_square};
      snr_b3_fourth <= snr_b2_square * snr_b2_square;
      snr_b4_product <= snr_b3_product_rounded[33:16];
      snr_b4_fourth <= snr_b3_fourth_rounded[31:16];
      snr_b5_noise <= snr_b4_product * {1'b1, snr_b4_fourth};
      snr_b6_noise <= (snr_b5_noise_rounded[34:32] != 3'd0) ? 16'hFFFF : snr_b5_noise_rounded[31:16];
    end
  end

  assign noise = snr_b6_noise;

  // gain a^2 / noise per format through a reciprocal table
  localparam [15:0] A2_QPSK = 16'd32768;
  localparam [15:0] A2_16 = 16'd6554;
  localparam [15:0] A2_64 = 16'd1560;

  // 2^15 / (1 + (m + 0.5) / 32), rounded: the reciprocal at the middle of mantissa bin m
  function integer recip_value;
    input integer m;
    begin
      recip_value = ((1 << 22) / (65 + 2 * m) + 1) / 2;
    end
  endfunction

  wire [32*16-1:0] snr_recip_table;

  genvar r;
  generate
    for (r = 0; r < 32; r = r + 1) begin : g_recip
      localparam integer VALUE = recip_value(r);
      assign snr_recip_table[r*16+:16] = VALUE[15:0];
    end
  endgenerate

  reg  [ 3:0] snr_t1_exp;
  reg  [ 4:0] snr_t1_mant;
  reg  [ 3:0] snr_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [15:0] snr_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] snr_noise_min = (noise == 16'd0) ? 16'd1 : noise;

  always @(*) begin
    snr_exp = 4'd0;
    for (i = 0; i < 16; i = i + 1) begin
      if (snr_noise_min[i]) snr_exp = i[3:0];
    end
    snr_norm = snr_noise_min << (4'd15 - snr_exp);
  end

  always @(posedge clk) begin
    snr_t1_exp  <= snr_exp;
    snr_t1_mant <= snr_norm[14:10];
  end

  reg [ 3:0] snr_t2_exp;
  reg [31:0] snr_t2_prod[0:2];

  always @(posedge clk) begin
    snr_t2_exp <= snr_t1_exp;
    snr_t2_prod[0] <= A2_QPSK * snr_recip_table[snr_t1_mant*16+:16];
    snr_t2_prod[1] <= A2_16 * snr_recip_table[snr_t1_mant*16+:16];
    snr_t2_prod[2] <= A2_64 * snr_recip_table[snr_t1_mant*16+:16];
  end

  genvar f;
  generate
    for (f = 0; f < 3; f = f + 1) begin : g_gain
      wire [31:0] half_step = snr_t2_prod[f] >> (5'd6 + {1'b0, snr_t2_exp});
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GAIN_W:0] rounded_gain;
      wire sat;
      /* verilator lint_on UNUSEDSIGNAL */
      kb_round_sat #(
          .IN_W (33),
          .OUT_W(GAIN_W + 1),
          .SHIFT(1)
      ) u_round (
          .din ({1'b0, half_step}),
          .dout(rounded_gain),
          .sat (sat)
      );
      always @(posedge clk) begin
        gain[f*GAIN_W+:GAIN_W] <= rounded_gain[GAIN_W-1:0];
      end
    end
  endgenerate

  // level scale 1/a per format, raised by 1 + noise to undo the MMSE gain
  localparam [KINV_W-1:0] KINV_QPSK = 1448;
  localparam [KINV_W-1:0] KINV_16 = 3238;
  localparam [KINV_W-1:0] KINV_64 = 6636;

  reg [KINV_W+15:0] snr_k1_prod[0:2];

  always @(posedge clk) begin
    snr_k1_prod[0] <= KINV_QPSK * noise;
    snr_k1_prod[1] <= KINV_16 * noise;
    snr_k1_prod[2] <= KINV_64 * noise;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [KINV_W+15:0] snr_k1_rounded[0:2];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (f = 0; f < 3; f = f + 1) begin : g_level_scale
      assign snr_k1_rounded[f] = snr_k1_prod[f] + {{(KINV_W - 1) {1'b0}}, 17'h08000};
    end
  endgenerate

  always @(posedge clk) begin
    level_scale[0*KINV_W+:KINV_W] <= KINV_QPSK + snr_k1_rounded[0][KINV_W+15:16];
    level_scale[1*KINV_W+:KINV_W] <= KINV_16 + snr_k1_rounded[1][KINV_W+15:16];
    level_scale[2*KINV_W+:KINV_W] <= KINV_64 + snr_k1_rounded[2][KINV_W+15:16];
  end

endmodule
