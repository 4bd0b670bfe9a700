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

  input wire clk;
  input wire rst_n;
  input wire eq_valid;
  input wire [SYM_BUS_W-1:0] eq_x;
  input wire [SYM_BUS_W-1:0] eq_y;
  input wire dd_valid;
  input wire [SYM_BUS_W-1:0] dd_x;
  input wire [SYM_BUS_W-1:0] dd_y;
  output reg out_valid;
  output reg [AW-1:0] out_tag;
  output reg [LANE_BUS_W-1:0] out_x;
  output reg [LANE_BUS_W-1:0] out_y;

  // the return is constant in clocks, so the store advances every clock and
  // keeps the block number of each word for the tag
  reg [AW-1:0] ea_dd_eq_count;
  reg [AW-1:0] ea_dd_clock;
  wire [AW-1:0] ea_dd_addr = ea_dd_clock - RETURN[AW-1:0];
  reg ea_dd_valid_s1;
  reg [2*SYM_BUS_W-1:0] ea_dd_dec_s1;
  wire [2*SYM_BUS_W-1:0] ea_dd_sym_s1;
  wire [AW-1:0] ea_dd_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_dd_eq_count <= {AW{1'b0}};
      ea_dd_clock <= {AW{1'b0}};
      ea_dd_valid_s1 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (eq_valid) begin
        ea_dd_eq_count <= ea_dd_eq_count + 1'b1;
      end
      ea_dd_clock <= ea_dd_clock + 1'b1;
      ea_dd_valid_s1 <= dd_valid;
      out_valid <= ea_dd_valid_s1;
    end
  end

  // equalizer outputs waiting for their decisions
  kb_ram_1r1w #(
      .AW(AW),
      .DW(AW + 2 * SYM_BUS_W)
  ) u_ram (
      .clk(clk),
      .we(1'b1),
      .waddr(ea_dd_clock),
      .wdata({ea_dd_eq_count, eq_y, eq_x}),
      .re(dd_valid),
      .raddr(ea_dd_addr),
      .rdata({ea_dd_tag_s1, ea_dd_sym_s1})
  );

  always @(posedge clk) begin
    ea_dd_dec_s1 <= {dd_y, dd_x};
    out_tag <= ea_dd_tag_s1;
  end

  // e = d - y
  genvar j;
  generate
    for (j = 0; j < 4 * S; j = j + 1) begin : g_word
      wire signed [ SYM_W-1:0] d = ea_dd_dec_s1[SYM_W*j+:SYM_W];
      wire signed [ SYM_W-1:0] y = ea_dd_sym_s1[SYM_W*j+:SYM_W];
      wire signed [DIFF_W-1:0] diff = {d[SYM_W-1], d} - {y[SYM_W-1], y};
      wire signed [ ERR_W-1:0] e = {{(ERR_W - DIFF_W - LEFT) {diff[DIFF_W-1]}}, diff, {LEFT{1'b0}}};

      if (j < 2 * S) begin : g_x
        always @(posedge clk) begin
          out_x[ERR_W*j+:ERR_W] <= e;
        end
      end else begin : g_y
        always @(posedge clk) begin
          out_y[ERR_W*(j-2*S)+:ERR_W] <= e;
        end
      end
    end
  endgenerate

endmodule
