module ram_map #(
    parameter int AW = 8,
    parameter int DW = 17
) (
    input wire clk,
    input wire we,
    input wire [AW-1:0] waddr,
    input wire [DW-1:0] wdata,
    input wire re,
    input wire [AW-1:0] raddr
);

  wire [DW-1:0] rdata;

  (* anyconst *) reg [AW-1:0] watch;

  kb_ram_1r1w #(
      .AW(AW),
      .DW(DW)
  ) u_ram (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .re(re),
      .raddr(raddr),
      .rdata(rdata)
  );

  kb_ram_map_chk #(
      .AW(AW),
      .DW(DW)
  ) u_chk (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .watch_all(1'b0),
      .watch(watch)
  );

endmodule
