module kb_ea_center_tap (
    clk,
    tap,
    in_span,
    energy
);

  `include "kb_widths.vh"

  localparam integer CW = FFT_W;
  localparam integer EN_W = 24;
  localparam integer EN_DROP = 2 * CW + 1 - EN_W;

  input wire clk;
  input wire [2*CW-1:0] tap;
  input wire in_span;
  output reg [EN_W-1:0] energy;

  wire signed [CW-1:0] ea_center_tap_re = tap[CW-1:0];
  wire signed [CW-1:0] ea_center_tap_im = tap[2*CW-1:CW];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*CW:0] ea_center_tap_power = ea_center_tap_re * ea_center_tap_re +
      ea_center_tap_im * ea_center_tap_im;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    energy <= in_span ? ea_center_tap_power[2*CW:EN_DROP] : {EN_W{1'b0}};
  end

endmodule
