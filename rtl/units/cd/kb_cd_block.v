module kb_cd_block (
    clk,
    rst_n,
    tr_valid,
    tr_x,
    tr_y,
    blk_valid,
    blk_x,
    blk_y
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer SAMP_BUS_W = SPC * 2 * SAMP_W;
  localparam integer BLK_BUS_W = NFFT * 2 * FFT_W;

  // one spare bit under each sample for transform precision, bins carry SAMP_FRAC + 1 fraction bits
  localparam integer ALIGN_SHIFT = 1;
  localparam integer EXT_W = FFT_W - SAMP_W - ALIGN_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire tr_valid;
  input wire [SAMP_BUS_W-1:0] tr_x;
  input wire [SAMP_BUS_W-1:0] tr_y;
  output wire blk_valid;
  output wire [BLK_BUS_W-1:0] blk_x;
  output wire [BLK_BUS_W-1:0] blk_y;

  reg cd_blk_primed;
  reg [SAMP_BUS_W-1:0] cd_blk_prev_x;
  reg [SAMP_BUS_W-1:0] cd_blk_prev_y;

  // previous half block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_blk_primed <= 1'b0;
    end else if (tr_valid) begin
      cd_blk_primed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tr_valid) begin
      cd_blk_prev_x <= tr_x;
      cd_blk_prev_y <= tr_y;
    end
  end

  assign blk_valid = tr_valid & cd_blk_primed;

  // oldest half first, sign extended into the transform word
  genvar i;
  generate
    for (i = 0; i < 2 * SPC; i = i + 1) begin : g_samp
      wire [2*SAMP_W-1:0] samp_x;
      wire [2*SAMP_W-1:0] samp_y;
      if (i < SPC) begin : g_prev
        assign samp_x = cd_blk_prev_x[2*SAMP_W*i+:2*SAMP_W];
        assign samp_y = cd_blk_prev_y[2*SAMP_W*i+:2*SAMP_W];
      end else begin : g_cur
        assign samp_x = tr_x[2*SAMP_W*(i-SPC)+:2*SAMP_W];
        assign samp_y = tr_y[2*SAMP_W*(i-SPC)+:2*SAMP_W];
      end
      assign blk_x[2*FFT_W*i+:FFT_W] = {
        {EXT_W{samp_x[SAMP_W-1]}}, samp_x[SAMP_W-1:0], {ALIGN_SHIFT{1'b0}}
      };
      assign blk_x[2*FFT_W*i+FFT_W+:FFT_W] = {
        {EXT_W{samp_x[2*SAMP_W-1]}}, samp_x[2*SAMP_W-1:SAMP_W], {ALIGN_SHIFT{1'b0}}
      };
      assign blk_y[2*FFT_W*i+:FFT_W] = {
        {EXT_W{samp_y[SAMP_W-1]}}, samp_y[SAMP_W-1:0], {ALIGN_SHIFT{1'b0}}
      };
      assign blk_y[2*FFT_W*i+FFT_W+:FFT_W] = {
        {EXT_W{samp_y[2*SAMP_W-1]}}, samp_y[2*SAMP_W-1:SAMP_W], {ALIGN_SHIFT{1'b0}}
      };
    end
  endgenerate

endmodule
