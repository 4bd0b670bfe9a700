module kb_fft_butterfly #(
    parameter integer NPTS       = 64,
    parameter integer W          = 16,
    parameter integer STAGE      = 0,
    parameter integer KEEP_FIRST = 0,
    parameter integer KEEP_COUNT = NPTS
) (
    input  wire                clk,
    input  wire                scale,
    input  wire                in_sat,
    input  wire [NPTS*2*W-1:0] in_data,
    output reg                 out_sat,
    output reg  [NPTS*2*W-1:0] out_data
);

  localparam integer SPAN = NPTS >> STAGE;
  localparam integer HALF = SPAN / 2;
  localparam integer PAIRS = NPTS / 2;
  localparam [W-1:0] MAX_VALUE = {1'b0, {(W - 1) {1'b1}}};
  localparam [W-1:0] MIN_VALUE = {1'b1, {(W - 1) {1'b0}}};
  localparam integer LOG2_NPTS = $clog2(NPTS);

  function integer bit_reverse;
    input integer value;
    integer k;
    begin
      bit_reverse = 0;
      for (k = 0; k < LOG2_NPTS; k = k + 1) begin
        bit_reverse = bit_reverse | (((value >> k) & 1) << (LOG2_NPTS - 1 - k));
      end
    end
  endfunction

  // Saturation of the last stage is reported for the kept outputs only, point k holding bin
  // bit_reverse(k). The adders of the other outputs then drive nothing and synthesis removes them.
  function [NPTS-1:0] keep_mask;
    input integer first;
    input integer count;
    integer k;
    begin
      keep_mask = {NPTS{1'b0}};
      for (k = 0; k < NPTS; k = k + 1) begin
        if (bit_reverse(k) >= first && bit_reverse(k) < first + count) keep_mask[k] = 1'b1;
      end
    end
  endfunction

  localparam [NPTS-1:0] SAT_MASK = keep_mask(KEEP_FIRST, KEEP_COUNT);

  // halve with round half to even, or saturate, and flag the saturation in the top bit
  // A halved 65535 rounds up to 32768, the one halved value that does not fit, so it saturates.
  function automatic [W:0] reduce;
    input [W:0] value;
    input halve;
    begin
      if (halve && value == {1'b0, {W{1'b1}}}) reduce = {1'b1, MAX_VALUE};
      else if (halve) reduce = {1'b0, value[W:1] + {{(W - 1) {1'b0}}, value[0] & value[1]}};
      else if (value[W] != value[W-1]) reduce = {1'b1, value[W] ? MIN_VALUE : MAX_VALUE};
      else reduce = {1'b0, value[W-1:0]};
    end
  endfunction

  // returns the four saturation flags, then the lower and the upper output
  function automatic [4*W+3:0] butterfly;
    input [2*W-1:0] upper;
    input [2*W-1:0] lower;
    input halve;
    input rotate;
    reg [W:0] a_re;
    reg [W:0] a_im;
    reg [W:0] b_re;
    reg [W:0] b_im;
    reg [W:0] top_re;
    reg [W:0] top_im;
    reg [W:0] bottom_re;
    reg [W:0] bottom_im;
    begin
      a_re = {upper[W-1], upper[W-1:0]};
      a_im = {upper[2*W-1], upper[2*W-1:W]};
      b_re = {lower[W-1], lower[W-1:0]};
      b_im = {lower[2*W-1], lower[2*W-1:W]};
      // a rotated lower input is (b_im, -b_re)
      if (rotate) begin
        top_re = reduce(a_re + b_im, halve);
        top_im = reduce(a_im - b_re, halve);
        bottom_re = reduce(a_re - b_im, halve);
        bottom_im = reduce(a_im + b_re, halve);
      end else begin
        top_re = reduce(a_re + b_re, halve);
        top_im = reduce(a_im + b_im, halve);
        bottom_re = reduce(a_re - b_re, halve);
        bottom_im = reduce(a_im - b_im, halve);
      end
      butterfly = {
        top_re[W],
        top_im[W],
        bottom_re[W],
        bottom_im[W],
        bottom_im[W-1:0],
        bottom_re[W-1:0],
        top_im[W-1:0],
        top_re[W-1:0]
      };
    end
  endfunction

  wire [NPTS*2*W-1:0] fft_bf_data;
  wire [ 4*PAIRS-1:0] fft_bf_sat;

  // Pairs are taken in groups of GROUP, each group a rolled loop over its own short vector. This
  // keeps both the simulation model and the synthesis elaboration linear in NPTS.
  localparam integer GROUP = (PAIRS < 64) ? PAIRS : 64;
  localparam integer GROUP_W = 2 * GROUP * 2 * W;
  localparam SPLIT = (HALF >= GROUP);

  genvar g;
  generate
    for (g = 0; g < PAIRS / GROUP; g = g + 1) begin : g_group
      wire [GROUP_W-1:0] group_in;
      reg [GROUP_W-1:0] group_out;
      reg [4*GROUP-1:0] group_sat;
      integer pair;
      integer top;
      integer bottom;
      integer top_point;
      // only the bits that index a point are used
      /* verilator lint_off UNUSEDSIGNAL */
      integer bottom_point;
      /* verilator lint_on UNUSEDSIGNAL */

      if (SPLIT) begin : g_split
        // upper points in the low half of the group vector, their partners above them
        localparam integer FIRST = ((g * GROUP) / HALF) * SPAN + (g * GROUP) % HALF;
        assign group_in = {in_data[2*W*(FIRST+HALF)+:GROUP_W/2], in_data[2*W*FIRST+:GROUP_W/2]};
        assign fft_bf_data[2*W*FIRST+:GROUP_W/2] = group_out[0+:GROUP_W/2];
        assign fft_bf_data[2*W*(FIRST+HALF)+:GROUP_W/2] = group_out[GROUP_W/2+:GROUP_W/2];
      end else begin : g_whole
        // the group covers whole spans
        assign group_in = in_data[GROUP_W*g+:GROUP_W];
        assign fft_bf_data[GROUP_W*g+:GROUP_W] = group_out;
      end

      // the -j of the first stage of each radix-2^2 pair is folded in at odd stages
      always @* begin
        /*verilator unroll_disable*/
        for (pair = 0; pair < GROUP; pair = pair + 1) begin
          top = SPLIT ? pair : (pair / HALF) * SPAN + pair % HALF;
          bottom = SPLIT ? GROUP + pair : top + HALF;
          {group_sat[4*pair+:4], group_out[2*W*bottom+:2*W], group_out[2*W*top+:2*W]} = butterfly(
            group_in[2*W*top+:2*W],
            group_in[2*W*bottom+:2*W],
            scale,
            (STAGE % 2 == 1) && (((g * GROUP + pair) / HALF) % 2 == 1)
          );

          // flags of points outside the mask are dropped
          top_point = SPLIT ? ((g * GROUP) / HALF) * SPAN + (g * GROUP) % HALF + pair : 2 * GROUP * g + top;
          bottom_point = SPLIT ? top_point + HALF : 2 * GROUP * g + bottom;
          group_sat[4*pair+:4] = group_sat[4*pair+:4] & {
            {2{SAT_MASK[top_point]}}, {2{SAT_MASK[bottom_point]}}
          };
        end
      end

      assign fft_bf_sat[4*GROUP*g+:4*GROUP] = group_sat;
    end
  endgenerate

  always @(posedge clk) begin
    out_sat  <= in_sat | (|fft_bf_sat);
    out_data <= fft_bf_data;
  end

endmodule
