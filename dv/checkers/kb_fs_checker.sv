module kb_fs_checker #(
    parameter int S = 32
) (
    input logic clk,
    input logic rst_n,
    input logic seq_fs_en,
    input logic fs_valid,
    input logic fs_sof,
    input logic [2*S-1:0] fs_tag,
    input logic fs_lock,
    input logic fs_train_word,
    input logic cpr_dd_valid,
    input logic fs_dd_valid
);

  localparam logic [1:0] TAG_TRAIN = 2'd2;

  int unsigned since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  logic tag_illegal;
  always_comb begin
    tag_illegal = 1'b0;
    for (int i = 0; i < S; i++) if (fs_tag[2*i+:2] == 2'd3) tag_illegal = 1'b1;
  end

  // words leave only while locked
  a_valid_locked :
  assert property (@(posedge clk) disable iff (!rst_n) fs_valid |-> fs_lock);

  a_train_word_locked :
  assert property (@(posedge clk) disable iff (!rst_n) fs_train_word |-> fs_lock);

  // the promotion pulse leads the superframe start by two clocks
  a_train_word_leads_sof :
  assert property (@(posedge clk) disable iff (!rst_n) fs_train_word |-> ##2 (!fs_valid || fs_sof));

  a_sof_is_training :
  assert property (@(posedge clk) disable iff (!rst_n) fs_valid && fs_sof |-> fs_tag[1:0] == TAG_TRAIN);

  a_tag_legal :
  assert property (@(posedge clk) disable iff (!rst_n) fs_valid |-> !tag_illegal);

  a_disabled_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset > 3 && !$past(seq_fs_en, 1) && !$past(seq_fs_en, 2) && !$past(seq_fs_en, 3)
      |-> !fs_lock);

  a_dd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset > 1 && fs_dd_valid |-> $past(cpr_dd_valid, 1));

  a_dd_locked :
  assert property (@(posedge clk) disable iff (!rst_n) fs_dd_valid |-> fs_lock);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({fs_valid, fs_lock, fs_train_word, fs_dd_valid}));

  c_lock : cover property (@(posedge clk) disable iff (!rst_n) $rose(fs_lock));
  c_loss : cover property (@(posedge clk) disable iff (!rst_n) $fell(fs_lock));

endmodule

bind kb_fs kb_fs_checker #(
    .S(SYMS_PER_CLK)
) u_fs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fs_en(seq_fs_en),
    .fs_valid(fs_valid),
    .fs_sof(fs_sof),
    .fs_tag(fs_tag),
    .fs_lock(fs_lock),
    .fs_train_word(fs_train_word),
    .cpr_dd_valid(cpr_dd_valid),
    .fs_dd_valid(fs_dd_valid)
);
