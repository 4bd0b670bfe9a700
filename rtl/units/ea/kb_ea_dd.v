module kb_ea_dd (
    clk,
    rst_n,
    eq_valid,
    eq_x,
    eq_y,
    dd_valid,
    dd_x,
    dd_y,
    out_valid,
    out_tag,
    out_x,
    out_y
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer ERR_W = 16;
  parameter integer ERR_FRAC = 11;
  parameter integer AW = 7;
  parameter integer RETURN = 49;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer LANE_BUS_W = S * 2 * ERR_W;
  localparam integer DIFF_W = SYM_W + 1;
  localparam integer LEFT = ERR_FRAC - SYM_FRAC;
  localparam integer READ_AHEAD_I = RETURN - 1;
  localparam [AW-1:0] READ_AHEAD = READ_AHEAD_I[AW-1:0];

  input wire clk;
  input wire rst_n;
  input wire eq_valid;
  input wire [SYM_BUS_W-1:0] eq_x;
  input wire [SYM_BUS_W-1:0] eq_y;
  input wire dd_valid;
  input wire [SYM_BUS_W-1:0] dd_x;
  input wire [SYM_BUS_W-1:0] dd_y;
  output wire out_valid;
  output wire [AW-1:0] out_tag;
  output wire [LANE_BUS_W-1:0] out_x;
  output wire [LANE_BUS_W-1:0] out_y;

  // the return is constant in clocks, so the store advances every clock and
  // keeps the block number of each word for the tag
  reg [AW-1:0] ea_dd_eq_count;
  reg [AW-1:0] ea_dd_clock;
  wire [AW-1:0] ea_dd_addr = ea_dd_clock - READ_AHEAD;
  wire [2*SYM_BUS_W-1:0] ea_dd_sym;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_dd_eq_count <= {AW{1'b0}};
      ea_dd_clock <= {AW{1'b0}};
    end else begin
      if (eq_valid) begin
        ea_dd_eq_count <= ea_dd_eq_count + 1'b1;
      end
      ea_dd_clock <= ea_dd_clock + 1'b1;
    end
  end

  // The store is read one clock ahead of the return, so the equalizer word waits at the read
  // port when its decision arrives and the error enters the transform on that same clock.
  kb_ram_1r1w #(
      .AW(AW),
      .DW(AW + 2 * SYM_BUS_W)
  ) u_ram (
      .clk(clk),
      .we(1'b1),
      .waddr(ea_dd_clock),
      .wdata({ea_dd_eq_count, eq_y, eq_x}),
      .re(1'b1),
      .raddr(ea_dd_addr),
      .rdata({out_tag, ea_dd_sym})
  );

  assign out_valid = dd_valid;

  // e = d - y
  wire [2*SYM_BUS_W-1:0] ea_dd_dec = {dd_y, dd_x};

  genvar j;
  generate
    for (j = 0; j < 4 * S; j = j + 1) begin : g_word
      wire signed [ SYM_W-1:0] d = ea_dd_dec[SYM_W*j+:SYM_W];
      wire signed [ SYM_W-1:0] y = ea_dd_sym[SYM_W*j+:SYM_W];
      wire signed [DIFF_W-1:0] diff = {d[SYM_W-1], d} - {y[SYM_W-1], y};
      wire signed [ ERR_W-1:0] e = {{(ERR_W - DIFF_W - LEFT) {diff[DIFF_W-1]}}, diff, {LEFT{1'b0}}};

      if (j < 2 * S) begin : g_x
        assign out_x[ERR_W*j+:ERR_W] = e;
      end else begin : g_y
        assign out_y[ERR_W*(j-2*S)+:ERR_W] = e;
      end
    end
  endgenerate

endmodule
