module fr_nco #(
    parameter int S = 8,
    parameter int FREQ_BITS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire signed [31:0] freq,
    input wire word_valid
);

  wire [S*32-1:0] lane_phase;

  kb_fr_nco #(
      .SYMS_PER_CLK(S)
  ) u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .freq(freq),
      .word_valid(word_valid),
      .lane_phase(lane_phase)
  );

  kb_fr_nco_chk #(
      .S(S)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .freq(freq),
      .word_valid(word_valid),
      .lane_phase(lane_phase)
  );

  // Frequency words are limited to FREQ_BITS signed bits, because the solvers
  // do not finish the lane sums at full width. The lane phases still wrap.
  always @* assume ($signed(freq) >= -(1 <<< (FREQ_BITS - 1)) && $signed(freq) < (1 <<< (FREQ_BITS - 1)));

  // reset at time zero
  initial assume (!rst_n);

endmodule
