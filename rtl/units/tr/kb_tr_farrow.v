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
  localparam integer PROD_W = SAMP_WIDTH + 16;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer ROUND_SHIFT = COEF_FRAC;
  localparam signed [ACC_W-1:0] HALF = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (ROUND_SHIFT - 1);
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
  reg  [ 4*SPC-1:0] frw_s5_sat;
  wire [WORD_W-1:0] frw_out_word;

  genvar plane;
  genvar node;
  generate
    for (plane = 0; plane < 4; plane = plane + 1) begin : g_plane
      wire [2*SPC*SAMP_WIDTH-1:0] frw_window = {
        frw_s2_cur[plane*SPC*SAMP_WIDTH+:SPC*SAMP_WIDTH],
        frw_s2_prev[plane*SPC*SAMP_WIDTH+:SPC*SAMP_WIDTH]
      };

      for (sample = 0; sample < SPC; sample = sample + 1) begin : g_sample
        reg [4*SAMP_WIDTH-1:0] frw_s3_taps;
        reg [4*PROD_W-1:0] frw_s4_prod;

        // node i sits at a delay of frw_int - 1 + i samples
        for (node = 0; node < 4; node = node + 1) begin : g_node
          localparam integer INDEX_BASE = SPC + sample + 1 - node;
          wire [31:0] frw_index = INDEX_BASE - {30'd0, frw_s2_int};
          always @(posedge clk) begin
            frw_s3_taps[node*SAMP_WIDTH+:SAMP_WIDTH] <= frw_window[frw_index*SAMP_WIDTH+:SAMP_WIDTH];
          end
        end

        wire signed [SAMP_WIDTH-1:0] frw_tap_0 = frw_s3_taps[0*SAMP_WIDTH+:SAMP_WIDTH];
        wire signed [SAMP_WIDTH-1:0] frw_tap_1 = frw_s3_taps[1*SAMP_WIDTH+:SAMP_WIDTH];
        wire signed [SAMP_WIDTH-1:0] frw_tap_2 = frw_s3_taps[2*SAMP_WIDTH+:SAMP_WIDTH];
        wire signed [SAMP_WIDTH-1:0] frw_tap_3 = frw_s3_taps[3*SAMP_WIDTH+:SAMP_WIDTH];

        always @(posedge clk) begin
          frw_s4_prod[0*PROD_W+:PROD_W] <= frw_tap_0 * frw_coef_0;
          frw_s4_prod[1*PROD_W+:PROD_W] <= frw_tap_1 * frw_coef_1;
          frw_s4_prod[2*PROD_W+:PROD_W] <= frw_tap_2 * frw_coef_2;
          frw_s4_prod[3*PROD_W+:PROD_W] <= frw_tap_3 * frw_coef_3;
        end

        wire signed [PROD_W-1:0] frw_prod_0 = frw_s4_prod[0*PROD_W+:PROD_W];
        wire signed [PROD_W-1:0] frw_prod_1 = frw_s4_prod[1*PROD_W+:PROD_W];
        wire signed [PROD_W-1:0] frw_prod_2 = frw_s4_prod[2*PROD_W+:PROD_W];
        wire signed [PROD_W-1:0] frw_prod_3 = frw_s4_prod[3*PROD_W+:PROD_W];
        // rounding half is folded into the sum to keep one carry chain in the stage
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [ACC_W-1:0] frw_sum = {{3{frw_prod_0[PROD_W-1]}}, frw_prod_0}
              + {{3{frw_prod_1[PROD_W-1]}}, frw_prod_1}
              + {{3{frw_prod_2[PROD_W-1]}}, frw_prod_2}
              + {{3{frw_prod_3[PROD_W-1]}}, frw_prod_3}
              + HALF;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [ACC_W-ROUND_SHIFT-1:0] frw_sum_top = frw_sum[ACC_W-1:ROUND_SHIFT];
        wire [SAMP_WIDTH-1:0] frw_round;
        wire frw_round_sat;

        kb_round_sat #(
            .IN_W (ACC_W - ROUND_SHIFT),
            .OUT_W(SAMP_WIDTH),
            .SHIFT(0)
        ) u_round (
            .din (frw_sum_top),
            .dout(frw_round),
            .sat (frw_round_sat)
        );

        reg [SAMP_WIDTH-1:0] frw_s5_out;
        always @(posedge clk) begin
          frw_s5_out <= frw_round;
          frw_s5_sat[plane*SPC+sample] <= frw_round_sat;
        end
        assign frw_out_word[(plane*SPC+sample)*SAMP_WIDTH+:SAMP_WIDTH] = frw_s5_out;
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
