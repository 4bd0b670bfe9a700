module kb_ram_map_chk #(
    parameter int AW = 6,
    parameter int DW = 32
) (
    input logic clk,
    input logic we,
    input logic [AW-1:0] waddr,
    input logic [DW-1:0] wdata,
    input logic re,
    input logic [AW-1:0] raddr,
    input logic [DW-1:0] rdata,
    input logic watch_all,
    input logic [AW-1:0] watch
);

  localparam int DEPTH = 1 << AW;

  wire [DW-1:0] model_rdata;

  kb_ram_1r1w_model #(
      .AW(AW),
      .DW(DW)
  ) u_model (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .re(re),
      .raddr(raddr),
      .rdata(model_rdata)
  );

  // words written since time zero, every one in simulation and one chosen
  // address in the proof, where a full map of flags would swamp the solver
  reg [DEPTH-1:0] written = '0;
  reg watch_written = 1'b0;
  reg read_known = 1'b0;

  always @(posedge clk) begin
    if (we && watch_all) written[waddr] <= 1'b1;
    if (we && waddr == watch) watch_written <= 1'b1;
    if (re) read_known <= watch_all ? written[raddr] : (raddr == watch && watch_written);
  end

`ifdef FORMAL
  always @(posedge clk) a_read_matches_model : assert (!read_known || rdata == model_rdata);
`else
  a_read_matches_model :
  assert property (@(posedge clk) read_known |-> rdata == model_rdata);
`endif

endmodule

`ifndef FORMAL
bind kb_ram_1r1w kb_ram_map_chk #(
    .AW(AW),
    .DW(DW)
) u_ram_map_chk (
    .clk(clk),
    .we(we),
    .waddr(waddr),
    .wdata(wdata),
    .re(re),
    .raddr(raddr),
    .rdata(rdata),
    .watch_all(1'b1),
    .watch('0)
);
`endif
