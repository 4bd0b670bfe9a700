module kb_fr_est #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer Z_W = 13,
    parameter integer ANGLE_W = 24
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire arm,
    input wire [7:0] lag,
    input wire [3:0] average,
    input wire neg_x,
    input wire neg_y,
    input wire in_valid,
    input wire in_sof,
    input wire [SYMS_PER_CLK-1:0] in_train,
    input wire [SYMS_PER_CLK*2*Z_W-1:0] in_x,
    input wire [SYMS_PER_CLK*2*Z_W-1:0] in_y,
    output reg done,
    output reg signed [ANGLE_W-1:0] angle
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NBUF = 128 / S + 2;
  localparam integer ELEM_W = 4 * Z_W + 3;
  localparam integer TRAIN_BIT = 4 * Z_W + 2;
  localparam integer WORD_W = S * ELEM_W;
  localparam integer P_W = 18;
  localparam integer P_SHIFT = 5;
  localparam integer LANE_SUM_W = P_W + LOG2_S;
  localparam integer WORD_SUM_W = LANE_SUM_W + 1;
  localparam integer ACC_W = 48;
  localparam integer CORDIC_W = 16;
  localparam integer NGRP = S / 8;

  integer k;
  genvar i;

  // Delay line of known-symbol products, X and Y and the training flag per
  // lane. The imaginary parts are stored negated and one bit wider, which
  // keeps the conjugate off the path from the partner select into the products.
  localparam integer LINE_N = NBUF * S;
  localparam integer LINE_W = LINE_N * ELEM_W;
  localparam integer AMT_W = 9;
  localparam integer HIST_LANES = (NBUF - 1) * S;
  localparam [AMT_W-1:0] HIST_N = HIST_LANES[AMT_W-1:0];

  reg [WORD_W-1:0] est_word;
  reg [Z_W-1:0] im_x;
  reg [Z_W-1:0] im_y;
  reg [(NBUF-1)*WORD_W-1:0] est_hist;
  wire [LINE_W-1:0] est_line = {est_word, est_hist};

  always @* begin
    for (k = 0; k < S; k = k + 1) begin
      im_x = in_x[2*Z_W*k+Z_W+:Z_W];
      im_y = in_y[2*Z_W*k+Z_W+:Z_W];
      est_word[ELEM_W*k+:ELEM_W] = {
        in_train[k],
        -{im_y[Z_W-1], im_y},
        in_y[2*Z_W*k+:Z_W],
        -{im_x[Z_W-1], im_x},
        in_x[2*Z_W*k+:Z_W]
      };
    end
  end

  // The lag changes only between measurements, so the partner offset in
  // elements and the lanes whose partner lies in an earlier word are
  // registered. A lag past the history leaves every lane without a partner.
  reg [AMT_W-1:0] est_amount;
  reg est_no_partner;
  reg [S-1:0] est_from_hist;

  always @(posedge clk) begin
    est_amount <= HIST_N - {1'b0, lag};
    est_no_partner <= {1'b0, lag} > HIST_N;
    for (k = 0; k < S; k = k + 1) est_from_hist[k] <= k < lag;
  end

  // partner select, one element step per amount bit, largest step first
  reg [LINE_W-1:0] est_select;
  reg [LINE_W-1:0] est_select_next;
  wire [WORD_W-1:0] est_shifted = est_no_partner ? {WORD_W{1'b0}} : est_select[WORD_W-1:0];
  integer step;
  integer element;
  integer far;

  always @* begin
    est_select = est_line;
    for (step = AMT_W - 1; step >= 0; step = step - 1) begin
      for (element = 0; element < LINE_N; element = element + 1) begin
        far = element + (1 << step);
        if (!est_amount[step]) begin
          est_select_next[ELEM_W*element+:ELEM_W] = est_select[ELEM_W*element+:ELEM_W];
        end else if (far < LINE_N) begin
          est_select_next[ELEM_W*element+:ELEM_W] = est_select[ELEM_W*far+:ELEM_W];
        end else begin
          est_select_next[ELEM_W*element+:ELEM_W] = {ELEM_W{1'b0}};
        end
      end
      est_select = est_select_next;
    end
  end

  // The first word of a superframe clears the training flags of the history
  // and takes no partner from it. The history stops while fs_valid is low, and
  // after a loss of frame lock it can still hold training of an older superframe.
  reg [(NBUF-1)*WORD_W-1:0] est_hist_next;

  always @* begin
    est_hist_next = est_line[NBUF*WORD_W-1:WORD_W];
    if (in_sof) begin
      for (element = 0; element < (NBUF - 2) * S; element = element + 1) begin
        est_hist_next[ELEM_W*element+TRAIN_BIT] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) est_hist <= est_hist_next;
  end

  // lag products z(n) z*(n-L) on lanes where both symbols are training
  reg [S-1:0] est_use_s1;
  reg [S-1:0] est_use_s2;
  wire [S*2*P_W-1:0] est_prod_x;
  wire [S*2*P_W-1:0] est_prod_y;

  always @(posedge clk) begin
    for (k = 0; k < S; k = k + 1) begin
      est_use_s1[k] <= in_train[k] & est_shifted[ELEM_W*k+TRAIN_BIT] & ~(in_sof & est_from_hist[k]);
    end
    est_use_s2 <= est_use_s1;
  end

  generate
    for (i = 0; i < S; i = i + 1) begin : g_lane
      wire [ELEM_W-1:0] old = est_shifted[ELEM_W*i+:ELEM_W];
      // products stay far below saturation at unit power
      /* verilator lint_off UNUSEDSIGNAL */
      wire sat_x;
      wire sat_y;
      /* verilator lint_on UNUSEDSIGNAL */

      kb_cmul #(
          .A_W  (Z_W),
          .B_W  (Z_W + 1),
          .P_W  (P_W),
          .SHIFT(P_SHIFT)
      ) u_prod_x (
          .clk (clk),
          .a_re(in_x[2*Z_W*i+:Z_W]),
          .a_im(in_x[2*Z_W*i+Z_W+:Z_W]),
          .b_re({old[Z_W-1], old[0+:Z_W]}),
          .b_im(old[Z_W+:Z_W+1]),
          .p_re(est_prod_x[2*P_W*i+:P_W]),
          .p_im(est_prod_x[2*P_W*i+P_W+:P_W]),
          .sat (sat_x)
      );

      kb_cmul #(
          .A_W  (Z_W),
          .B_W  (Z_W + 1),
          .P_W  (P_W),
          .SHIFT(P_SHIFT)
      ) u_prod_y (
          .clk (clk),
          .a_re(in_y[2*Z_W*i+:Z_W]),
          .a_im(in_y[2*Z_W*i+Z_W+:Z_W]),
          .b_re({old[3*Z_W], old[2*Z_W+1+:Z_W]}),
          .b_im(old[3*Z_W+1+:Z_W+1]),
          .p_re(est_prod_y[2*P_W*i+:P_W]),
          .p_im(est_prod_y[2*P_W*i+P_W+:P_W]),
          .sat (sat_y)
      );
    end
  endgenerate

  // sums over lanes in groups of eight, then over groups, as balanced trees
  reg [4*NGRP*LANE_SUM_W-1:0] est_group_s3;
  reg [4*NGRP*LANE_SUM_W-1:0] est_group;
  reg signed [LANE_SUM_W-1:0] lane_tree[0:7];
  reg signed [LANE_SUM_W-1:0] group_tree[0:NGRP-1];
  reg signed [LANE_SUM_W-1:0] est_sum[0:3];
  reg [P_W-1:0] prod;
  reg signed [WORD_SUM_W-1:0] est_word_re_s4;
  reg signed [WORD_SUM_W-1:0] est_word_im_s4;
  integer g;
  integer c;
  integer half;
  integer half2;

  always @* begin
    for (g = 0; g < NGRP; g = g + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        for (k = 0; k < 8; k = k + 1) begin
          prod = (c < 2) ? est_prod_x[2*P_W*(8*g+k)+P_W*c+:P_W] : est_prod_y[2*P_W*(8*g+k)+P_W*(c-2)+:P_W];
          lane_tree[k] = est_use_s2[8*g+k] ? {{(LANE_SUM_W - P_W) {prod[P_W-1]}}, prod} : {LANE_SUM_W{1'b0}};
        end
        for (half = 4; half >= 1; half = half / 2) begin
          for (k = 0; k < half; k = k + 1) lane_tree[k] = lane_tree[2*k] + lane_tree[2*k+1];
        end
        est_group[LANE_SUM_W*(4*g+c)+:LANE_SUM_W] = lane_tree[0];
      end
    end
  end

  always @* begin
    for (c = 0; c < 4; c = c + 1) begin
      for (g = 0; g < NGRP; g = g + 1) group_tree[g] = est_group_s3[LANE_SUM_W*(4*g+c)+:LANE_SUM_W];
      for (half2 = NGRP / 2; half2 >= 1; half2 = half2 / 2) begin
        for (g = 0; g < half2; g = g + 1) group_tree[g] = group_tree[2*g] + group_tree[2*g+1];
      end
      est_sum[c] = group_tree[0];
    end
  end

  // a polarization with the opposite offset enters conjugated
  always @(posedge clk) begin
    est_group_s3 <= est_group;
    est_word_re_s4 <= {est_sum[0][LANE_SUM_W-1], est_sum[0]} + {est_sum[2][LANE_SUM_W-1], est_sum[2]};
    est_word_im_s4 <= (neg_x ? -{est_sum[1][LANE_SUM_W-1], est_sum[1]} : {est_sum[1][LANE_SUM_W-1], est_sum[1]})
        + (neg_y ? -{est_sum[3][LANE_SUM_W-1], est_sum[3]} : {est_sum[3][LANE_SUM_W-1], est_sum[3]});
  end

  // word flags aligned with the sums
  reg [3:0] est_valid_d;
  reg [2:0] est_sof_d;
  reg [3:0] est_train_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_d <= 4'd0;
      est_sof_d   <= 3'd0;
      est_train_d <= 4'd0;
    end else begin
      est_valid_d <= {est_valid_d[2:0], in_valid};
      est_sof_d   <= {est_sof_d[1:0], in_valid & in_sof};
      est_train_d <= {est_train_d[2:0], in_valid & (|in_train)};
    end
  end

  // measurement over the training of the programmed number of superframes
  localparam [2:0] EST_IDLE = 3'd0;
  localparam [2:0] EST_ARMED = 3'd1;
  localparam [2:0] EST_RUN = 3'd2;
  localparam [2:0] EST_NORM = 3'd3;
  localparam [2:0] EST_ANGLE = 3'd4;

  reg [2:0] est_state;
  reg [3:0] est_count;
  reg est_in_train;
  reg signed [ACC_W-1:0] est_acc_re;
  reg signed [ACC_W-1:0] est_acc_im;
  reg est_cordic_go;
  wire est_valid_s4 = est_valid_d[3];
  wire est_word_train = est_train_d[3];
  wire [ACC_W-CORDIC_W+1:0] est_top_re = est_acc_re[ACC_W-1:CORDIC_W-2];
  wire [ACC_W-CORDIC_W+1:0] est_top_im = est_acc_im[ACC_W-1:CORDIC_W-2];
  wire est_fits = ((&est_top_re) | ~(|est_top_re)) & ((&est_top_im) | ~(|est_top_im));
  wire est_cordic_valid;
  // only the angle is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CORDIC_W-1:0] est_cordic_x;
  wire [CORDIC_W-1:0] est_cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] est_cordic_z;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_state <= EST_IDLE;
      est_count <= 4'd0;
      est_in_train <= 1'b0;
      est_acc_re <= {ACC_W{1'b0}};
      est_acc_im <= {ACC_W{1'b0}};
      est_cordic_go <= 1'b0;
      done <= 1'b0;
      angle <= {ANGLE_W{1'b0}};
    end else begin
      est_cordic_go <= 1'b0;
      done <= 1'b0;
      if (clear) begin
        est_state <= EST_IDLE;
      end else begin
        case (est_state)
          EST_IDLE: begin
            if (arm) est_state <= EST_ARMED;
          end
          EST_ARMED: begin
            est_acc_re <= {ACC_W{1'b0}};
            est_acc_im <= {ACC_W{1'b0}};
            est_count <= 4'd0;
            est_in_train <= 1'b0;
            if (est_sof_d[2]) est_state <= EST_RUN;
          end
          EST_RUN: begin
            if (est_valid_s4) begin
              if (est_word_train) begin
                est_acc_re <= est_acc_re + {{(ACC_W - WORD_SUM_W) {est_word_re_s4[WORD_SUM_W-1]}}, est_word_re_s4};
                est_acc_im <= est_acc_im + {{(ACC_W - WORD_SUM_W) {est_word_im_s4[WORD_SUM_W-1]}}, est_word_im_s4};
                est_in_train <= 1'b1;
              end else if (est_in_train) begin
                est_in_train <= 1'b0;
                est_count <= est_count + 4'd1;
                if (est_count + 4'd1 >= average) est_state <= EST_NORM;
              end
            end
          end
          EST_NORM: begin
            if (est_fits) begin
              est_cordic_go <= 1'b1;
              est_state <= EST_ANGLE;
            end else begin
              est_acc_re <= est_acc_re >>> 1;
              est_acc_im <= est_acc_im >>> 1;
            end
          end
          default: begin
            if (est_cordic_valid) begin
              done <= 1'b1;
              angle <= est_cordic_z;
              est_state <= EST_IDLE;
            end
          end
        endcase
      end
    end
  end

  // angle of the sum
  kb_cordic #(
      .W(CORDIC_W),
      .PW(ANGLE_W),
      .VECTORING(1)
  ) u_angle (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(est_cordic_go),
      .x_in(est_acc_re[CORDIC_W-1:0]),
      .y_in(est_acc_im[CORDIC_W-1:0]),
      .z_in({ANGLE_W{1'b0}}),
      .out_valid(est_cordic_valid),
      .x_out(est_cordic_x),
      .y_out(est_cordic_y),
      .z_out(est_cordic_z)
  );

endmodule
