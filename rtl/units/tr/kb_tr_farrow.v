module kb_tr_farrow #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer SAMP_WIDTH = 12,
    parameter integer MU_WIDTH = 16
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          in_valid,
    input  wire        [2*SAMP_WIDTH*2*SYMS_PER_CLK-1:0] in_x,
    input  wire        [2*SAMP_WIDTH*2*SYMS_PER_CLK-1:0] in_y,
    input  wire signed [                   MU_WIDTH-1:0] delay,
    output wire                                          out_valid,
    output wire        [2*SAMP_WIDTH*2*SYMS_PER_CLK-1:0] out_x,
    output wire        [2*SAMP_WIDTH*2*SYMS_PER_CLK-1:0] out_y,
    output reg                                           sat
);

  `include "kb_build.vh"

  localparam integer MU_FRAC = MU_WIDTH - 2;
  localparam integer COEF_FRAC = 14;
  localparam integer LATENCY = 5;
  localparam integer ROUND_SHIFT = COEF_FRAC;
  // x and y, re and im, of every sample
  localparam integer COMP = 4 * SPC;
  localparam integer WORD_W = COMP * SAMP_WIDTH;

  // two samples of fixed delay put the range of delay in 1 to 3 samples
  localparam [MU_WIDTH-1:0] CENTRE = {2'b10, {MU_FRAC{1'b0}}};

  wire [MU_WIDTH-1:0] frw_total = delay + CENTRE;
  wire [1:0] frw_int = frw_total[MU_WIDTH-1:MU_FRAC];
  wire [MU_FRAC-1:0] frw_mu = frw_total[MU_FRAC-1:0];

  wire signed [15:0] frw_coef_0;
  wire signed [15:0] frw_coef_1;
  wire signed [15:0] frw_coef_2;
  wire signed [15:0] frw_coef_3;

  kb_ic_lagrange #(
      .MU_W(MU_FRAC)
  ) u_lagrange (
      .clk(clk),
      .mu(frw_mu),
      .coef_0(frw_coef_0),
      .coef_1(frw_coef_1),
      .coef_2(frw_coef_2),
      .coef_3(frw_coef_3)
  );

  // valid and integer delay beside the coefficient pipeline
  reg [LATENCY-1:0] frw_valid;
  reg [1:0] frw_s1_int;
  reg [1:0] frw_s2_int;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frw_valid <= {LATENCY{1'b0}};
    end else begin
      frw_valid <= {frw_valid[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = frw_valid[LATENCY-1];

  always @(posedge clk) begin
    frw_s1_int <= frw_int;
    frw_s2_int <= frw_s1_int;
  end

  // regroup the input as one plane per component
  wire [WORD_W-1:0] frw_in_word;

  genvar sample;
  genvar part;
  generate
    for (sample = 0; sample < SPC; sample = sample + 1) begin : g_split
      for (part = 0; part < 2; part = part + 1) begin : g_part
        assign frw_in_word[((0*2+part)*SPC+sample)*SAMP_WIDTH+:SAMP_WIDTH] = in_x[(2*sample+part)*SAMP_WIDTH+:SAMP_WIDTH];
        assign frw_in_word[((1*2+part)*SPC+sample)*SAMP_WIDTH+:SAMP_WIDTH] = in_y[(2*sample+part)*SAMP_WIDTH+:SAMP_WIDTH];
      end
    end
  endgenerate

  // current word and the valid word before it
  reg [WORD_W-1:0] frw_s1_cur;
  reg [WORD_W-1:0] frw_s1_prev;
  reg [WORD_W-1:0] frw_s2_cur;
  reg [WORD_W-1:0] frw_s2_prev;

  always @(posedge clk) begin
    if (in_valid) begin
      frw_s1_cur  <= frw_in_word;
      frw_s1_prev <= frw_s1_cur;
    end
    frw_s2_cur  <= frw_s1_cur;
    frw_s2_prev <= frw_s1_prev;
  end

  // taps, products and sums per component
  wire [ 4*SPC-1:0] frw_s5_sat;
  wire [WORD_W-1:0] frw_out_word;

  localparam integer GROUP = (SPC >= 16) ? SPC / 16 : 1;
  genvar plane;
  genvar node;
  genvar group;
  generate
    for (plane = 0; plane < 4; plane = plane + 1) begin : g_plane
      wire [2*SPC*SAMP_WIDTH-1:0] frw_window = {
        frw_s2_cur[plane*SPC*SAMP_WIDTH+:SPC*SAMP_WIDTH],
        frw_s2_prev[plane*SPC*SAMP_WIDTH+:SPC*SAMP_WIDTH]
      };

      reg [4*SAMP_WIDTH*SPC-1:0] frw_s3_taps;

      for (sample = 0; sample < SPC; sample = sample + 1) begin : g_sample
        // node i sits at a delay of frw_int - 1 + i samples
        for (node = 0; node < 4; node = node + 1) begin : g_node
          localparam integer INDEX_BASE = SPC + sample + 1 - node;
          wire [31:0] frw_index = INDEX_BASE - {30'd0, frw_s2_int};
          always @(posedge clk) begin
            frw_s3_taps[(4*sample+node)*SAMP_WIDTH+:SAMP_WIDTH] <= frw_window[frw_index*SAMP_WIDTH+:SAMP_WIDTH];
          end
        end
      end

      // products, sums and rounding, in 16 groups of samples
      for (group = 0; group < SPC / GROUP; group = group + 1) begin : g_group
        kb_ic_fir4 #(
            .COUNT(GROUP),
            .TAP_W(SAMP_WIDTH),
            .OUT_W(SAMP_WIDTH),
            .ROUND_SHIFT(ROUND_SHIFT)
        ) u_fir (
            .clk(clk),
            .taps(frw_s3_taps[group*GROUP*4*SAMP_WIDTH+:GROUP*4*SAMP_WIDTH]),
            .coef_0(frw_coef_0),
            .coef_1(frw_coef_1),
            .coef_2(frw_coef_2),
            .coef_3(frw_coef_3),
            .out_data(frw_out_word[(plane*SPC+group*GROUP)*SAMP_WIDTH+:GROUP*SAMP_WIDTH]),
            .sat(frw_s5_sat[plane*SPC+group*GROUP+:GROUP])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else begin
      sat <= out_valid & (|frw_s5_sat);
    end
  end

  // back to complex samples
  generate
    for (sample = 0; sample < SPC; sample = sample + 1) begin : g_join
      for (part = 0; part < 2; part = part + 1) begin : g_part
        assign out_x[(2*sample+part)*SAMP_WIDTH+:SAMP_WIDTH] = frw_out_word[((0*2+part)*SPC+sample)*SAMP_WIDTH+:SAMP_WIDTH];
        assign out_y[(2*sample+part)*SAMP_WIDTH+:SAMP_WIDTH] = frw_out_word[((1*2+part)*SPC+sample)*SAMP_WIDTH+:SAMP_WIDTH];
      end
    end
  endgenerate

endmodule
