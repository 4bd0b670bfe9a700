module kb_ea_sing (
    clk,
    rst_n,
    cfg_sing_thresh,
    check,
    taps,
    singular
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer BINS = 8;
  localparam integer BIN_BUS_W = BINS * 4 * 2 * WM_W;
  localparam integer PROD_W = 2 * WM_W + 1;
  localparam integer KEEP_FRAC = 12;
  localparam integer DROP = 2 * WM_FRAC - KEEP_FRAC;
  localparam integer DET_W = PROD_W + 1 - DROP;
  localparam integer SQ_W = 2 * DET_W;
  localparam integer ACC_W = SQ_W + 3;
  localparam integer CMP_W = ACC_W + 16;
  localparam integer COUNT_W = 4;
  localparam integer THRESH_W = 8;
  localparam integer LAST_BIN_I = BINS - 1;
  localparam [COUNT_W-1:0] LAST_BIN = LAST_BIN_I[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [THRESH_W-1:0] cfg_sing_thresh;
  input wire check;
  input wire [BIN_BUS_W-1:0] taps;
  output reg singular;

  // eight bins around DC, one a clock
  reg [COUNT_W-1:0] ea_sing_count;
  reg ea_sing_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_sing_count <= {COUNT_W{1'b0}};
      ea_sing_busy  <= 1'b0;
    end else if (check && !ea_sing_busy) begin
      ea_sing_count <= {COUNT_W{1'b0}};
      ea_sing_busy  <= 1'b1;
    end else if (ea_sing_busy) begin
      ea_sing_count <= ea_sing_count + 1'b1;
      ea_sing_busy  <= (ea_sing_count != LAST_BIN);
    end
  end

  reg signed [WM_W-1:0] xx_re;
  reg signed [WM_W-1:0] xx_im;
  reg signed [WM_W-1:0] xy_re;
  reg signed [WM_W-1:0] xy_im;
  reg signed [WM_W-1:0] yx_re;
  reg signed [WM_W-1:0] yx_im;
  reg signed [WM_W-1:0] yy_re;
  reg signed [WM_W-1:0] yy_im;
  reg ea_sing_valid1;
  reg ea_sing_last1;
  integer j;

  always @(posedge clk) begin
    for (j = 0; j < BINS; j = j + 1) begin
      if (ea_sing_count == j[COUNT_W-1:0]) begin
        xx_re <= taps[(4*j+0)*2*WM_W+:WM_W];
        xx_im <= taps[(4*j+0)*2*WM_W+WM_W+:WM_W];
        xy_re <= taps[(4*j+1)*2*WM_W+:WM_W];
        xy_im <= taps[(4*j+1)*2*WM_W+WM_W+:WM_W];
        yx_re <= taps[(4*j+2)*2*WM_W+:WM_W];
        yx_im <= taps[(4*j+2)*2*WM_W+WM_W+:WM_W];
        yy_re <= taps[(4*j+3)*2*WM_W+:WM_W];
        yy_im <= taps[(4*j+3)*2*WM_W+WM_W+:WM_W];
      end
    end
  end

  // det W and half the squared norm, with 12 fraction bits
  // bits below the kept fraction are dropped
  wire [8*WM_W-1:0] ea_sing_taps = {yy_im, yy_re, yx_im, yx_re, xy_im, xy_re, xx_im, xx_re};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W:0] ea_sing_det_re;
  wire signed [PROD_W:0] ea_sing_det_im;
  wire [PROD_W+1:0] ea_sing_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  reg ea_sing_valid2;
  reg ea_sing_last2;

  kb_ea_sing_det u_det (
      .clk(clk),
      .taps(ea_sing_taps),
      .det_re(ea_sing_det_re),
      .det_im(ea_sing_det_im)
  );

  kb_ea_sing_norm u_norm (
      .clk (clk),
      .taps(ea_sing_taps),
      .norm(ea_sing_norm)
  );

  wire signed [DET_W-1:0] ea_sing_det_re_k = ea_sing_det_re[PROD_W:DROP];
  wire signed [DET_W-1:0] ea_sing_det_im_k = ea_sing_det_im[PROD_W:DROP];
  wire [DET_W-1:0] ea_sing_norm_k = ea_sing_norm[PROD_W:DROP];

  // squared magnitudes
  reg [SQ_W-1:0] ea_sing_det_sq;
  reg [SQ_W-1:0] ea_sing_norm_sq;
  reg ea_sing_valid3;
  reg ea_sing_last3;

  always @(posedge clk) begin
    ea_sing_det_sq  <= ea_sing_det_re_k * ea_sing_det_re_k + ea_sing_det_im_k * ea_sing_det_im_k;
    ea_sing_norm_sq <= ea_sing_norm_k * ea_sing_norm_k;
  end

  // sums over the bins and the decision, |det|^2 < (thresh/256)^2 (norm^2/2)^2
  reg [ACC_W-1:0] ea_sing_det_acc;
  reg [ACC_W-1:0] ea_sing_norm_acc;
  reg ea_sing_done;
  reg ea_sing_done2;

  // The threshold product is registered before the compare, because the multiply and the
  // 59-bit compare do not fit one clock. The sums are held with it for a check that starts
  // on the clock the last one ends.
  reg [2*THRESH_W-1:0] ea_sing_thresh_sq;
  reg [ACC_W-1:0] ea_sing_left_q;
  reg [CMP_W-1:0] ea_sing_right_q;

  always @(posedge clk) begin
    ea_sing_thresh_sq <= cfg_sing_thresh * cfg_sing_thresh;
    ea_sing_left_q <= ea_sing_det_acc;
    ea_sing_right_q <= ea_sing_norm_acc * ea_sing_thresh_sq;
  end

  wire [CMP_W-1:0] ea_sing_left = {ea_sing_left_q, 16'h0000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_sing_valid1 <= 1'b0;
      ea_sing_last1 <= 1'b0;
      ea_sing_valid2 <= 1'b0;
      ea_sing_last2 <= 1'b0;
      ea_sing_valid3 <= 1'b0;
      ea_sing_last3 <= 1'b0;
      ea_sing_done <= 1'b0;
      ea_sing_done2 <= 1'b0;
      ea_sing_det_acc <= {ACC_W{1'b0}};
      ea_sing_norm_acc <= {ACC_W{1'b0}};
      singular <= 1'b0;
    end else begin
      ea_sing_valid1 <= ea_sing_busy;
      ea_sing_last1  <= ea_sing_busy & (ea_sing_count == LAST_BIN);
      ea_sing_valid2 <= ea_sing_valid1;
      ea_sing_last2  <= ea_sing_last1;
      ea_sing_valid3 <= ea_sing_valid2;
      ea_sing_last3  <= ea_sing_last2;
      ea_sing_done   <= ea_sing_last3;
      ea_sing_done2  <= ea_sing_done;

      if (check && !ea_sing_busy) begin
        ea_sing_det_acc  <= {ACC_W{1'b0}};
        ea_sing_norm_acc <= {ACC_W{1'b0}};
      end else if (ea_sing_valid3) begin
        ea_sing_det_acc  <= ea_sing_det_acc + {3'b000, ea_sing_det_sq};
        ea_sing_norm_acc <= ea_sing_norm_acc + {3'b000, ea_sing_norm_sq};
      end

      singular <= ea_sing_done2 & (ea_sing_left < ea_sing_right_q);
    end
  end

endmodule
