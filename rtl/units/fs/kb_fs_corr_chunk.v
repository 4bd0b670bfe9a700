module kb_fs_corr_chunk #(
    parameter integer POSITIONS = 8,
    parameter integer CORR_LEN = 32,
    parameter integer D_W = 10,
    parameter integer METRIC_W = 27
) (
    input wire clk,
    input wire [(POSITIONS/2+CORR_LEN-1)*2*D_W-1:0] in_window,
    output reg [2*POSITIONS*METRIC_W-1:0] out_metric
);

  localparam integer GROUP = 8;
  localparam integer NGROUP = CORR_LEN / GROUP;
  localparam integer GSUM_W = D_W + 3;
  localparam integer SUM_W = GSUM_W + 2;
  localparam integer CM_W = SUM_W - 2;
  localparam integer GROUP_ROW_W = NGROUP * 4 * GSUM_W;

  // training symbol quadrant, 0 to 3 counter-clockwise from 45 degrees
  function [1:0] train_quadrant;
    input [3:0] tap;
    input integer n;
    reg [14:0] lfsr;
    reg bit_i;
    reg bit_q;
    integer k;
    begin
      lfsr  = 15'h7fff;
      bit_i = 1'b0;
      bit_q = 1'b0;
      for (k = 0; k <= 2 * n + 1; k = k + 1) begin
        if (k == 2 * n) bit_i = lfsr[14];
        if (k == 2 * n + 1) bit_q = lfsr[14];
        lfsr = {lfsr[13:0], lfsr[14] ^ lfsr[tap]};
      end
      train_quadrant = bit_q ? (bit_i ? 2'd2 : 2'd3) : (bit_i ? 2'd1 : 2'd0);
    end
  endfunction

  // differential training t(m) t*(m-1) as a power of j
  function [1:0] diff_code;
    input [3:0] tap;
    input integer m;
    begin
      diff_code = train_quadrant(tap, m) - train_quadrant(tap, m - 1);
    end
  endfunction

  // differential training codes, two bits per product
  function [2*CORR_LEN-1:0] diff_codes;
    input [3:0] tap;
    integer m;
    begin
      diff_codes = {2 * CORR_LEN{1'b0}};
      for (m = 1; m <= CORR_LEN; m = m + 1) diff_codes[2*(m-1)+:2] = diff_code(tap, m);
    end
  endfunction

  localparam [2*CORR_LEN-1:0] CODES_X = diff_codes(13);
  localparam [2*CORR_LEN-1:0] CODES_Y = diff_codes(3);

  integer n;
  integer t;
  integer m;
  integer half;

  // group sums per position and training, real and imaginary groups apart
  reg [POSITIONS*GROUP_ROW_W-1:0] corr_group;
  reg [POSITIONS*GROUP_ROW_W-1:0] corr_group_s3;
  reg signed [GSUM_W-1:0] tree_a_re[0:GROUP-1];
  reg signed [GSUM_W-1:0] tree_a_im[0:GROUP-1];
  reg signed [GSUM_W-1:0] tree_b_re[0:GROUP-1];
  reg signed [GSUM_W-1:0] tree_b_im[0:GROUP-1];
  reg signed [GSUM_W-1:0] ext_re;
  reg signed [GSUM_W-1:0] ext_im;
  reg [1:0] code;
  integer elem;

  // even positions take the X training and odd ones the Y training
  always @* begin
    for (n = 0; n < POSITIONS; n = n + 1) begin
      for (t = 0; t < NGROUP; t = t + 1) begin
        for (m = 0; m < GROUP; m = m + 1) begin
          code = (n % 2 == 0) ? CODES_X[2*(t*GROUP+m)+:2] : CODES_Y[2*(t*GROUP+m)+:2];
          elem = n / 2 + t * GROUP + m;
          ext_re = {{(GSUM_W - D_W) {in_window[2*D_W*elem+D_W-1]}}, in_window[2*D_W*elem+:D_W]};
          ext_im = {{(GSUM_W - D_W) {in_window[2*D_W*elem+2*D_W-1]}}, in_window[2*D_W*elem+D_W+:D_W]};
          tree_a_re[m] = (code == 2'd0) ? ext_re : (code == 2'd2) ? -ext_re : {GSUM_W{1'b0}};
          tree_a_im[m] = (code == 2'd0) ? ext_im : (code == 2'd2) ? -ext_im : {GSUM_W{1'b0}};
          tree_b_re[m] = (code == 2'd1) ? ext_re : (code == 2'd3) ? -ext_re : {GSUM_W{1'b0}};
          tree_b_im[m] = (code == 2'd1) ? ext_im : (code == 2'd3) ? -ext_im : {GSUM_W{1'b0}};
        end
        // balanced adder trees
        for (half = GROUP / 2; half >= 1; half = half / 2) begin
          for (m = 0; m < half; m = m + 1) begin
            tree_a_re[m] = tree_a_re[2*m] + tree_a_re[2*m+1];
            tree_a_im[m] = tree_a_im[2*m] + tree_a_im[2*m+1];
            tree_b_re[m] = tree_b_re[2*m] + tree_b_re[2*m+1];
            tree_b_im[m] = tree_b_im[2*m] + tree_b_im[2*m+1];
          end
        end
        corr_group[GROUP_ROW_W*n+4*GSUM_W*t+:4*GSUM_W] = {
          tree_b_im[0], tree_b_re[0], tree_a_im[0], tree_a_re[0]
        };
      end
    end
  end

  always @(posedge clk) corr_group_s3 <= corr_group;

  // totals, then the plain and conjugate hypotheses
  reg [POSITIONS*4*(SUM_W+1)-1:0] corr_hyp;
  // the three lowest bits of each sum are below the metric resolution
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POSITIONS*4*(SUM_W+1)-1:0] corr_hyp_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] a_re;
  reg signed [SUM_W-1:0] a_im;
  reg signed [SUM_W-1:0] b_re;
  reg signed [SUM_W-1:0] b_im;
  reg signed [GSUM_W-1:0] part;

  always @* begin
    for (n = 0; n < POSITIONS; n = n + 1) begin
      a_re = {SUM_W{1'b0}};
      a_im = {SUM_W{1'b0}};
      b_re = {SUM_W{1'b0}};
      b_im = {SUM_W{1'b0}};
      for (t = 0; t < NGROUP; t = t + 1) begin
        part = corr_group_s3[GROUP_ROW_W*n+4*GSUM_W*t+:GSUM_W];
        a_re = a_re + {{(SUM_W - GSUM_W) {part[GSUM_W-1]}}, part};
        part = corr_group_s3[GROUP_ROW_W*n+4*GSUM_W*t+GSUM_W+:GSUM_W];
        a_im = a_im + {{(SUM_W - GSUM_W) {part[GSUM_W-1]}}, part};
        part = corr_group_s3[GROUP_ROW_W*n+4*GSUM_W*t+2*GSUM_W+:GSUM_W];
        b_re = b_re + {{(SUM_W - GSUM_W) {part[GSUM_W-1]}}, part};
        part = corr_group_s3[GROUP_ROW_W*n+4*GSUM_W*t+3*GSUM_W+:GSUM_W];
        b_im = b_im + {{(SUM_W - GSUM_W) {part[GSUM_W-1]}}, part};
      end
      corr_hyp[4*(SUM_W+1)*n+:4*(SUM_W+1)] = {
        {a_im[SUM_W-1], a_im} + {b_re[SUM_W-1], b_re},
        {a_re[SUM_W-1], a_re} - {b_im[SUM_W-1], b_im},
        {a_im[SUM_W-1], a_im} - {b_re[SUM_W-1], b_re},
        {a_re[SUM_W-1], a_re} + {b_im[SUM_W-1], b_im}
      };
    end
  end

  always @(posedge clk) corr_hyp_s4 <= corr_hyp;

  // scaled by 1/8 so that an ideal peak is 256, then squared. The sums
  // stay below 2^15, so dropping three bits needs no saturation.
  reg [POSITIONS*4*CM_W-1:0] corr_scaled;
  reg [POSITIONS*4*CM_W-1:0] corr_c_s5;
  reg [POSITIONS*4*2*CM_W-1:0] corr_sq;
  reg [POSITIONS*4*2*CM_W-1:0] corr_sq_s6;
  reg signed [CM_W-1:0] comp;

  always @* begin
    for (n = 0; n < 4 * POSITIONS; n = n + 1) begin
      corr_scaled[CM_W*n+:CM_W] = corr_hyp_s4[(SUM_W+1)*n+3+:CM_W];
    end
  end

  always @* begin
    for (n = 0; n < 4 * POSITIONS; n = n + 1) begin
      comp = corr_c_s5[CM_W*n+:CM_W];
      corr_sq[2*CM_W*n+:2*CM_W] = comp * comp;
    end
  end

  always @(posedge clk) begin
    corr_c_s5  <= corr_scaled;
    corr_sq_s6 <= corr_sq;
    for (n = 0; n < 2 * POSITIONS; n = n + 1) begin
      out_metric[METRIC_W*n+:METRIC_W] <= corr_sq_s6[4*CM_W*n+:2*CM_W] + corr_sq_s6[4*CM_W*n+2*CM_W+:2*CM_W];
    end
  end

endmodule
