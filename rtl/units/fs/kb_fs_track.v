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


  reg track_cand;
  reg [3:0] track_hits;
  reg [3:0] track_miss;
  reg [METRIC_W-1:0] track_metric;

  wire track_due = corr_valid && track_cand && (corr_word == track_word);
  wire [LANE_W+1:0] track_index = {track_lane, track_hyp};
  wire track_seen = corr_hits[track_index];
  wire track_stronger = corr_any && (track_hits == 4'd1) && (corr_metric > track_metric);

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
    end else if (corr_valid) begin
      if (track_lock) begin
        if (track_due) begin
          if (track_seen) begin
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
      end else if (track_due && track_seen) begin
        track_hits <= track_hits + 4'd1;
        if (track_hits + 4'd1 >= cfg_fs_hits) track_lock <= 1'b1;
      end else if ((!track_cand || track_due || track_stronger) && corr_any) begin
        track_cand <= 1'b1;
        track_hits <= 4'd1;
        track_word <= corr_word;
        track_lane <= corr_lane;
        track_hyp <= corr_hyp;
        track_metric <= corr_metric;
      end else if (track_due) begin
        track_cand <= 1'b0;
        track_hits <= 4'd0;
      end
    end
  end

endmodule
