module kb_ram_1r1w_model #(
    parameter integer AW = 6,
    parameter integer DW = 32
) (
    input  wire          clk,
    input  wire          we,
    input  wire [AW-1:0] waddr,
    input  wire [DW-1:0] wdata,
    input  wire          re,
    input  wire [AW-1:0] raddr,
    output reg  [DW-1:0] rdata
);

  localparam integer DEPTH = 1 << AW;

  reg [DW-1:0] mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem_q[waddr] <= wdata;
    end
  end

  // a read of the address being written returns the old word
  always @(posedge clk) begin
    if (re) begin
      rdata <= mem_q[raddr];
    end
  end

endmodule
