module kb_fr_nco_chk #(
    parameter int S = 32
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic signed [31:0] freq,
    input logic word_valid,
    input logic [S*32-1:0] lane_phase
);

  // The lane offsets follow freq by two clocks whether or not the NCO is in
  // reset, so a word is checked from the third clock after time zero on.
  reg [31:0] freq_d1 = 32'd0;
  reg [31:0] freq_d2 = 32'd0;
  reg [1:0] freq_age = 2'd0;
  reg out_valid = 1'b0;
  reg [31:0] out_freq = 32'd0;
  reg out_freq_known = 1'b0;

  always @(posedge clk) begin
    freq_d1 <= freq;
    freq_d2 <= freq_d1;
    if (freq_age != 2'd2) freq_age <= freq_age + 2'd1;
    out_valid <= word_valid && rst_n;
    out_freq <= freq_d2;
    out_freq_known <= freq_age == 2'd2;
  end

  // phase the next word must start from
  reg chain_start;
  reg chain_known;
  reg [31:0] chain_next;

  wire [31:0] lane_last = lane_phase[(S-1)*32+:32];
  wire [31:0] lane_first = lane_phase[31:0];

  reg clear_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_start <= 1'b1;
      chain_known <= 1'b0;
      chain_next <= 32'd0;
    end else if (clear_q) begin
      chain_start <= 1'b1;
      chain_known <= 1'b0;
    end else if (out_valid) begin
      chain_start <= 1'b0;
      chain_known <= out_freq_known && (chain_start || chain_known);
      chain_next <= lane_last + out_freq;
    end
  end

  // lane steps, all equal and equal to the applied frequency
  reg lanes_even;
  reg lanes_freq;
  integer i;
  always @* begin
    lanes_even = 1'b1;
    lanes_freq = 1'b1;
    for (i = 1; i < S; i = i + 1) begin
      if (lane_phase[i*32+:32] - lane_phase[(i-1)*32+:32] != lane_phase[63:32] - lane_phase[31:0])
        lanes_even = 1'b0;
      if (lane_phase[i*32+:32] - lane_phase[(i-1)*32+:32] != out_freq) lanes_freq = 1'b0;
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_lanes_even : assert (!(out_valid && out_freq_known) || lanes_even);
      a_lanes_freq : assert (!(out_valid && out_freq_known) || lanes_freq);
      a_word_start : assert (!(out_valid && out_freq_known && chain_start) || lane_first == 32'd0);
      a_word_continues : assert (!(out_valid && !chain_start && chain_known) || lane_first == chain_next);
    end
  end
`else
  a_lanes_even :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_freq_known) |-> lanes_even);

  a_lanes_freq :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_freq_known) |-> lanes_freq);

  a_word_start :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_freq_known && chain_start) |-> lane_first == 32'd0);

  a_word_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !chain_start && chain_known) |-> lane_first == chain_next);
`endif

endmodule

`ifndef FORMAL
bind kb_fr_nco kb_fr_nco_chk #(
    .S(SYMS_PER_CLK)
) u_nco_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .freq(freq),
    .word_valid(word_valid),
    .lane_phase(lane_phase)
);
`endif
