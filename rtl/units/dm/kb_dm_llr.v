module kb_dm_llr #(
    parameter integer LANES  = 32,
    parameter integer SYM_W  = 12,
    parameter integer LLR_W  = 8,
    parameter integer GAIN_W = 16,
    parameter integer KINV_W = 14
) (
    input wire clk,
    input wire [LANES*2*SYM_W-1:0] in_x,
    input wire [LANES*2*SYM_W-1:0] in_y,
    input wire [1:0] in_format,
    input wire [3*GAIN_W-1:0] gain,
    input wire [3*KINV_W-1:0] level_scale,
    output wire [LANES*12*LLR_W-1:0] llr
);

  // Every lane has its own copy of the format and gain registers, so that a
  // lane can be synthesized and laid out as a block of its own.
  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      kb_dm_llr_lane #(
          .SYM_W (SYM_W),
          .LLR_W (LLR_W),
          .GAIN_W(GAIN_W),
          .KINV_W(KINV_W)
      ) u_lane (
          .clk(clk),
          .in_x(in_x[i*2*SYM_W+:2*SYM_W]),
          .in_y(in_y[i*2*SYM_W+:2*SYM_W]),
          .in_format(in_format),
          .gain(gain),
          .level_scale(level_scale),
          .llr(llr[i*12*LLR_W+:12*LLR_W])
      );
    end
  endgenerate

endmodule
