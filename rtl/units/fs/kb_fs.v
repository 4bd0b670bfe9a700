module kb_fs #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,
    input wire seq_fs_en,
    input wire ctl_epoch,
    input wire [8:0] cfg_pilot_k,
    input wire [11:0] cfg_sf_words,
    input wire [6:0] cfg_train_words,
    input wire [3:0] cfg_fs_miss,
    input wire [3:0] cfg_fs_hits,
    input wire [7:0] cfg_fs_thresh,
    input wire eq_valid,
    input wire [SYMS_PER_CLK*2*12-1:0] eq_x,
    input wire [SYMS_PER_CLK*2*12-1:0] eq_y,
    output reg fs_valid,
    output reg fs_sof,
    output reg fs_epoch,
    output reg [SYMS_PER_CLK*2*12-1:0] fs_x,
    output reg [SYMS_PER_CLK*2*12-1:0] fs_y,
    output reg [SYMS_PER_CLK*2-1:0] fs_tag,
    output reg [SYMS_PER_CLK*2-1:0] fs_ref_x,
    output reg [SYMS_PER_CLK*2-1:0] fs_ref_y,
    output reg fs_lock,
    output reg fs_train_word,
    output reg fs_swap,
    output reg fs_conj_x,
    output reg fs_conj_y,
    output reg signed [$clog2(SYMS_PER_CLK)+1:0] fs_skew,
    input wire cpr_dd_valid,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_x,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_y,
    output wire fs_dd_valid,
    output wire [SYMS_PER_CLK*2*12-1:0] fs_dd_x,
    output wire [SYMS_PER_CLK*2*12-1:0] fs_dd_y
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = S * 2 * SYM_W;
  localparam integer LANE_W = LOG2_S;
  localparam integer SF_W = 12;
  localparam integer DELAY_W = LOG2_S + 2;
  localparam integer METRIC_W = 27;
  localparam integer CORR_LEN = 32;

  integer k;

  // input register and word count within the superframe period
  reg fs_valid_s1;
  reg [WORD_W-1:0] fs_a_s1;
  reg [WORD_W-1:0] fs_b_s1;
  reg [SF_W-1:0] fs_word_s1;
  reg [SF_W-1:0] fs_word_count;
  wire [SF_W-1:0] fs_sf_last = cfg_sf_words - 12'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_valid_s1   <= 1'b0;
      fs_word_count <= {SF_W{1'b0}};
    end else begin
      fs_valid_s1 <= eq_valid & seq_fs_en;
      if (eq_valid)
        fs_word_count <= (fs_word_count >= fs_sf_last) ? {SF_W{1'b0}} : fs_word_count + 12'd1;
    end
  end

  always @(posedge clk) begin
    fs_a_s1 <= eq_x;
    fs_b_s1 <= eq_y;
    fs_word_s1 <= fs_word_count;
  end

  // correlators and trackers per equalizer output
  wire corr_a_valid;
  wire corr_b_valid;
  wire [SF_W-1:0] corr_a_word;
  wire [SF_W-1:0] corr_b_word;
  wire [4*S-1:0] corr_a_hits;
  wire [4*S-1:0] corr_b_hits;
  wire corr_a_any;
  wire corr_b_any;
  wire [LANE_W-1:0] corr_a_lane;
  wire [LANE_W-1:0] corr_b_lane;
  wire [1:0] corr_a_hyp;
  wire [1:0] corr_b_hyp;
  wire [METRIC_W-1:0] corr_a_metric;
  wire [METRIC_W-1:0] corr_b_metric;
  wire track_a_lock;
  wire track_b_lock;
  wire [SF_W-1:0] track_a_word;
  wire [SF_W-1:0] track_b_word;
  wire [LANE_W-1:0] track_a_lane;
  wire [LANE_W-1:0] track_b_lane;
  wire [1:0] track_a_hyp;
  wire [1:0] track_b_hyp;
  reg fs_restart;

  kb_fs_corr #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .CORR_LEN(CORR_LEN),
      .TAG_WORD_W(SF_W),
      .LANE_W(LANE_W),
      .METRIC_W(METRIC_W)
  ) u_corr_a (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_fs_thresh(cfg_fs_thresh),
      .enable(seq_fs_en),
      .in_valid(fs_valid_s1),
      .in_word(fs_word_s1),
      .in_data(fs_a_s1),
      .out_valid(corr_a_valid),
      .out_word(corr_a_word),
      .out_hits(corr_a_hits),
      .out_any(corr_a_any),
      .out_lane(corr_a_lane),
      .out_hyp(corr_a_hyp),
      .out_metric(corr_a_metric)
  );

  kb_fs_corr #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .CORR_LEN(CORR_LEN),
      .TAG_WORD_W(SF_W),
      .LANE_W(LANE_W),
      .METRIC_W(METRIC_W)
  ) u_corr_b (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_fs_thresh(cfg_fs_thresh),
      .enable(seq_fs_en),
      .in_valid(fs_valid_s1),
      .in_word(fs_word_s1),
      .in_data(fs_b_s1),
      .out_valid(corr_b_valid),
      .out_word(corr_b_word),
      .out_hits(corr_b_hits),
      .out_any(corr_b_any),
      .out_lane(corr_b_lane),
      .out_hyp(corr_b_hyp),
      .out_metric(corr_b_metric)
  );

  kb_fs_track #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .TAG_WORD_W(SF_W),
      .METRIC_W(METRIC_W),
      .LANE_W(LANE_W)
  ) u_track_a (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_fs_en),
      .restart(fs_restart),
      .cfg_fs_hits(cfg_fs_hits),
      .cfg_fs_miss(cfg_fs_miss),
      .corr_valid(corr_a_valid),
      .corr_word(corr_a_word),
      .corr_hits(corr_a_hits),
      .corr_any(corr_a_any),
      .corr_lane(corr_a_lane),
      .corr_hyp(corr_a_hyp),
      .corr_metric(corr_a_metric),
      .track_lock(track_a_lock),
      .track_word(track_a_word),
      .track_lane(track_a_lane),
      .track_hyp(track_a_hyp)
  );

  kb_fs_track #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .TAG_WORD_W(SF_W),
      .METRIC_W(METRIC_W),
      .LANE_W(LANE_W)
  ) u_track_b (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_fs_en),
      .restart(fs_restart),
      .cfg_fs_hits(cfg_fs_hits),
      .cfg_fs_miss(cfg_fs_miss),
      .corr_valid(corr_b_valid),
      .corr_word(corr_b_word),
      .corr_hits(corr_b_hits),
      .corr_any(corr_b_any),
      .corr_lane(corr_b_lane),
      .corr_hyp(corr_b_hyp),
      .corr_metric(corr_b_metric),
      .track_lock(track_b_lock),
      .track_word(track_b_word),
      .track_lane(track_b_lane),
      .track_hyp(track_b_hyp)
  );

  // word in which each stream's superframe starts on lane 0 after rotation
  reg [SF_W-1:0] fs_start_a;
  reg [SF_W-1:0] fs_start_b;
  reg [LANE_W-1:0] fs_rot_a;
  reg [LANE_W-1:0] fs_rot_b;
  reg fs_both_lock;
  reg fs_pair_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_both_lock <= 1'b0;
      fs_pair_ok   <= 1'b0;
    end else begin
      fs_both_lock <= track_a_lock & track_b_lock & seq_fs_en;
      fs_pair_ok   <= track_a_hyp[1] != track_b_hyp[1];
    end
  end

  always @(posedge clk) begin
    fs_start_a <= (track_a_lane == {LANE_W{1'b0}}) ? track_a_word
        : (track_a_word >= fs_sf_last) ? {SF_W{1'b0}} : track_a_word + 12'd1;
    fs_start_b <= (track_b_lane == {LANE_W{1'b0}}) ? track_b_word
        : (track_b_word >= fs_sf_last) ? {SF_W{1'b0}} : track_b_word + 12'd1;
    fs_rot_a <= {LANE_W{1'b0}} - track_a_lane;
    fs_rot_b <= {LANE_W{1'b0}} - track_b_lane;
  end

  // the earlier stream waits one more word
  wire [SF_W-1:0] fs_next_a = (fs_start_a >= fs_sf_last) ? {SF_W{1'b0}} : fs_start_a + 12'd1;
  wire [SF_W-1:0] fs_next_b = (fs_start_b >= fs_sf_last) ? {SF_W{1'b0}} : fs_start_b + 12'd1;
  wire fs_same = fs_start_a == fs_start_b;
  wire fs_a_early = fs_next_a == fs_start_b;
  wire fs_b_early = fs_next_b == fs_start_a;
  wire fs_align_ok = fs_same | fs_a_early | fs_b_early;

  reg fs_locked;
  reg fs_set_swap;
  reg fs_set_conj_x;
  reg fs_set_conj_y;
  reg [DELAY_W-1:0] fs_delay_x;
  reg [DELAY_W-1:0] fs_delay_y;
  reg [DELAY_W-1:0] fs_set_skew;
  reg [SF_W-1:0] fs_frame_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_locked <= 1'b0;
      fs_restart <= 1'b0;
      fs_set_swap <= 1'b0;
      fs_set_conj_x <= 1'b0;
      fs_set_conj_y <= 1'b0;
      fs_delay_x <= {DELAY_W{1'b0}};
      fs_delay_y <= {DELAY_W{1'b0}};
      fs_set_skew <= {DELAY_W{1'b0}};
      fs_frame_word <= {SF_W{1'b0}};
    end else begin
      fs_restart <= fs_both_lock & ~(fs_pair_ok & fs_align_ok) & ~fs_restart;
      fs_locked  <= fs_both_lock & fs_pair_ok & fs_align_ok & ~fs_restart;
      if (fs_both_lock && !fs_locked) begin
        fs_set_swap <= track_a_hyp[1];
        fs_set_conj_x <= track_a_hyp[1] ? track_b_hyp[0] : track_a_hyp[0];
        fs_set_conj_y <= track_a_hyp[1] ? track_a_hyp[0] : track_b_hyp[0];
        fs_delay_x <= track_a_hyp[1] ? {1'b0, fs_b_early, fs_rot_b} : {1'b0, fs_a_early, fs_rot_a};
        fs_delay_y <= track_a_hyp[1] ? {1'b0, fs_a_early, fs_rot_a} : {1'b0, fs_b_early, fs_rot_b};
        fs_frame_word <= fs_b_early ? fs_start_a : fs_start_b;
        fs_set_skew <= {1'b0, fs_b_early, fs_rot_b} - {1'b0, fs_a_early, fs_rot_a};
      end
    end
  end

  // swap and conjugate
  reg fs_valid_s2;
  reg [WORD_W-1:0] fs_x_s2;
  reg [WORD_W-1:0] fs_y_s2;
  reg [SF_W-1:0] fs_word_s2;
  reg [WORD_W-1:0] fs_x_sel;
  reg [WORD_W-1:0] fs_y_sel;
  reg [SYM_W-1:0] part;

  always @* begin
    fs_x_sel = fs_set_swap ? fs_b_s1 : fs_a_s1;
    fs_y_sel = fs_set_swap ? fs_a_s1 : fs_b_s1;
    part = {SYM_W{1'b0}};
    for (k = 0; k < S; k = k + 1) begin
      if (fs_set_conj_x) begin
        part = fs_x_sel[2*SYM_W*k+SYM_W+:SYM_W];
        fs_x_sel[2*SYM_W*k+SYM_W+:SYM_W] = (part == {1'b1, {(SYM_W - 1) {1'b0}}}) ?
            {1'b0, {(SYM_W - 1) {1'b1}}} : -part;
      end
      if (fs_set_conj_y) begin
        part = fs_y_sel[2*SYM_W*k+SYM_W+:SYM_W];
        fs_y_sel[2*SYM_W*k+SYM_W+:SYM_W] = (part == {1'b1, {(SYM_W - 1) {1'b0}}}) ?
            {1'b0, {(SYM_W - 1) {1'b1}}} : -part;
      end
    end
  end

  always @(posedge clk) begin
    fs_x_s2 <= fs_x_sel;
    fs_y_s2 <= fs_y_sel;
    fs_word_s2 <= fs_word_s1;
  end

  // lane rotation per polarization
  wire [WORD_W-1:0] fs_x_s3;
  wire [WORD_W-1:0] fs_y_s3;
  reg fs_valid_s3;
  reg [SF_W-1:0] fs_word_s3;

  kb_fs_rot #(
      .LANES  (S),
      .ELEM_W (2 * SYM_W),
      .SHIFT_W(DELAY_W)
  ) u_rot_x (
      .clk(clk),
      .in_valid(fs_valid_s2),
      .in_delay(fs_delay_x),
      .in_data(fs_x_s2),
      .out_data(fs_x_s3)
  );

  kb_fs_rot #(
      .LANES  (S),
      .ELEM_W (2 * SYM_W),
      .SHIFT_W(DELAY_W)
  ) u_rot_y (
      .clk(clk),
      .in_valid(fs_valid_s2),
      .in_delay(fs_delay_y),
      .in_data(fs_y_s2),
      .out_data(fs_y_s3)
  );

  always @(posedge clk) begin
    if (fs_valid_s2) fs_word_s3 <= fs_word_s2;
  end

  // a rotated word is good once it and the two words before it were swapped
  // and conjugated with the locked settings
  reg fs_lock_s2;
  reg [1:0] fs_lock_hist;
  reg fs_good_s3;
  reg fs_good_s4;
  reg fs_good_s5;
  reg fs_good_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_lock_s2   <= 1'b0;
      fs_lock_hist <= 2'b00;
      fs_good_s3   <= 1'b0;
      fs_good_s4   <= 1'b0;
      fs_good_s5   <= 1'b0;
      fs_good_s6   <= 1'b0;
    end else begin
      fs_lock_s2 <= fs_locked;
      if (fs_valid_s2) begin
        fs_lock_hist <= {fs_lock_hist[0], fs_lock_s2};
        fs_good_s3   <= fs_lock_s2 & (&fs_lock_hist);
      end
      fs_good_s4 <= fs_good_s3;
      fs_good_s5 <= fs_good_s4;
      fs_good_s6 <= fs_good_s5;
    end
  end

  // superframe position, then tags and known values
  reg fs_valid_s4;
  reg [WORD_W-1:0] fs_x_s4;
  reg [WORD_W-1:0] fs_y_s4;
  reg [SF_W-1:0] fs_pos_s4;
  wire [SF_W-1:0] fs_pos_raw = fs_word_s3 - fs_frame_word;

  always @(posedge clk) begin
    fs_x_s4   <= fs_x_s3;
    fs_y_s4   <= fs_y_s3;
    fs_pos_s4 <= (fs_word_s3 >= fs_frame_word) ? fs_pos_raw : fs_pos_raw + cfg_sf_words;
  end

  wire [S*TAG_W-1:0] frame_tag;
  wire [S*REF_W-1:0] frame_ref_x;
  wire [S*REF_W-1:0] frame_ref_y;
  wire frame_sof;

  kb_fs_frame #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .TAG_WORD_W  (SF_W)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_pilot_k(cfg_pilot_k),
      .cfg_train_words(cfg_train_words),
      .in_valid(fs_valid_s4),
      .in_pos(fs_pos_s4),
      .out_tag(frame_tag),
      .out_ref_x(frame_ref_x),
      .out_ref_y(frame_ref_y),
      .out_sof(frame_sof)
  );

  // output starts on a superframe start, where the known values become right
  reg  fs_run;
  wire fs_start_s4 = fs_pos_s4 == {SF_W{1'b0}};
  wire fs_take_s4 = fs_valid_s4 & fs_good_s4 & fs_locked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fs_run <= 1'b0;
    else if (!fs_locked) fs_run <= 1'b0;
    else if (fs_take_s4 && fs_start_s4) fs_run <= 1'b1;
  end

  // two more stages so that the epoch follows the promotion on fs_train_word
  reg fs_valid_s5;
  reg fs_valid_s6;
  reg [WORD_W-1:0] fs_x_s5;
  reg [WORD_W-1:0] fs_y_s5;
  reg [WORD_W-1:0] fs_x_s6;
  reg [WORD_W-1:0] fs_y_s6;
  reg [S*TAG_W-1:0] fs_tag_s6;
  reg [S*REF_W-1:0] fs_ref_x_s6;
  reg [S*REF_W-1:0] fs_ref_y_s6;
  reg fs_sof_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_valid_s2 <= 1'b0;
      fs_valid_s3 <= 1'b0;
      fs_valid_s4 <= 1'b0;
      fs_valid_s5 <= 1'b0;
      fs_valid_s6 <= 1'b0;
      fs_valid <= 1'b0;
      fs_train_word <= 1'b0;
      fs_lock <= 1'b0;
      fs_swap <= 1'b0;
      fs_conj_x <= 1'b0;
      fs_conj_y <= 1'b0;
      fs_skew <= {DELAY_W{1'b0}};
    end else begin
      fs_valid_s2 <= fs_valid_s1;
      fs_valid_s3 <= fs_valid_s2;
      fs_valid_s4 <= fs_valid_s3;
      fs_valid_s5 <= fs_take_s4 & (fs_run | fs_start_s4);
      fs_valid_s6 <= fs_valid_s5 & fs_good_s5 & fs_locked;
      fs_valid <= fs_valid_s6 & fs_good_s6 & fs_locked;
      fs_train_word <= fs_take_s4 & fs_start_s4;
      fs_lock <= fs_locked;
      fs_swap <= fs_set_swap;
      fs_conj_x <= fs_set_conj_x;
      fs_conj_y <= fs_set_conj_y;
      fs_skew <= fs_locked ? fs_set_skew : {DELAY_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    fs_x_s5 <= fs_x_s4;
    fs_y_s5 <= fs_y_s4;
    fs_x_s6 <= fs_x_s5;
    fs_y_s6 <= fs_y_s5;
    fs_tag_s6 <= frame_tag;
    fs_ref_x_s6 <= frame_ref_x;
    fs_ref_y_s6 <= frame_ref_y;
    fs_sof_s6 <= frame_sof;
    fs_x <= fs_x_s6;
    fs_y <= fs_y_s6;
    fs_tag <= fs_tag_s6;
    fs_ref_x <= fs_ref_x_s6;
    fs_ref_y <= fs_ref_y_s6;
    fs_sof <= fs_sof_s6;
    fs_epoch <= ctl_epoch;
  end

  // decision path back to equalizer order
  kb_fs_inv #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .DELAY_W(DELAY_W)
  ) u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .set_lock(fs_locked),
      .set_swap(fs_set_swap),
      .set_conj_x(fs_set_conj_x),
      .set_conj_y(fs_set_conj_y),
      .set_delay_x(fs_delay_x),
      .set_delay_y(fs_delay_y),
      .cpr_dd_valid(cpr_dd_valid),
      .cpr_dd_x(cpr_dd_x),
      .cpr_dd_y(cpr_dd_y),
      .fs_dd_valid(fs_dd_valid),
      .fs_dd_x(fs_dd_x),
      .fs_dd_y(fs_dd_y)
  );

endmodule
