module kb_eq_ifft (
    clk,
    rst_n,
    scale,
    in_valid,
    in_data,
    out_valid,
    out_data,
    out_sat
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer HALF_BUS_W = NHALF * 2 * FFT_W;
  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer FIRST_KEPT = S / 2;

  // bins carry SAMP_FRAC + 1 fraction bits and the default scales leave a gain of 2
  localparam integer OUT_SHIFT = 2;

  input wire clk;
  input wire rst_n;
  input wire [LOG2_NHALF-1:0] scale;
  input wire in_valid;
  input wire [HALF_BUS_W-1:0] in_data;
  output reg out_valid;
  output reg [SYM_BUS_W-1:0] out_data;
  output reg out_sat;

  wire eq_inv_valid;
  wire eq_inv_sat;
  wire [2*S-1:0] eq_out_sat;
  wire [SYM_BUS_W-1:0] eq_out_data;

  // only the middle S outputs are used and synthesis prunes the rest, saturation included
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALF_BUS_W-1:0] eq_inv_data;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_fft #(
      .NPTS(NHALF),
      .W(FFT_W),
      .INVERSE(1),
      .KEEP_FIRST(FIRST_KEPT),
      .KEEP_COUNT(S)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .scale(scale),
      .in_data(in_data),
      .out_valid(eq_inv_valid),
      .out_data(eq_inv_data),
      .sat(eq_inv_sat)
  );

  genvar c;
  generate
    for (c = 0; c < 2 * S; c = c + 1) begin : g_lane
      kb_round_sat #(
          .IN_W (FFT_W),
          .OUT_W(SYM_W),
          .SHIFT(OUT_SHIFT)
      ) u_round (
          .din (eq_inv_data[FFT_W*(c+2*FIRST_KEPT)+:FFT_W]),
          .dout(eq_out_data[SYM_W*c+:SYM_W]),
          .sat (eq_out_sat[c])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sat   <= 1'b0;
    end else begin
      out_valid <= eq_inv_valid;
      out_sat   <= eq_inv_sat | (eq_inv_valid & (|eq_out_sat));
    end
  end

  always @(posedge clk) begin
    out_data <= eq_out_data;
  end

endmodule
