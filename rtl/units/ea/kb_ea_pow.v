module kb_ea_pow (
    clk,
    rst_n,
    restart,
    cfg_cma_conv,
    floor,
    in_valid,
    in_x,
    in_y,
    conv
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer ERR_W = 16;
  parameter integer ERR_FRAC = 11;

  `include "kb_build.vh"
  `include "kb_regs.vh"

  localparam integer LANE_BUS_W = S * 2 * ERR_W;
  localparam integer NUM_SYM = 2 * S;
  localparam integer LEVELS = LOG2_S + 1;
  localparam integer POW_W = 12;
  localparam integer POW_FRAC = 8;
  localparam integer SQ_W = 2 * POW_W;
  localparam integer TREE_W = SQ_W + LEVELS;
  localparam integer MEAN_W = SQ_W;
  localparam integer SMOOTH = 6;
  localparam integer ACC_W = MEAN_W + SMOOTH;
  localparam integer LATENCY = LEVELS + 2;

  // The error has settled when, in SETTLED_WINDOWS windows of 2^WINDOW_LOG2 blocks in a row, no
  // window sum falls below the lowest earlier sum by more than 2^-FALL_LOG2 of that sum above the
  // floor, or 2^-NOISE_LOG2 of the whole sum if that is more. Until the next restart the flag then
  // follows the ceiling alone, so that the change of error at the DD switch does not drop it.
  localparam integer WINDOW_LOG2 = 9;
  localparam integer WINDOW_W = MEAN_W + WINDOW_LOG2;
  localparam integer FALL_LOG2 = 4;
  localparam integer NOISE_LOG2 = 5;

  // On a noiseless link the cost falls geometrically to the rounding floor, so a window whose mean
  // is within 2^-7 of the floor counts as settled whatever its fall.
  localparam [WINDOW_W:0] QUIET_SUM = {{WINDOW_W{1'b0}}, 1'b1} << (2 * POW_FRAC - 7 + WINDOW_LOG2);
  localparam integer RUN_W = 2;
  localparam [RUN_W-1:0] SETTLED_WINDOWS = 2'd3;

  // the filter restarts at 1.0
  localparam [ACC_W-1:0] ACC_START = {{(ACC_W - 1) {1'b0}}, 1'b1} << (2 * POW_FRAC + SMOOTH);

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire [F_CMA_CONV_W-1:0] cfg_cma_conv;
  input wire [F_CMA_CONV_W-1:0] floor;
  input wire in_valid;
  input wire [LANE_BUS_W-1:0] in_x;
  input wire [LANE_BUS_W-1:0] in_y;
  output reg conv;

  wire [2*LANE_BUS_W-1:0] ea_pow_lanes = {in_y, in_x};
  reg [LATENCY-1:0] ea_pow_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_pow_valid <= {LATENCY{1'b0}};
    end else begin
      ea_pow_valid <= {ea_pow_valid[LATENCY-2:0], in_valid};
    end
  end

  // squares per symbol with 2*POW_FRAC fraction bits
  wire [2*NUM_SYM*SQ_W-1:0] ea_pow_sq_s1;

  genvar j;
  generate
    for (j = 0; j < NUM_SYM; j = j + 1) begin : g_sym
      kb_ea_pow_sq #(
          .ERR_W(ERR_W),
          .ERR_FRAC(ERR_FRAC),
          .POW_W(POW_W),
          .POW_FRAC(POW_FRAC)
      ) u_sq (
          .clk(clk),
          .in_err(ea_pow_lanes[2*ERR_W*j+:2*ERR_W]),
          .out_sq(ea_pow_sq_s1[2*SQ_W*j+:2*SQ_W])
      );
    end
  endgenerate

  // the sum of the block, of which only the mean is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_W-1:0] ea_pow_total;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_ea_pow_tree #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .IN_W(SQ_W)
  ) u_tree (
      .clk(clk),
      .in_sq(ea_pow_sq_s1),
      .out_sum(ea_pow_total)
  );

  // block mean and first-order smoothing over 2^SMOOTH blocks
  wire [MEAN_W-1:0] ea_pow_mean = ea_pow_total[TREE_W-1:LEVELS];
  reg [ACC_W-1:0] ea_pow_acc;
  wire [MEAN_W-1:0] ea_pow_level = ea_pow_acc[ACC_W-1:SMOOTH];

  // the ceiling is counted from the error floor of the format
  reg [F_CMA_CONV_W:0] ea_pow_thresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_pow_thresh <= {(F_CMA_CONV_W + 1) {1'b0}};
    end else begin
      ea_pow_thresh <= {1'b0, cfg_cma_conv} + {1'b0, floor};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_pow_acc <= ACC_START;
    end else if (restart) begin
      ea_pow_acc <= ACC_START;
    end else if (ea_pow_valid[LATENCY-1]) begin
      ea_pow_acc <= ea_pow_acc + {{SMOOTH{1'b0}}, ea_pow_mean} - {{SMOOTH{1'b0}}, ea_pow_level};
    end
  end

  // settling, on the sum of the block means over each window
  reg [WINDOW_LOG2-1:0] ea_pow_word;
  reg [WINDOW_W-1:0] ea_pow_sum;
  reg [WINDOW_W-1:0] ea_pow_last;
  reg [WINDOW_W-1:0] ea_pow_low;
  reg ea_pow_primed;
  reg ea_pow_window_end;
  reg ea_pow_window_end_d;
  reg ea_pow_check;
  reg [WINDOW_W:0] ea_pow_fall;
  reg [WINDOW_W:0] ea_pow_excess;
  reg [WINDOW_W:0] ea_pow_above;
  reg ea_pow_quiet;
  reg [WINDOW_W-1:0] ea_pow_bound;
  reg [RUN_W-1:0] ea_pow_run;

  wire ea_pow_word_last = ea_pow_valid[LATENCY-1] && (ea_pow_word == {WINDOW_LOG2{1'b1}});
  wire [WINDOW_W-1:0] ea_pow_sum_next = ea_pow_sum + {{WINDOW_LOG2{1'b0}}, ea_pow_mean};
  wire [WINDOW_W:0] ea_pow_floor_sum = {
    {(WINDOW_W + 1 - F_CMA_CONV_W - WINDOW_LOG2) {1'b0}}, floor, {WINDOW_LOG2{1'b0}}
  };
  wire [WINDOW_W-1:0] ea_pow_trend = ea_pow_excess[WINDOW_W] ? {WINDOW_W{1'b0}} :
      (ea_pow_excess[WINDOW_W-1:0] >> FALL_LOG2);
  wire [WINDOW_W-1:0] ea_pow_noise = ea_pow_low >> NOISE_LOG2;
  wire ea_pow_new_low = ~ea_pow_fall[WINDOW_W];
  wire ea_pow_settled = ~ea_pow_new_low | (ea_pow_fall[WINDOW_W-1:0] <= ea_pow_bound) | ea_pow_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_pow_word <= {WINDOW_LOG2{1'b0}};
      ea_pow_sum <= {WINDOW_W{1'b0}};
      ea_pow_last <= {WINDOW_W{1'b0}};
      ea_pow_low <= {WINDOW_W{1'b0}};
      ea_pow_primed <= 1'b0;
      ea_pow_window_end <= 1'b0;
      ea_pow_window_end_d <= 1'b0;
      ea_pow_check <= 1'b0;
      ea_pow_fall <= {(WINDOW_W + 1) {1'b0}};
      ea_pow_excess <= {(WINDOW_W + 1) {1'b0}};
      ea_pow_above <= {(WINDOW_W + 1) {1'b0}};
      ea_pow_quiet <= 1'b0;
      ea_pow_bound <= {WINDOW_W{1'b0}};
      ea_pow_run <= {RUN_W{1'b0}};
    end else if (restart) begin
      ea_pow_word <= {WINDOW_LOG2{1'b0}};
      ea_pow_sum <= {WINDOW_W{1'b0}};
      ea_pow_primed <= 1'b0;
      ea_pow_window_end <= 1'b0;
      ea_pow_window_end_d <= 1'b0;
      ea_pow_check <= 1'b0;
      ea_pow_run <= {RUN_W{1'b0}};
    end else begin
      if (ea_pow_valid[LATENCY-1]) begin
        ea_pow_word <= ea_pow_word + 1'b1;
        ea_pow_sum  <= ea_pow_word_last ? {WINDOW_W{1'b0}} : ea_pow_sum_next;
      end
      if (ea_pow_word_last) begin
        ea_pow_last <= ea_pow_sum_next;
      end

      // fall below the lowest window so far, positive when the new window is lower
      ea_pow_window_end <= ea_pow_word_last;
      if (ea_pow_window_end) begin
        ea_pow_fall   <= {1'b0, ea_pow_low} - {1'b0, ea_pow_last};
        ea_pow_excess <= {1'b0, ea_pow_low} - ea_pow_floor_sum;
        ea_pow_above  <= {1'b0, ea_pow_last} - ea_pow_floor_sum;
      end

      ea_pow_window_end_d <= ea_pow_window_end;
      if (ea_pow_window_end_d) begin
        ea_pow_bound <= (ea_pow_trend > ea_pow_noise) ? ea_pow_trend : ea_pow_noise;
        ea_pow_quiet <= ea_pow_above[WINDOW_W] | (ea_pow_above < QUIET_SUM);
      end

      // the first window after a restart only sets the lowest sum
      ea_pow_check <= ea_pow_window_end_d & ea_pow_primed;
      if (ea_pow_window_end_d && !ea_pow_primed) begin
        ea_pow_primed <= 1'b1;
        ea_pow_low <= ea_pow_last;
      end

      if (ea_pow_check) begin
        if (ea_pow_new_low) begin
          ea_pow_low <= ea_pow_last;
        end
        if (ea_pow_run != SETTLED_WINDOWS) begin
          ea_pow_run <= ea_pow_settled ? ea_pow_run + 1'b1 : {RUN_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv <= 1'b0;
    end else begin
      conv <= ~restart & (ea_pow_run == SETTLED_WINDOWS) &
          (ea_pow_level < {{(MEAN_W - F_CMA_CONV_W - 1) {1'b0}}, ea_pow_thresh});
    end
  end

endmodule
