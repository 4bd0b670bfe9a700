module kb_tr_slope_lane #(
    parameter integer SUM_W = 27,
    parameter integer DET_W = 28,
    parameter integer DET_SHIFT = 6,
    parameter integer OUT_W = 32,
    parameter integer NB_SHIFT = 24
) (
    input  wire                    clk,
    input  wire signed [SUM_W-1:0] xx_re,
    input  wire signed [SUM_W-1:0] xx_im,
    input  wire signed [SUM_W-1:0] xy_re,
    input  wire signed [SUM_W-1:0] xy_im,
    input  wire signed [SUM_W-1:0] yx_re,
    input  wire signed [SUM_W-1:0] yx_im,
    input  wire signed [SUM_W-1:0] yy_re,
    input  wire signed [SUM_W-1:0] yy_im,
    input  wire        [DET_W-1:0] prev_next_re,
    input  wire        [DET_W-1:0] prev_next_im,
    input  wire                    first,
    output wire        [DET_W-1:0] det_next_re,
    output wire        [DET_W-1:0] det_next_im,
    output reg signed  [DET_W-1:0] det_re,
    output reg signed  [DET_W-1:0] det_im,
    output reg         [OUT_W-1:0] nb_re,
    output reg         [OUT_W-1:0] nb_im,
    output wire        [      1:0] det_sat,
    output wire        [      1:0] nb_sat
);

  localparam integer MAT_PROD_W = 2 * SUM_W;
  localparam integer MAT_DIFF_W = MAT_PROD_W + 2;
  localparam integer NB_PROD_W = 2 * DET_W;
  localparam integer NB_SUM_W = NB_PROD_W + 1;
  localparam signed [MAT_DIFF_W:0] DET_HALF = {{MAT_DIFF_W{1'b0}}, 1'b1} <<< (DET_SHIFT - 1);
  localparam signed [NB_SUM_W:0] NB_HALF = {{NB_SUM_W{1'b0}}, 1'b1} <<< (NB_SHIFT - 1);

  // main and cross products
  reg signed [MAT_PROD_W-1:0] main_rr_q;
  reg signed [MAT_PROD_W-1:0] main_ii_q;
  reg signed [MAT_PROD_W-1:0] main_ri_q;
  reg signed [MAT_PROD_W-1:0] main_ir_q;
  reg signed [MAT_PROD_W-1:0] cross_rr_q;
  reg signed [MAT_PROD_W-1:0] cross_ii_q;
  reg signed [MAT_PROD_W-1:0] cross_ri_q;
  reg signed [MAT_PROD_W-1:0] cross_ir_q;

  always @(posedge clk) begin
    main_rr_q  <= xx_re * yy_re;
    main_ii_q  <= xx_im * yy_im;
    main_ri_q  <= xx_re * yy_im;
    main_ir_q  <= xx_im * yy_re;
    cross_rr_q <= xy_re * yx_re;
    cross_ii_q <= xy_im * yx_im;
    cross_ri_q <= xy_re * yx_im;
    cross_ir_q <= xy_im * yx_re;
  end

  // determinant txx tyy - txy tyx
  // The rounding half is folded into the sum to keep one carry chain in the stage.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MAT_DIFF_W:0] diff_re = {{3{main_rr_q[MAT_PROD_W-1]}}, main_rr_q} - {{3{main_ii_q[MAT_PROD_W-1]}}, main_ii_q} - {{3{cross_rr_q[MAT_PROD_W-1]}}, cross_rr_q} + {{3{cross_ii_q[MAT_PROD_W-1]}}, cross_ii_q} + DET_HALF;
  wire signed [MAT_DIFF_W:0] diff_im = {{3{main_ri_q[MAT_PROD_W-1]}}, main_ri_q} + {{3{main_ir_q[MAT_PROD_W-1]}}, main_ir_q} - {{3{cross_ri_q[MAT_PROD_W-1]}}, cross_ri_q} - {{3{cross_ir_q[MAT_PROD_W-1]}}, cross_ir_q} + DET_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_round_sat #(
      .IN_W (MAT_DIFF_W + 1 - DET_SHIFT),
      .OUT_W(DET_W),
      .SHIFT(0)
  ) u_det_re (
      .din (diff_re[MAT_DIFF_W:DET_SHIFT]),
      .dout(det_next_re),
      .sat (det_sat[0])
  );

  kb_round_sat #(
      .IN_W (MAT_DIFF_W + 1 - DET_SHIFT),
      .OUT_W(DET_W),
      .SHIFT(0)
  ) u_det_im (
      .din (diff_im[MAT_DIFF_W:DET_SHIFT]),
      .dout(det_next_im),
      .sat (det_sat[1])
  );

  // The lower neighbour is registered here from the value that its own register takes, so
  // that no product starts at a port.
  reg signed [DET_W-1:0] prev_re;
  reg signed [DET_W-1:0] prev_im;

  always @(posedge clk) begin
    det_re  <= det_next_re;
    det_im  <= det_next_im;
    prev_re <= prev_next_re;
    prev_im <= prev_next_im;
  end

  // neighbour product det(k) conj(det(k - 1))
  reg signed [NB_PROD_W-1:0] rr_q;
  reg signed [NB_PROD_W-1:0] ii_q;
  reg signed [NB_PROD_W-1:0] ir_q;
  reg signed [NB_PROD_W-1:0] ri_q;

  always @(posedge clk) begin
    if (first) begin
      rr_q <= {NB_PROD_W{1'b0}};
      ii_q <= {NB_PROD_W{1'b0}};
      ir_q <= {NB_PROD_W{1'b0}};
      ri_q <= {NB_PROD_W{1'b0}};
    end else begin
      rr_q <= det_re * prev_re;
      ii_q <= det_im * prev_im;
      ir_q <= det_im * prev_re;
      ri_q <= det_re * prev_im;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NB_SUM_W:0] sum_re = {{2{rr_q[NB_PROD_W-1]}}, rr_q} + {{2{ii_q[NB_PROD_W-1]}}, ii_q} + NB_HALF;
  wire signed [NB_SUM_W:0] sum_im = {{2{ir_q[NB_PROD_W-1]}}, ir_q} - {{2{ri_q[NB_PROD_W-1]}}, ri_q} + NB_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] nb_round_re;
  wire [OUT_W-1:0] nb_round_im;

  kb_round_sat #(
      .IN_W (NB_SUM_W + 1 - NB_SHIFT),
      .OUT_W(OUT_W),
      .SHIFT(0)
  ) u_nb_re (
      .din (sum_re[NB_SUM_W:NB_SHIFT]),
      .dout(nb_round_re),
      .sat (nb_sat[0])
  );

  kb_round_sat #(
      .IN_W (NB_SUM_W + 1 - NB_SHIFT),
      .OUT_W(OUT_W),
      .SHIFT(0)
  ) u_nb_im (
      .din (sum_im[NB_SUM_W:NB_SHIFT]),
      .dout(nb_round_im),
      .sat (nb_sat[1])
  );

  always @(posedge clk) begin
    nb_re <= nb_round_re;
    nb_im <= nb_round_im;
  end

endmodule
