module kb_fr_nco #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire signed [32-1:0] freq,
    input wire word_valid,
    output reg [SYMS_PER_CLK*32-1:0] lane_phase
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer k;

  // multiples of the frequency word, 0 to 7 times
  reg [8*NCO_W-1:0] nco_low_s1;
  reg [NCO_W-1:0] nco_freq_s1;
  reg [NCO_W-1:0] nco_freq_s2;
  reg [S*NCO_W-1:0] nco_offset_s2;
  reg [NCO_W-1:0] nco_acc;

  always @(posedge clk) begin
    nco_freq_s1 <= freq;
    nco_low_s1[0*NCO_W+:NCO_W] <= {NCO_W{1'b0}};
    nco_low_s1[1*NCO_W+:NCO_W] <= freq;
    nco_low_s1[2*NCO_W+:NCO_W] <= freq << 1;
    nco_low_s1[3*NCO_W+:NCO_W] <= (freq << 1) + freq;
    nco_low_s1[4*NCO_W+:NCO_W] <= freq << 2;
    nco_low_s1[5*NCO_W+:NCO_W] <= (freq << 2) + freq;
    nco_low_s1[6*NCO_W+:NCO_W] <= (freq << 2) + (freq << 1);
    nco_low_s1[7*NCO_W+:NCO_W] <= (freq << 3) - freq;
  end

  // lane offsets i * f, exact modulo 2^32, from three octal digits of i
  always @(posedge clk) begin
    nco_freq_s2 <= nco_freq_s1;
    for (k = 0; k < S; k = k + 1) begin
      nco_offset_s2[NCO_W*k+:NCO_W] <= nco_low_s1[NCO_W*(k%8)+:NCO_W]
          + (nco_low_s1[NCO_W*((k/8)%8)+:NCO_W] << 3) + (nco_low_s1[NCO_W*((k/64)%8)+:NCO_W] << 6);
    end
  end

  // accumulator advances S * f per word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nco_acc <= {NCO_W{1'b0}};
    else if (clear) nco_acc <= {NCO_W{1'b0}};
    else if (word_valid) nco_acc <= nco_acc + (nco_freq_s2 << LOG2_S);
  end

  always @(posedge clk) begin
    for (k = 0; k < S; k = k + 1) begin
      lane_phase[NCO_W*k+:NCO_W] <= nco_acc + nco_offset_s2[NCO_W*k+:NCO_W];
    end
  end

endmodule
