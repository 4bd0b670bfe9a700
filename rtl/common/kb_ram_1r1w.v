module kb_ram_1r1w #(
    parameter integer AW = 6,
    parameter integer DW = 32
) (
    input  wire          clk,
    input  wire          we,
    input  wire [AW-1:0] waddr,
    input  wire [DW-1:0] wdata,
    input  wire          re,
    input  wire [AW-1:0] raddr,
    output wire [DW-1:0] rdata
);

  // the layout flow replaces the model by the platform macro behind these ports
  kb_ram_1r1w_model #(
      .AW(AW),
      .DW(DW)
  ) u_mem (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .re(re),
      .raddr(raddr),
      .rdata(rdata)
  );

endmodule
