module kb_fr_checker #(
    parameter int LATENCY = 9
) (
    input logic clk,
    input logic rst_n,
    input logic seq_fr_en,
    input logic fs_valid,
    input logic fs_sof,
    input logic fr_valid,
    input logic fr_sof,
    input logic fr_lock,
    input logic signed [31:0] fr_freq,
    input logic [2:0] fr_state
);

  localparam logic [2:0] FR_FINE = 3'd4;

  int unsigned since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // fixed latency for every word and its start flag
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset > LATENCY |-> fr_valid == $past(fs_valid, LATENCY));

  a_sof_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset > LATENCY && fr_valid |-> fr_sof == $past(fs_sof, LATENCY));

  a_disabled_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_fr_en |=> fr_freq == 0 && !fr_lock);

  a_lock_in_fine :
  assert property (@(posedge clk) disable iff (!rst_n) fr_lock |-> fr_state == FR_FINE);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({fr_valid, fr_lock, fr_freq}));

  c_lock : cover property (@(posedge clk) disable iff (!rst_n) $rose(fr_lock));

endmodule

bind kb_fr kb_fr_checker u_fr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fr_en(seq_fr_en),
    .fs_valid(fs_valid),
    .fs_sof(fs_sof),
    .fr_valid(fr_valid),
    .fr_sof(fr_sof),
    .fr_lock(fr_lock),
    .fr_freq(fr_freq),
    .fr_state(fr_state)
);
