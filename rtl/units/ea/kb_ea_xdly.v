module kb_ea_xdly (
    clk,
    rst_n,
    in_valid,
    in_x,
    in_y,
    raddr,
    out_x,
    out_y,
    sat
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer XD_W = 8;
  parameter integer XD_SHIFT = 6;
  parameter integer AW = 6;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam integer XD_BUS_W = NFFT * 2 * XD_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [SPEC_BUS_W-1:0] in_x;
  input wire [SPEC_BUS_W-1:0] in_y;
  input wire [AW-1:0] raddr;
  output wire [XD_BUS_W-1:0] out_x;
  output wire [XD_BUS_W-1:0] out_y;
  output reg sat;

  wire [XD_BUS_W-1:0] ea_xd_x;
  wire [XD_BUS_W-1:0] ea_xd_y;
  wire [4*NFFT-1:0] ea_xd_sat;
  reg [AW-1:0] ea_xd_waddr;

  // narrow to the delay width
  genvar c;
  generate
    for (c = 0; c < 2 * NFFT; c = c + 1) begin : g_word
      kb_round_sat #(
          .IN_W (FFT_W),
          .OUT_W(XD_W),
          .SHIFT(XD_SHIFT)
      ) u_round_x (
          .din (in_x[FFT_W*c+:FFT_W]),
          .dout(ea_xd_x[XD_W*c+:XD_W]),
          .sat (ea_xd_sat[2*c])
      );

      kb_round_sat #(
          .IN_W (FFT_W),
          .OUT_W(XD_W),
          .SHIFT(XD_SHIFT)
      ) u_round_y (
          .din (in_y[FFT_W*c+:FFT_W]),
          .dout(ea_xd_y[XD_W*c+:XD_W]),
          .sat (ea_xd_sat[2*c+1])
      );
    end
  endgenerate

  // block number of the spectrum being written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_xd_waddr <= {AW{1'b0}};
      sat <= 1'b0;
    end else begin
      if (in_valid) begin
        ea_xd_waddr <= ea_xd_waddr + 1'b1;
      end
      sat <= in_valid & (|ea_xd_sat);
    end
  end

  kb_ram_1r1w #(
      .AW(AW),
      .DW(2 * XD_BUS_W)
  ) u_ram (
      .clk(clk),
      .we(in_valid),
      .waddr(ea_xd_waddr),
      .wdata({ea_xd_y, ea_xd_x}),
      .re(1'b1),
      .raddr(raddr),
      .rdata({out_y, out_x})
  );

endmodule
