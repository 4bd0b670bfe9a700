module kb_fs_track #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer TAG_WORD_W = 12,
    parameter integer METRIC_W = 27,
    parameter integer LANE_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire restart,
    input wire [3:0] cfg_fs_hits,
    input wire [3:0] cfg_fs_miss,
    input wire corr_valid,
    input wire [TAG_WORD_W-1:0] corr_word,
    input wire [4*SYMS_PER_CLK-1:0] corr_hits,
    input wire corr_any,
    input wire [LANE_W-1:0] corr_lane,
    input wire [1:0] corr_hyp,
    input wire [METRIC_W-1:0] corr_metric,
    output reg track_lock,
    output reg [TAG_WORD_W-1:0] track_word,
    output reg [LANE_W-1:0] track_lane,
    output reg [1:0] track_hyp
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  /* verilator lint_on UNUSEDPARAM */

  // lanes next to a word edge whose peak may lie in the neighbouring word
  localparam integer EDGE = 2;
  localparam integer EDGE_HIGH = S - EDGE;

  // The tracker judges a word when the next one arrives, so that a peak
  // which moved across a word edge is seen from both sides.
  reg mid_valid;
  reg [TAG_WORD_W-1:0] mid_word;
  reg [4*S-1:0] mid_hits;
  reg mid_any;
  reg [LANE_W-1:0] mid_lane;
  reg [1:0] mid_hyp;
  reg [METRIC_W-1:0] mid_metric;
  reg before_valid;
  reg [TAG_WORD_W-1:0] before_word;
  reg before_any;
  reg [LANE_W-1:0] before_lane;
  reg [1:0] before_hyp;
  reg [METRIC_W-1:0] before_metric;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
      before_valid <= 1'b0;
    end else if (!enable || restart) begin
      mid_valid <= 1'b0;
      before_valid <= 1'b0;
    end else if (corr_valid) begin
      mid_valid <= 1'b1;
      before_valid <= mid_valid;
    end
  end

  always @(posedge clk) begin
    if (corr_valid) begin
      mid_word <= corr_word;
      mid_hits <= corr_hits;
      mid_any <= corr_any;
      mid_lane <= corr_lane;
      mid_hyp <= corr_hyp;
      mid_metric <= corr_metric;
      before_word <= mid_word;
      before_any <= mid_any;
      before_lane <= mid_lane;
      before_hyp <= mid_hyp;
      before_metric <= mid_metric;
    end
  end

  reg track_cand;
  reg [3:0] track_hits;
  reg [3:0] track_miss;
  reg [METRIC_W-1:0] track_metric;

  // a hit counts only where it is the peak of the training
  wire judge = corr_valid && mid_valid;
  wire track_due = judge && track_cand && (mid_word == track_word);
  wire [LANE_W+1:0] track_index = {track_lane, track_hyp};
  wire track_seen = mid_hits[track_index];
  wire track_peak = mid_any && (mid_lane == track_lane) && (mid_hyp == track_hyp);
  wire beaten_before = before_valid && before_any && (track_lane < EDGE[LANE_W-1:0]) &&
      (before_lane >= EDGE_HIGH[LANE_W-1:0]) && (before_hyp == track_hyp) &&
      (before_metric > mid_metric);
  wire beaten_after = corr_any && (track_lane >= EDGE_HIGH[LANE_W-1:0]) &&
      (corr_lane < EDGE[LANE_W-1:0]) && (corr_hyp == track_hyp) && (corr_metric > mid_metric);
  wire track_confirm = track_seen && track_peak && !beaten_before && !beaten_after;
  wire track_stronger = mid_any && (track_hits == 4'd1) && (mid_metric > track_metric);

  // candidate, confirmation and flywheel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_cand <= 1'b0;
      track_lock <= 1'b0;
      track_hits <= 4'd0;
      track_miss <= 4'd0;
      track_word <= {TAG_WORD_W{1'b0}};
      track_lane <= {LANE_W{1'b0}};
      track_hyp <= 2'd0;
      track_metric <= {METRIC_W{1'b0}};
    end else if (!enable || restart) begin
      track_cand <= 1'b0;
      track_lock <= 1'b0;
      track_hits <= 4'd0;
      track_miss <= 4'd0;
    end else if (judge) begin
      if (track_lock) begin
        if (track_due) begin
          if (track_confirm) begin
            track_miss <= 4'd0;
          end else if (track_miss + 4'd1 >= cfg_fs_miss) begin
            track_lock <= 1'b0;
            track_cand <= 1'b0;
            track_hits <= 4'd0;
            track_miss <= 4'd0;
          end else begin
            track_miss <= track_miss + 4'd1;
          end
        end
      end else if (track_due && track_confirm) begin
        track_hits <= track_hits + 4'd1;
        if (track_hits + 4'd1 >= cfg_fs_hits) track_lock <= 1'b1;
      end else if (track_due && beaten_after) begin
        // the next word is judged next and becomes the candidate
        track_cand <= 1'b0;
        track_hits <= 4'd0;
      end else if (track_due && beaten_before) begin
        track_hits   <= 4'd1;
        track_word   <= before_word;
        track_lane   <= before_lane;
        track_metric <= before_metric;
      end else if ((!track_cand || track_due || track_stronger) && mid_any) begin
        track_cand <= 1'b1;
        track_hits <= 4'd1;
        track_word <= mid_word;
        track_lane <= mid_lane;
        track_hyp <= mid_hyp;
        track_metric <= mid_metric;
      end else if (track_due) begin
        track_cand <= 1'b0;
        track_hits <= 4'd0;
      end
    end
  end

endmodule
