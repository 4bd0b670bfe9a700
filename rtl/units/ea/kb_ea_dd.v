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
  parameter integer RETURN = 39;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer SYM_BUS_W = S * 2 * SYM_W;
  localparam integer LANE_BUS_W = S * 2 * ERR_W;
  localparam integer DIFF_W = SYM_W + 1;
  localparam integer LEFT = ERR_FRAC - SYM_FRAC;
  localparam integer READ_AHEAD_I = RETURN - 1;
  localparam integer READ_START_I = (1 << AW) - READ_AHEAD_I;
  localparam [AW-1:0] READ_START = READ_START_I[AW-1:0];
  localparam integer WORD_W = AW + 2 * SYM_BUS_W;
  localparam integer GROUP_W = 512;
  localparam integer GROUPS = (WORD_W / GROUP_W > 0) ? WORD_W / GROUP_W : 1;
  localparam integer LAST_W = WORD_W - (GROUPS - 1) * GROUP_W;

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

  // block number of each stored word, for the tag
  reg [AW-1:0] ea_dd_eq_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_dd_eq_count <= {AW{1'b0}};
    end else if (eq_valid) begin
      ea_dd_eq_count <= ea_dd_eq_count + 1'b1;
    end
  end

  wire [WORD_W-1:0] ea_dd_word = {ea_dd_eq_count, eq_y, eq_x};
  wire [WORD_W-1:0] ea_dd_read;
  wire [2*SYM_BUS_W-1:0] ea_dd_sym = ea_dd_read[2*SYM_BUS_W-1:0];

  assign out_tag = ea_dd_read[WORD_W-1-:AW];

  // The store advances every clock, because the return is constant in clocks. It is read one
  // clock ahead of the return, so the equalizer word waits at the read port when its decision
  // arrives and the error enters the transform on that same clock.

  // Every group of eight macro columns gets its own address counters, because one counter
  // cannot drive the address pins of all 97 macros of the large build within a clock.
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam integer WIDTH = (g == GROUPS - 1) ? LAST_W : GROUP_W;
      reg [AW-1:0] ea_dd_waddr;
      reg [AW-1:0] ea_dd_raddr;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ea_dd_waddr <= {AW{1'b0}};
          ea_dd_raddr <= READ_START;
        end else begin
          ea_dd_waddr <= ea_dd_waddr + 1'b1;
          ea_dd_raddr <= ea_dd_raddr + 1'b1;
        end
      end

      kb_ram_1r1w #(
          .AW(AW),
          .DW(WIDTH)
      ) u_ram (
          .clk(clk),
          .we(1'b1),
          .waddr(ea_dd_waddr),
          .wdata(ea_dd_word[g*GROUP_W+:WIDTH]),
          .re(1'b1),
          .raddr(ea_dd_raddr),
          .rdata(ea_dd_read[g*GROUP_W+:WIDTH])
      );
    end
  endgenerate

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
