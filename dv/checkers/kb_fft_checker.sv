module kb_fft_checker #(
    parameter int LATENCY = 10
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid,
    input logic sat
);

  // clocks since reset, saturating at LATENCY
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < LATENCY) since_reset <= since_reset + 1;
  end

  // every block comes out exactly LATENCY clocks later
  assert property (@(posedge clk) disable iff (!rst_n)
                   since_reset >= LATENCY |-> out_valid == $past(in_valid, LATENCY))
  else $error("kb_fft: out_valid does not follow in_valid by %0d clocks", LATENCY);

  // nothing from before a reset comes out after it
  assert property (@(posedge clk) disable iff (!rst_n) since_reset < LATENCY |-> !out_valid)
  else $error("kb_fft: out_valid within %0d clocks of reset", LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) sat |-> out_valid)
  else $error("kb_fft: sat without out_valid");

  always @(negedge clk) begin
    if (!rst_n) assert (!out_valid && !sat) else $error("kb_fft: output valid during reset");
  end

endmodule

bind kb_fft kb_fft_checker #(
    .LATENCY(LATENCY)
) u_kb_fft_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid),
    .sat(sat)
);
