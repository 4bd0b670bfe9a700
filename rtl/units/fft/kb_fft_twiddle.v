module kb_fft_twiddle #(
    parameter integer NPTS  = 64,
    parameter integer W     = 16,
    parameter integer TW_W  = 16,
    parameter integer STAGE = 1
) (
    input  wire                clk,
    input  wire                in_sat,
    input  wire [NPTS*2*W-1:0] in_data,
    output wire                out_sat,
    output wire [NPTS*2*W-1:0] out_data
);

  // span of the radix-2^2 pair that ends at STAGE
  localparam integer SPAN = NPTS >> (STAGE - 1);
  localparam integer QUARTER = SPAN / 4;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TW_ONE = 2.0 ** (TW_W - 1);
  localparam [W-1:0] MAX_VALUE = {1'b0, {(W - 1) {1'b1}}};
  localparam [W-1:0] MIN_VALUE = {1'b1, {(W - 1) {1'b0}}};

  // twiddle of point p is W_SPAN to this exponent
  function integer exponent;
    input integer p;
    integer offset;
    integer upper;
    integer lower;
    integer index;
    begin
      offset = p % SPAN;
      upper = offset / (SPAN / 2);
      lower = (offset % (SPAN / 2)) / QUARTER;
      index = offset % QUARTER;
      exponent = index * (upper + 2 * lower);
    end
  endfunction

  // trivial twiddles: 1 is a delay, -j maps (re, im) to (im, -re)
  integer p;
  integer e;
  reg [W-1:0] minus_re;
  reg [NPTS*2*W-1:0] fft_tw_pass;
  reg [NPTS-1:0] fft_tw_negate_sat;
  reg [NPTS*2*W-1:0] fft_tw_pass_s1;
  reg [NPTS*2*W-1:0] fft_tw_pass_s2;
  reg [1:0] fft_tw_sat;

  always @* begin
    // a rolled loop keeps the simulation model small
    /*verilator unroll_disable*/
    for (p = 0; p < NPTS; p = p + 1) begin
      e = exponent(p);
      minus_re = ~in_data[2*W*p+:W] + {{(W - 1) {1'b0}}, 1'b1};
      fft_tw_negate_sat[p] = 1'b0;
      if (e == 0) begin
        fft_tw_pass[2*W*p+:2*W] = in_data[2*W*p+:2*W];
      end else if (e == QUARTER) begin
        // only the most negative value overflows when negated
        if (in_data[2*W*p+:W] == MIN_VALUE) begin
          minus_re = MAX_VALUE;
          fft_tw_negate_sat[p] = 1'b1;
        end
        fft_tw_pass[2*W*p+:2*W] = {minus_re, in_data[2*W*p+W+:W]};
      end else begin
        fft_tw_pass[2*W*p+:2*W] = {2 * W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    fft_tw_pass_s1 <= fft_tw_pass;
    fft_tw_pass_s2 <= fft_tw_pass_s1;
    fft_tw_sat <= {fft_tw_sat[0], in_sat | (|fft_tw_negate_sat)};
  end

  // general twiddles
  wire [NPTS*2*W-1:0] fft_tw_product;
  wire [NPTS-1:0] fft_tw_product_sat;

  genvar k;
  generate
    for (k = 0; k < NPTS; k = k + 1) begin : g_point
      localparam integer E = exponent(k);
      localparam integer ANGLE = E << (STAGE - 1);

      if (E == 0 || E == QUARTER) begin : g_trivial
        assign fft_tw_product[2*W*k+:2*W] = {2 * W{1'b0}};
        assign fft_tw_product_sat[k] = 1'b0;
      end else begin : g_multiply
        localparam integer TW_RE = $rtoi($floor($cos(TWO_PI * ANGLE / NPTS) * TW_ONE + 0.5));
        localparam integer TW_IM = $rtoi($floor(-$sin(TWO_PI * ANGLE / NPTS) * TW_ONE + 0.5));
        localparam [TW_W-1:0] FACTOR_RE = TW_RE[TW_W-1:0];
        localparam [TW_W-1:0] FACTOR_IM = TW_IM[TW_W-1:0];

        kb_cmul #(
            .A_W  (W),
            .B_W  (TW_W),
            .P_W  (W),
            .SHIFT(TW_W - 1)
        ) u_cmul (
            .clk (clk),
            .a_re(in_data[2*W*k+:W]),
            .a_im(in_data[2*W*k+W+:W]),
            .b_re(FACTOR_RE),
            .b_im(FACTOR_IM),
            .p_re(fft_tw_product[2*W*k+:W]),
            .p_im(fft_tw_product[2*W*k+W+:W]),
            .sat (fft_tw_product_sat[k])
        );
      end
    end
  endgenerate

  assign out_data = fft_tw_pass_s2 | fft_tw_product;
  assign out_sat  = fft_tw_sat[1] | (|fft_tw_product_sat);

endmodule
