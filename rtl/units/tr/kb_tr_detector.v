module kb_tr_detector #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer BIN_W = 16,
    parameter integer DET_W = 33,
    parameter integer ERR_W = 16,
    parameter integer PROD_W = 24
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     in_valid,
    input  wire       [ 2*BIN_W*4*SYMS_PER_CLK-1:0] in_x,
    input  wire       [ 2*BIN_W*4*SYMS_PER_CLK-1:0] in_y,
    input  wire       [                        5:0] norm_shift,
    input  wire       [                        7:0] norm_recip,
    output wire                                     det_valid,
    output reg signed [                  DET_W-1:0] det_re,
    output reg signed [                  DET_W-1:0] det_im,
    output reg signed [                  ERR_W-1:0] det_err,
    output reg                                      sat,
    output wire                                     tone_valid,
    output wire       [4*2*SYMS_PER_CLK*PROD_W-1:0] tone_re,
    output wire       [4*2*SYMS_PER_CLK*PROD_W-1:0] tone_im
);

  `include "kb_build.vh"

  // kb_cd bins carry 10 fraction bits at 2^-3 of the DFT. A shift of 12 keeps the tone sums of
  // unit-power input inside 18 bits.
  localparam integer PROD_SHIFT = 12;
  localparam integer SUM_W = PROD_W + 8;
  localparam integer TONE_W = 18;
  localparam integer DPROD_W = DET_W - 1;
  localparam integer DPROD_SHIFT = 4;
  localparam integer LEVELS = (NHALF >= 256) ? 4 : (NHALF >= 64) ? 3 : (NHALF >= 16) ? 2 : 1;
  localparam integer WINDOW_SHIFT = TR_WINDOW_SHIFT;
  localparam integer WINDOW = 1 << WINDOW_SHIFT;
  localparam integer WSUM_W = TONE_W + WINDOW_SHIFT;
  localparam integer LATENCY = 2 + LEVELS + 1 + 2 + 1;

  reg [LATENCY-1:0] det_valid_pipe;

  // tone terms a(k) conj(b(k + N/2)), pairs xx, xy, yx, yy
  wire [4*NHALF*PROD_W-1:0] det_prod_re;
  wire [4*NHALF*PROD_W-1:0] det_prod_im;
  wire [4*NHALF-1:0] det_prod_sat;

  genvar pair;
  genvar bin;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      // a uses the lower half of the bins and b the upper half
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*BIN_W*NFFT-1:0] det_a = (pair < 2) ? in_x : in_y;
      wire [2*BIN_W*NFFT-1:0] det_b = (pair % 2 == 0) ? in_x : in_y;
      /* verilator lint_on UNUSEDSIGNAL */

      for (bin = 0; bin < NHALF; bin = bin + 1) begin : g_bin
        wire signed [BIN_W-1:0] det_a_re = det_a[2*BIN_W*bin+:BIN_W];
        wire signed [BIN_W-1:0] det_a_im = det_a[2*BIN_W*bin+BIN_W+:BIN_W];
        wire signed [BIN_W-1:0] det_b_re = det_b[2*BIN_W*(bin+NHALF)+:BIN_W];
        wire signed [BIN_W-1:0] det_b_im = det_b[2*BIN_W*(bin+NHALF)+BIN_W+:BIN_W];
        wire signed [  BIN_W:0] det_conj_re = {det_b_re[BIN_W-1], det_b_re};
        wire signed [  BIN_W:0] det_conj_im = -{det_b_im[BIN_W-1], det_b_im};

        kb_cmul #(
            .A_W  (BIN_W),
            .B_W  (BIN_W + 1),
            .P_W  (PROD_W),
            .SHIFT(PROD_SHIFT)
        ) u_cmul (
            .clk (clk),
            .a_re(det_a_re),
            .a_im(det_a_im),
            .b_re(det_conj_re),
            .b_im(det_conj_im),
            .p_re(det_prod_re[(pair*NHALF+bin)*PROD_W+:PROD_W]),
            .p_im(det_prod_im[(pair*NHALF+bin)*PROD_W+:PROD_W]),
            .sat (det_prod_sat[pair*NHALF+bin])
        );
      end
    end
  endgenerate

  // cyclic sums
  wire [4*SUM_W-1:0] det_sum_re;
  wire [4*SUM_W-1:0] det_sum_im;
  wire [4*TONE_W-1:0] det_tone_re;
  wire [4*TONE_W-1:0] det_tone_im;
  wire [7:0] det_tone_sat;

  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_sum
      kb_ic_sum #(
          .COUNT(NHALF),
          .IN_W (PROD_W),
          .OUT_W(SUM_W)
      ) u_sum_re (
          .clk (clk),
          .din (det_prod_re[pair*NHALF*PROD_W+:NHALF*PROD_W]),
          .dout(det_sum_re[pair*SUM_W+:SUM_W])
      );

      kb_ic_sum #(
          .COUNT(NHALF),
          .IN_W (PROD_W),
          .OUT_W(SUM_W)
      ) u_sum_im (
          .clk (clk),
          .din (det_prod_im[pair*NHALF*PROD_W+:NHALF*PROD_W]),
          .dout(det_sum_im[pair*SUM_W+:SUM_W])
      );

      kb_round_sat #(
          .IN_W (SUM_W),
          .OUT_W(TONE_W),
          .SHIFT(0)
      ) u_sat_re (
          .din (det_sum_re[pair*SUM_W+:SUM_W]),
          .dout(det_tone_re[pair*TONE_W+:TONE_W]),
          .sat (det_tone_sat[2*pair])
      );

      kb_round_sat #(
          .IN_W (SUM_W),
          .OUT_W(TONE_W),
          .SHIFT(0)
      ) u_sat_im (
          .din (det_sum_im[pair*SUM_W+:SUM_W]),
          .dout(det_tone_im[pair*TONE_W+:TONE_W]),
          .sat (det_tone_sat[2*pair+1])
      );
    end
  endgenerate

  // tone matrix averaged over a window of blocks
  // The running sums are reset with the window because a sum that starts apart from its
  // window keeps the difference forever.
  wire det_tone_valid = det_valid_pipe[LEVELS+1];
  reg [8*TONE_W-1:0] det_window[0:WINDOW-1];
  wire [8*TONE_W-1:0] det_tone_all;
  wire [8*TONE_W-1:0] det_tone_avg;
  integer slot;
  genvar term;

  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_tone_all
      assign det_tone_all[2*pair*TONE_W+:TONE_W] = det_tone_re[pair*TONE_W+:TONE_W];
      assign det_tone_all[(2*pair+1)*TONE_W+:TONE_W] = det_tone_im[pair*TONE_W+:TONE_W];
    end

    for (term = 0; term < 8; term = term + 1) begin : g_window_sum
      wire [TONE_W-1:0] det_newest_bits = det_tone_all[term*TONE_W+:TONE_W];
      wire [TONE_W-1:0] det_oldest_bits = det_window[WINDOW-1][term*TONE_W+:TONE_W];
      wire signed [WSUM_W-1:0] det_newest = {
        {WINDOW_SHIFT{det_newest_bits[TONE_W-1]}}, det_newest_bits
      };
      wire signed [WSUM_W-1:0] det_oldest = {
        {WINDOW_SHIFT{det_oldest_bits[TONE_W-1]}}, det_oldest_bits
      };
      reg signed [WSUM_W-1:0] det_sum_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          det_sum_q <= {WSUM_W{1'b0}};
        end else if (det_tone_valid) begin
          det_sum_q <= det_sum_q + det_newest - det_oldest;
        end
      end

      // the low bits of the sum are dropped, which floors the mean
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WSUM_W-1:0] det_sum_bits = det_sum_q;
      /* verilator lint_on UNUSEDSIGNAL */
      assign det_tone_avg[term*TONE_W+:TONE_W] = det_sum_bits[WSUM_W-1:WINDOW_SHIFT];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < WINDOW; slot = slot + 1) begin
        det_window[slot] <= {(8 * TONE_W) {1'b0}};
      end
    end else if (det_tone_valid) begin
      det_window[0] <= det_tone_all;
      for (slot = 1; slot < WINDOW; slot = slot + 1) begin
        det_window[slot] <= det_window[slot-1];
      end
    end
  end

  // determinant txx tyy - txy tyx
  wire [DPROD_W-1:0] det_main_re;
  wire [DPROD_W-1:0] det_main_im;
  wire [DPROD_W-1:0] det_cross_re;
  wire [DPROD_W-1:0] det_cross_im;
  wire det_main_sat;
  wire det_cross_sat;

  kb_cmul #(
      .A_W  (TONE_W),
      .B_W  (TONE_W),
      .P_W  (DPROD_W),
      .SHIFT(DPROD_SHIFT)
  ) u_main (
      .clk (clk),
      .a_re(det_tone_avg[0*TONE_W+:TONE_W]),
      .a_im(det_tone_avg[1*TONE_W+:TONE_W]),
      .b_re(det_tone_avg[6*TONE_W+:TONE_W]),
      .b_im(det_tone_avg[7*TONE_W+:TONE_W]),
      .p_re(det_main_re),
      .p_im(det_main_im),
      .sat (det_main_sat)
  );

  kb_cmul #(
      .A_W  (TONE_W),
      .B_W  (TONE_W),
      .P_W  (DPROD_W),
      .SHIFT(DPROD_SHIFT)
  ) u_cross (
      .clk (clk),
      .a_re(det_tone_avg[2*TONE_W+:TONE_W]),
      .a_im(det_tone_avg[3*TONE_W+:TONE_W]),
      .b_re(det_tone_avg[4*TONE_W+:TONE_W]),
      .b_im(det_tone_avg[5*TONE_W+:TONE_W]),
      .p_re(det_cross_re),
      .p_im(det_cross_im),
      .sat (det_cross_sat)
  );

  wire signed [DET_W-1:0] det_diff_re = {det_main_re[DPROD_W-1], det_main_re} - {det_cross_re[DPROD_W-1], det_cross_re};
  wire signed [DET_W-1:0] det_diff_im = {det_main_im[DPROD_W-1], det_main_im} - {det_cross_im[DPROD_W-1], det_cross_im};

  // timing error, normalized by the averaged tone
  // The 18-bit clip changes no result, because any value it clips saturates the error
  // through the smallest reciprocal of 128.
  localparam integer NORM_W = 18;
  localparam integer RECIP_W = 8;
  localparam integer NPROD_W = NORM_W + RECIP_W + 1;

  wire signed [DET_W-1:0] det_scaled = det_diff_im >>> norm_shift;
  wire [NORM_W-1:0] det_clipped;
  wire signed [NPROD_W-1:0] det_norm_prod = $signed(det_clipped) * $signed({1'b0, norm_recip});
  wire [ERR_W-1:0] det_err_next;
  // clipping of the normalized error is expected on strong blocks and is not reported
  /* verilator lint_off UNUSEDSIGNAL */
  wire det_clip_sat;
  wire det_err_sat;
  wire [NPROD_W-1:0] det_norm_bits = det_norm_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_round_sat #(
      .IN_W (DET_W),
      .OUT_W(NORM_W),
      .SHIFT(0)
  ) u_clip (
      .din (det_scaled),
      .dout(det_clipped),
      .sat (det_clip_sat)
  );

  kb_round_sat #(
      .IN_W (NPROD_W - RECIP_W),
      .OUT_W(ERR_W),
      .SHIFT(0)
  ) u_err (
      .din (det_norm_bits[NPROD_W-1:RECIP_W]),
      .dout(det_err_next),
      .sat (det_err_sat)
  );

  always @(posedge clk) begin
    det_re  <= det_diff_re;
    det_im  <= det_diff_im;
    det_err <= det_err_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_valid_pipe <= {LATENCY{1'b0}};
    end else begin
      det_valid_pipe <= {det_valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  assign det_valid = det_valid_pipe[LATENCY-1];

  // per-bin tone terms for the phase slope
  assign tone_valid = det_valid_pipe[1];
  assign tone_re = det_prod_re;
  assign tone_im = det_prod_im;

  // saturation anywhere in the block, reported with the result
  reg [LEVELS+2:0] det_sat_pipe;
  reg det_tone_sat_q;
  reg det_tone_sat_q2;
  reg det_tone_sat_q3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_sat_pipe <= {(LEVELS + 3) {1'b0}};
      det_tone_sat_q <= 1'b0;
      det_tone_sat_q2 <= 1'b0;
      det_tone_sat_q3 <= 1'b0;
      sat <= 1'b0;
    end else begin
      det_sat_pipe <= {det_sat_pipe[LEVELS+1:0], |det_prod_sat};
      det_tone_sat_q <= |det_tone_sat;
      det_tone_sat_q2 <= det_tone_sat_q;
      det_tone_sat_q3 <= det_tone_sat_q2;
      sat <= det_valid_pipe[LATENCY-2] & (det_sat_pipe[LEVELS+2] | det_tone_sat_q3 | det_main_sat | det_cross_sat);
    end
  end

endmodule
