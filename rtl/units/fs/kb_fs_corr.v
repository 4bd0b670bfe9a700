module kb_fs_corr #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer CORR_LEN = 32,
    parameter integer TAG_WORD_W = 12,
    parameter integer LANE_W = 5,
    parameter integer METRIC_W = 27
) (
    input wire clk,
    input wire rst_n,
    input wire [7:0] cfg_fs_thresh,
    input wire enable,
    input wire in_valid,
    input wire [TAG_WORD_W-1:0] in_word,
    input wire [SYMS_PER_CLK*2*12-1:0] in_data,
    output reg out_valid,
    output reg [TAG_WORD_W-1:0] out_word,
    output reg [4*SYMS_PER_CLK-1:0] out_hits,
    output reg out_any,
    output reg [LANE_W-1:0] out_lane,
    output reg [1:0] out_hyp,
    output reg [METRIC_W-1:0] out_metric
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer D_W = 10;
  localparam integer D_SHIFT = 2 * SYM_FRAC - 6;
  localparam integer PWR_W = 2 * SYM_W;
  localparam integer PSUM_W = PWR_W + LOG2_S + 1;
  localparam integer PNORM_W = 10;
  localparam integer PNORM_SHIFT = LOG2_S + 2 * SYM_FRAC - 7;
  localparam integer THR_W = 8 + PNORM_W;
  localparam integer NPOW1 = S / 4;
  localparam integer NPOW2 = S / 16;

  genvar i;
  integer k;

  // input word and the symbol before it
  reg [SYM_W-1:0] corr_last_re;
  reg [SYM_W-1:0] corr_last_im;
  reg [1:0] corr_valid_pipe;
  reg [TAG_WORD_W-1:0] corr_word_s1;
  reg [TAG_WORD_W-1:0] corr_word_s2;

  always @(posedge clk) begin
    if (in_valid) begin
      corr_last_re <= in_data[2*SYM_W*(S-1)+:SYM_W];
      corr_last_im <= in_data[2*SYM_W*(S-1)+SYM_W+:SYM_W];
    end
    corr_word_s1 <= in_word;
    corr_word_s2 <= corr_word_s1;
  end

  // differential products and symbol power
  wire [S*2*D_W-1:0] corr_d_s2;
  wire [S*PWR_W-1:0] corr_pwr_s2;

  generate
    for (i = 0; i < S; i = i + 1) begin : g_diff
      wire [2*SYM_W-1:0] old;

      if (i == 0) begin : g_first
        assign old = {corr_last_im, corr_last_re};
      end else begin : g_rest
        assign old = in_data[2*SYM_W*(i-1)+:2*SYM_W];
      end

      kb_fs_corr_lane #(
          .SYM_W  (SYM_W),
          .D_W    (D_W),
          .D_SHIFT(D_SHIFT)
      ) u_lane (
          .clk(clk),
          .in_cur(in_data[2*SYM_W*i+:2*SYM_W]),
          .in_old(old),
          .out_diff(corr_d_s2[2*D_W*i+:2*D_W]),
          .out_pwr(corr_pwr_s2[PWR_W*i+:PWR_W])
      );
    end
  endgenerate

  // valid pipeline, a result needs the word after its own
  // the word held from before a low enable is dropped, so no result spans the gap
  reg corr_have_prev;
  reg [TAG_WORD_W-1:0] corr_word_prev;
  reg [S*2*D_W-1:0] corr_d_prev;
  reg [9:0] corr_valid_late;
  reg [2:0] corr_pow_valid;
  wire corr_valid_s2 = corr_valid_pipe[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_pipe <= 2'd0;
      corr_have_prev  <= 1'b0;
      corr_valid_late <= 10'd0;
      corr_pow_valid  <= 3'd0;
    end else begin
      corr_pow_valid  <= {corr_pow_valid[1:0], corr_valid_s2};
      corr_valid_pipe <= {corr_valid_pipe[0], in_valid};
      if (!enable) corr_have_prev <= 1'b0;
      else if (corr_valid_s2) corr_have_prev <= 1'b1;
      corr_valid_late <= {corr_valid_late[8:0], corr_valid_s2 & corr_have_prev};
    end
  end

  always @(posedge clk) begin
    if (corr_valid_s2) begin
      corr_d_prev <= corr_d_s2;
      corr_word_prev <= corr_word_s2;
    end
  end

  // the first element and those past the reach of the last position are not correlated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*S*2*D_W-1:0] corr_window = {corr_d_s2, corr_d_prev};
  /* verilator lint_on UNUSEDSIGNAL */

  // word count of each result
  reg  [TAG_WORD_W-1:0] corr_word_s3;
  reg  [TAG_WORD_W-1:0] corr_word_s4;
  reg  [TAG_WORD_W-1:0] corr_word_s5;
  reg  [TAG_WORD_W-1:0] corr_word_s6;
  reg  [TAG_WORD_W-1:0] corr_word_s7;
  reg  [TAG_WORD_W-1:0] corr_word_s8;
  reg  [TAG_WORD_W-1:0] corr_word_s9;

  always @(posedge clk) begin
    corr_word_s3 <= corr_word_prev;
    corr_word_s4 <= corr_word_s3;
    corr_word_s5 <= corr_word_s4;
    corr_word_s6 <= corr_word_s5;
    corr_word_s7 <= corr_word_s6;
    corr_word_s8 <= corr_word_s7;
    corr_word_s9 <= corr_word_s8;
  end

  localparam integer NSUM = 2 * S;
  localparam integer NCHUNK = 8;
  localparam integer POSITIONS = NSUM / NCHUNK;
  localparam integer CHUNK_ELEMS = POSITIONS / 2 + CORR_LEN - 1;

  // Position p correlates from window element p/2 + 1, so every block of positions takes its own
  // slice of the window and the blocks are the same module.
  wire [4*S*METRIC_W-1:0] corr_metric_s7;
  genvar gn;

  generate
    for (gn = 0; gn < NCHUNK; gn = gn + 1) begin : g_chunk
      kb_fs_corr_chunk #(
          .POSITIONS(POSITIONS),
          .CORR_LEN (CORR_LEN),
          .D_W      (D_W),
          .METRIC_W (METRIC_W)
      ) u_chunk (
          .clk(clk),
          .in_window(corr_window[2*D_W*(gn*POSITIONS/2+1)+:2*D_W*CHUNK_ELEMS]),
          .out_metric(corr_metric_s7[2*POSITIONS*METRIC_W*gn+:2*POSITIONS*METRIC_W])
      );
    end
  endgenerate

  integer m;
  integer half;

  // window power over the two words, summed in three steps
  reg [PSUM_W-1:0] corr_pow1_s3[0:NPOW1-1];
  reg [PSUM_W-1:0] corr_pow2_s4[0:NPOW2-1];
  reg [PSUM_W-1:0] corr_pow_sum;
  reg [PSUM_W-1:0] corr_pow_s5;
  reg [PSUM_W-1:0] corr_pow_prev;
  wire [PSUM_W:0] corr_pow_pair = ({1'b0, corr_pow_s5} + {1'b0, corr_pow_prev}) >> PNORM_SHIFT;
  reg [PNORM_W-1:0] corr_pnorm_s6;
  reg [THR_W-1:0] corr_thr_s7;
  // the low bits of the squared threshold are below the metric resolution
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*THR_W-1:0] corr_thr_sq_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [METRIC_W-1:0] corr_thr_s8 = {
    {(METRIC_W + 16 - 2 * THR_W) {1'b0}}, corr_thr_sq_s8[2*THR_W-1:16]
  };

  reg [PSUM_W-1:0] corr_pow_tree[0:NPOW2-1];

  always @* begin
    for (m = 0; m < NPOW2; m = m + 1) corr_pow_tree[m] = corr_pow2_s4[m];
    for (half = NPOW2 / 2; half >= 1; half = half / 2) begin
      for (m = 0; m < half; m = m + 1) corr_pow_tree[m] = corr_pow_tree[2*m] + corr_pow_tree[2*m+1];
    end
    corr_pow_sum = corr_pow_tree[0];
  end

  always @(posedge clk) begin
    for (k = 0; k < NPOW1; k = k + 1) begin
      corr_pow1_s3[k] <= {{(PSUM_W - PWR_W) {1'b0}}, corr_pwr_s2[PWR_W*4*k+:PWR_W]}
          + {{(PSUM_W - PWR_W) {1'b0}}, corr_pwr_s2[PWR_W*(4*k+1)+:PWR_W]}
          + {{(PSUM_W - PWR_W) {1'b0}}, corr_pwr_s2[PWR_W*(4*k+2)+:PWR_W]}
          + {{(PSUM_W - PWR_W) {1'b0}}, corr_pwr_s2[PWR_W*(4*k+3)+:PWR_W]};
    end
    for (k = 0; k < NPOW2; k = k + 1) begin
      corr_pow2_s4[k] <= corr_pow1_s3[4*k] + corr_pow1_s3[4*k+1] + corr_pow1_s3[4*k+2]
          + corr_pow1_s3[4*k+3];
    end
    corr_pow_s5 <= corr_pow_sum;
    if (corr_pow_valid[2]) corr_pow_prev <= corr_pow_s5;
    corr_pnorm_s6 <= (|corr_pow_pair[PSUM_W:PNORM_W]) ? {PNORM_W{1'b1}} : corr_pow_pair[PNORM_W-1:0];
    corr_thr_s7 <= cfg_fs_thresh * corr_pnorm_s6;
    corr_thr_sq_s8 <= corr_thr_s7 * corr_thr_s7;
  end

  // hits against the threshold
  reg [4*S*METRIC_W-1:0] corr_metric_s8;
  reg [4*S-1:0] corr_hit_s9;
  reg [4*S*METRIC_W-1:0] corr_metric_s9;

  always @(posedge clk) begin
    corr_metric_s8 <= corr_metric_s7;
    corr_metric_s9 <= corr_metric_s8;
    for (k = 0; k < 4 * S; k = k + 1) begin
      corr_hit_s9[k] <= corr_metric_s8[METRIC_W*k+:METRIC_W] > corr_thr_s8;
    end
  end

  // strongest hit of the word, reduced as a tree of four-way stages
  localparam integer ENTRY_W = METRIC_W + LANE_W + 2;
  localparam integer N11 = S / 4;
  localparam integer N12 = S / 16;
  reg [ENTRY_W-1:0] lane_cand[0:3];
  reg [ENTRY_W-1:0] final_tree[1:2*N12-1];
  reg [ENTRY_W-1:0] left10;
  reg [ENTRY_W-1:0] right10;
  reg [ENTRY_W-1:0] left11;
  reg [ENTRY_W-1:0] right11;
  reg [ENTRY_W-1:0] left12;
  reg [ENTRY_W-1:0] right12;
  reg [S*ENTRY_W-1:0] corr_lane_best;
  reg [S*ENTRY_W-1:0] corr_lane_best_s10;
  reg [N11*ENTRY_W-1:0] corr_best4;
  reg [N11*ENTRY_W-1:0] corr_best4_s11;
  reg [N12*ENTRY_W-1:0] corr_best16;
  reg [N12*ENTRY_W-1:0] corr_best16_s12;
  reg [ENTRY_W-1:0] corr_best;
  reg [METRIC_W-1:0] corr_value;
  reg [4*S-1:0] corr_hit_s10;
  reg [4*S-1:0] corr_hit_s11;
  reg [4*S-1:0] corr_hit_s12;
  reg [TAG_WORD_W-1:0] corr_word_s10;
  reg [TAG_WORD_W-1:0] corr_word_s11;
  reg [TAG_WORD_W-1:0] corr_word_s12;
  integer j;

  // an entry is {lane, hypothesis, metric}, a tie keeps the lower index. The
  // function is automatic because several processes call it.
  function automatic [ENTRY_W-1:0] stronger;
    input [ENTRY_W-1:0] first;
    input [ENTRY_W-1:0] second;
    begin
      stronger = (second[METRIC_W-1:0] > first[METRIC_W-1:0]) ? second : first;
    end
  endfunction

  always @* begin
    for (k = 0; k < S; k = k + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        corr_value = corr_hit_s9[4*k+j] ? corr_metric_s9[METRIC_W*(4*k+j)+:METRIC_W] : {METRIC_W{1'b0}};
        lane_cand[j] = {k[LANE_W-1:0], j[1:0], corr_value};
      end
      left10 = stronger(lane_cand[0], lane_cand[1]);
      right10 = stronger(lane_cand[2], lane_cand[3]);
      corr_lane_best[ENTRY_W*k+:ENTRY_W] = stronger(left10, right10);
    end
  end

  always @* begin
    for (k = 0; k < N11; k = k + 1) begin
      left11 = stronger(corr_lane_best_s10[ENTRY_W*(4*k)+:ENTRY_W],
                        corr_lane_best_s10[ENTRY_W*(4*k+1)+:ENTRY_W]);
      right11 = stronger(corr_lane_best_s10[ENTRY_W*(4*k+2)+:ENTRY_W],
                         corr_lane_best_s10[ENTRY_W*(4*k+3)+:ENTRY_W]);
      corr_best4[ENTRY_W*k+:ENTRY_W] = stronger(left11, right11);
    end
  end

  always @* begin
    for (k = 0; k < N12; k = k + 1) begin
      left12 = stronger(corr_best4_s11[ENTRY_W*(4*k)+:ENTRY_W],
                        corr_best4_s11[ENTRY_W*(4*k+1)+:ENTRY_W]);
      right12 = stronger(corr_best4_s11[ENTRY_W*(4*k+2)+:ENTRY_W],
                         corr_best4_s11[ENTRY_W*(4*k+3)+:ENTRY_W]);
      corr_best16[ENTRY_W*k+:ENTRY_W] = stronger(left12, right12);
    end
  end

  always @* begin
    // heap order, node k holds the stronger of nodes 2k and 2k+1
    for (k = 0; k < N12; k = k + 1) final_tree[N12+k] = corr_best16_s12[ENTRY_W*k+:ENTRY_W];
    for (k = N12 - 1; k >= 1; k = k - 1)
    final_tree[k] = stronger(final_tree[2*k], final_tree[2*k+1]);
    corr_best = final_tree[1];
  end

  always @(posedge clk) begin
    corr_lane_best_s10 <= corr_lane_best;
    corr_hit_s10 <= corr_hit_s9;
    corr_word_s10 <= corr_word_s9;
    corr_best4_s11 <= corr_best4;
    corr_hit_s11 <= corr_hit_s10;
    corr_word_s11 <= corr_word_s10;
    corr_best16_s12 <= corr_best16;
    corr_hit_s12 <= corr_hit_s11;
    corr_word_s12 <= corr_word_s11;
    out_any <= |corr_hit_s12;
    out_metric <= corr_best[METRIC_W-1:0];
    out_hyp <= corr_best[METRIC_W+:2];
    out_lane <= corr_best[METRIC_W+2+:LANE_W];
    out_hits <= corr_hit_s12;
    out_word <= corr_word_s12;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= corr_valid_late[9];
  end

endmodule
