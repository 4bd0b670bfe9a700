module kb_tr_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_tr_en,
    input logic ic_valid,
    input logic tr_valid,
    input logic tr_lock,
    input logic signed [15:0] tr_farrow_mu,
    input logic signed [23:0] synth_word,
    input logic synth_valid
);

  localparam int FARROW_LATENCY = 5;

  // $past looks back before the reset until the pipeline has refilled
  int unsigned since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset <= FARROW_LATENCY) since_reset <= since_reset + 1;
  end
  wire settled = since_reset > FARROW_LATENCY;

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) tr_valid == $past(
      ic_valid, FARROW_LATENCY
  ));

  // delay held within one sample either way
  a_mu_range :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) tr_farrow_mu >= -16'sd16384 && tr_farrow_mu <= 16'sd16384);

  // loop off means centre delay, zero word and no lock
  a_off_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) !seq_tr_en |=> synth_word == 0 && tr_farrow_mu == 0 && !tr_lock);

  // the word changes only with its strobe
  a_word_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) synth_word != $past(
      synth_word
  ) |-> synth_valid);

endmodule

bind kb_tr kb_tr_chk u_tr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_tr_en(seq_tr_en),
    .ic_valid(ic_valid),
    .tr_valid(tr_valid),
    .tr_lock(tr_lock),
    .tr_farrow_mu(tr_farrow_mu),
    .synth_word(synth_word),
    .synth_valid(synth_valid)
);
