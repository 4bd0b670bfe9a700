module kb_tr_slope #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer PROD_W = 24,
    parameter integer OUT_W = 32
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     tone_valid,
    input  wire       [4*2*SYMS_PER_CLK*PROD_W-1:0] tone_re,
    input  wire       [4*2*SYMS_PER_CLK*PROD_W-1:0] tone_im,
    output reg signed [                  OUT_W-1:0] slope_re,
    output reg signed [                  OUT_W-1:0] slope_im,
    output reg                                      sat
);

  `include "kb_build.vh"

  localparam integer BLOCKS = 8;
  localparam [2:0] LAST_BLOCK = 3'd7;
  localparam integer BIN_SUM_W = 27;
  localparam integer MAT_PROD_W = 2 * BIN_SUM_W;
  localparam integer MAT_DIFF_W = MAT_PROD_W + 2;
  localparam integer DET_W = 28;
  // The determinant is rounded by 6 bits so that it does not saturate at 128 LSB rms input.
  localparam integer DET_SHIFT = 6;
  localparam integer NB_PROD_W = 2 * DET_W;
  localparam integer NB_SUM_W = NB_PROD_W + 1;
  localparam integer NB_SHIFT = 24;
  localparam integer GROUP = NHALF / BLOCKS;
  // first reduction of the group, the rest is added with the running sum
  localparam integer FIRST = (GROUP >= 32) ? 8 : 4;
  localparam integer PARTS = GROUP / FIRST;
  localparam integer PART_W = OUT_W + 3;
  localparam integer ACC_W = OUT_W + LOG2_NHALF + 1;
  localparam signed [ACC_W-1:0] OUT_MAX = {{(ACC_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam signed [ACC_W-1:0] OUT_MIN = {{(ACC_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}};

  // saturating 8-block sum of one tone term
  function automatic [BIN_SUM_W:0] bin_add;
    input [BIN_SUM_W-1:0] sum;
    input [PROD_W-1:0] value;
    reg signed [BIN_SUM_W:0] total;
    begin
      total = $signed({sum[BIN_SUM_W-1], sum}) +
          $signed({{(BIN_SUM_W + 1 - PROD_W) {value[PROD_W-1]}}, value});
      if (total[BIN_SUM_W] != total[BIN_SUM_W-1]) begin
        bin_add = {1'b1, total[BIN_SUM_W], {(BIN_SUM_W - 1) {~total[BIN_SUM_W]}}};
      end else begin
        bin_add = {1'b0, total[BIN_SUM_W-1:0]};
      end
    end
  endfunction

  // block count
  reg [2:0] slope_block_q;
  wire slope_dump = tone_valid && (slope_block_q == LAST_BLOCK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_block_q <= 3'd0;
    end else if (tone_valid) begin
      slope_block_q <= slope_block_q + 3'd1;
    end
  end

  // group sequence after a dump
  reg slope_run_q;
  reg [2:0] slope_group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_run_q   <= 1'b0;
      slope_group_q <= 3'd0;
    end else if (slope_dump) begin
      slope_run_q   <= 1'b1;
      slope_group_q <= 3'd0;
    end else if (slope_run_q) begin
      slope_run_q   <= (slope_group_q != LAST_BLOCK);
      slope_group_q <= slope_group_q + 3'd1;
    end
  end

  // 8-block sums and the held copy
  // The held copy moves down by one group a clock, so the multipliers always read its first group.
  wire [4*NHALF*BIN_SUM_W-1:0] held_re;
  wire [4*NHALF*BIN_SUM_W-1:0] held_im;
  wire [4*NHALF*2-1:0] bin_sat;

  genvar pair;
  genvar bin;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      for (bin = 0; bin < NHALF; bin = bin + 1) begin : g_bin
        localparam integer INDEX = pair * NHALF + bin;
        reg  [BIN_SUM_W-1:0] acc_re_q;
        reg  [BIN_SUM_W-1:0] acc_im_q;
        reg  [BIN_SUM_W-1:0] held_re_q;
        reg  [BIN_SUM_W-1:0] held_im_q;
        wire [  BIN_SUM_W:0] next_re = bin_add(acc_re_q, tone_re[INDEX*PROD_W+:PROD_W]);
        wire [  BIN_SUM_W:0] next_im = bin_add(acc_im_q, tone_im[INDEX*PROD_W+:PROD_W]);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            acc_re_q <= {BIN_SUM_W{1'b0}};
            acc_im_q <= {BIN_SUM_W{1'b0}};
          end else if (slope_dump) begin
            acc_re_q <= {BIN_SUM_W{1'b0}};
            acc_im_q <= {BIN_SUM_W{1'b0}};
          end else if (tone_valid) begin
            acc_re_q <= next_re[BIN_SUM_W-1:0];
            acc_im_q <= next_im[BIN_SUM_W-1:0];
          end
        end

        if (bin + GROUP < NHALF) begin : g_shift
          always @(posedge clk) begin
            if (slope_dump) begin
              held_re_q <= next_re[BIN_SUM_W-1:0];
              held_im_q <= next_im[BIN_SUM_W-1:0];
            end else if (slope_run_q) begin
              held_re_q <= held_re[(INDEX+GROUP)*BIN_SUM_W+:BIN_SUM_W];
              held_im_q <= held_im[(INDEX+GROUP)*BIN_SUM_W+:BIN_SUM_W];
            end
          end
        end else begin : g_last
          always @(posedge clk) begin
            if (slope_dump) begin
              held_re_q <= next_re[BIN_SUM_W-1:0];
              held_im_q <= next_im[BIN_SUM_W-1:0];
            end
          end
        end

        assign held_re[INDEX*BIN_SUM_W+:BIN_SUM_W] = held_re_q;
        assign held_im[INDEX*BIN_SUM_W+:BIN_SUM_W] = held_im_q;
        assign bin_sat[2*INDEX] = tone_valid & next_re[BIN_SUM_W];
        assign bin_sat[2*INDEX+1] = tone_valid & next_im[BIN_SUM_W];
      end
    end
  endgenerate

  // stage pipeline of the group in flight
  reg [4:0] stage_valid_q;
  reg [2:0] stage_group_q[0:4];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 5'd0;
      for (stage = 0; stage < 5; stage = stage + 1) begin
        stage_group_q[stage] <= 3'd0;
      end
    end else begin
      stage_valid_q <= {stage_valid_q[3:0], slope_run_q};
      stage_group_q[0] <= slope_group_q;
      for (stage = 1; stage < 5; stage = stage + 1) begin
        stage_group_q[stage] <= stage_group_q[stage-1];
      end
    end
  end

  // determinants of the group
  wire [GROUP*DET_W-1:0] det_re;
  wire [GROUP*DET_W-1:0] det_im;
  wire [GROUP*2-1:0] det_sat;
  reg signed [DET_W-1:0] det_last_re_q;
  reg signed [DET_W-1:0] det_last_im_q;

  genvar lane;
  generate
    for (lane = 0; lane < GROUP; lane = lane + 1) begin : g_det
      wire signed [ BIN_SUM_W-1:0] xx_re = held_re[(0*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];
      wire signed [ BIN_SUM_W-1:0] xx_im = held_im[(0*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];
      wire signed [ BIN_SUM_W-1:0] xy_re = held_re[(1*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];
      wire signed [ BIN_SUM_W-1:0] xy_im = held_im[(1*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];
      wire signed [ BIN_SUM_W-1:0] yx_re = held_re[(2*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];
      wire signed [ BIN_SUM_W-1:0] yx_im = held_im[(2*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];
      wire signed [ BIN_SUM_W-1:0] yy_re = held_re[(3*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];
      wire signed [ BIN_SUM_W-1:0] yy_im = held_im[(3*NHALF+lane)*BIN_SUM_W+:BIN_SUM_W];

      // main and cross products
      reg signed  [MAT_PROD_W-1:0] main_rr_q;
      reg signed  [MAT_PROD_W-1:0] main_ii_q;
      reg signed  [MAT_PROD_W-1:0] main_ri_q;
      reg signed  [MAT_PROD_W-1:0] main_ir_q;
      reg signed  [MAT_PROD_W-1:0] cross_rr_q;
      reg signed  [MAT_PROD_W-1:0] cross_ii_q;
      reg signed  [MAT_PROD_W-1:0] cross_ri_q;
      reg signed  [MAT_PROD_W-1:0] cross_ir_q;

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

      wire signed [MAT_DIFF_W-1:0] diff_re = {{2{main_rr_q[MAT_PROD_W-1]}}, main_rr_q} - {{2{main_ii_q[MAT_PROD_W-1]}}, main_ii_q} - {{2{cross_rr_q[MAT_PROD_W-1]}}, cross_rr_q} + {{2{cross_ii_q[MAT_PROD_W-1]}}, cross_ii_q};
      wire signed [MAT_DIFF_W-1:0] diff_im = {{2{main_ri_q[MAT_PROD_W-1]}}, main_ri_q} + {{2{main_ir_q[MAT_PROD_W-1]}}, main_ir_q} - {{2{cross_ri_q[MAT_PROD_W-1]}}, cross_ri_q} - {{2{cross_ir_q[MAT_PROD_W-1]}}, cross_ir_q};
      wire [DET_W-1:0] round_re;
      wire [DET_W-1:0] round_im;
      reg [DET_W-1:0] det_re_q;
      reg [DET_W-1:0] det_im_q;

      kb_round_sat #(
          .IN_W (MAT_DIFF_W),
          .OUT_W(DET_W),
          .SHIFT(DET_SHIFT)
      ) u_det_re (
          .din (diff_re),
          .dout(round_re),
          .sat (det_sat[2*lane])
      );

      kb_round_sat #(
          .IN_W (MAT_DIFF_W),
          .OUT_W(DET_W),
          .SHIFT(DET_SHIFT)
      ) u_det_im (
          .din (diff_im),
          .dout(round_im),
          .sat (det_sat[2*lane+1])
      );

      always @(posedge clk) begin
        det_re_q <= round_re;
        det_im_q <= round_im;
      end

      assign det_re[lane*DET_W+:DET_W] = det_re_q;
      assign det_im[lane*DET_W+:DET_W] = det_im_q;
    end
  endgenerate

  // the last determinant of a group is the neighbour of the first of the next
  always @(posedge clk) begin
    det_last_re_q <= det_re[(GROUP-1)*DET_W+:DET_W];
    det_last_im_q <= det_im[(GROUP-1)*DET_W+:DET_W];
  end

  // neighbour products det(k) conj(det(k - 1))
  wire [GROUP*OUT_W-1:0] nb_re;
  wire [GROUP*OUT_W-1:0] nb_im;
  wire [GROUP*2-1:0] nb_sat;

  generate
    for (lane = 0; lane < GROUP; lane = lane + 1) begin : g_nb
      wire signed [DET_W-1:0] this_re = det_re[lane*DET_W+:DET_W];
      wire signed [DET_W-1:0] this_im = det_im[lane*DET_W+:DET_W];
      wire signed [DET_W-1:0] prev_re;
      wire signed [DET_W-1:0] prev_im;
      // bin 0 has no lower neighbour
      wire first = (lane == 0) && (stage_group_q[1] == 3'd0);

      if (lane == 0) begin : g_first
        assign prev_re = det_last_re_q;
        assign prev_im = det_last_im_q;
      end else begin : g_inner
        assign prev_re = det_re[(lane-1)*DET_W+:DET_W];
        assign prev_im = det_im[(lane-1)*DET_W+:DET_W];
      end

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
          rr_q <= this_re * prev_re;
          ii_q <= this_im * prev_im;
          ir_q <= this_im * prev_re;
          ri_q <= this_re * prev_im;
        end
      end

      wire signed [NB_SUM_W-1:0] sum_re = {rr_q[NB_PROD_W-1], rr_q} + {ii_q[NB_PROD_W-1], ii_q};
      wire signed [NB_SUM_W-1:0] sum_im = {ir_q[NB_PROD_W-1], ir_q} - {ri_q[NB_PROD_W-1], ri_q};
      wire [OUT_W-1:0] round_re;
      wire [OUT_W-1:0] round_im;
      reg [OUT_W-1:0] nb_re_q;
      reg [OUT_W-1:0] nb_im_q;

      kb_round_sat #(
          .IN_W (NB_SUM_W),
          .OUT_W(OUT_W),
          .SHIFT(NB_SHIFT)
      ) u_nb_re (
          .din (sum_re),
          .dout(round_re),
          .sat (nb_sat[2*lane])
      );

      kb_round_sat #(
          .IN_W (NB_SUM_W),
          .OUT_W(OUT_W),
          .SHIFT(NB_SHIFT)
      ) u_nb_im (
          .din (sum_im),
          .dout(round_im),
          .sat (nb_sat[2*lane+1])
      );

      always @(posedge clk) begin
        nb_re_q <= round_re;
        nb_im_q <= round_im;
      end

      assign nb_re[lane*OUT_W+:OUT_W] = nb_re_q;
      assign nb_im[lane*OUT_W+:OUT_W] = nb_im_q;
    end
  endgenerate

  // partial sums of the group
  wire [PARTS*PART_W-1:0] part_re;
  wire [PARTS*PART_W-1:0] part_im;
  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      reg signed [PART_W-1:0] part_re_sum;
      reg signed [PART_W-1:0] part_im_sum;
      reg signed [PART_W-1:0] part_re_q;
      reg signed [PART_W-1:0] part_im_q;
      integer term;

      always @(*) begin
        part_re_sum = {PART_W{1'b0}};
        part_im_sum = {PART_W{1'b0}};
        for (term = 0; term < FIRST; term = term + 1) begin
          part_re_sum = part_re_sum + {{(PART_W - OUT_W) {nb_re[(part*FIRST+term)*OUT_W+OUT_W-1]}},
                                       nb_re[(part*FIRST+term)*OUT_W+:OUT_W]};
          part_im_sum = part_im_sum + {{(PART_W - OUT_W) {nb_im[(part*FIRST+term)*OUT_W+OUT_W-1]}},
                                       nb_im[(part*FIRST+term)*OUT_W+:OUT_W]};
        end
      end

      always @(posedge clk) begin
        part_re_q <= part_re_sum;
        part_im_q <= part_im_sum;
      end

      assign part_re[part*PART_W+:PART_W] = part_re_q;
      assign part_im[part*PART_W+:PART_W] = part_im_q;
    end
  endgenerate

  // running sum over the groups, saturated into the output
  reg signed [ACC_W-1:0] total_re;
  reg signed [ACC_W-1:0] total_im;
  reg signed [ACC_W-1:0] acc_re_q;
  reg signed [ACC_W-1:0] acc_im_q;
  integer index;

  always @(*) begin
    total_re = (stage_group_q[4] == 3'd0) ? {ACC_W{1'b0}} : acc_re_q;
    total_im = (stage_group_q[4] == 3'd0) ? {ACC_W{1'b0}} : acc_im_q;
    for (index = 0; index < PARTS; index = index + 1) begin
      total_re = total_re + {{(ACC_W - PART_W) {part_re[index*PART_W+PART_W-1]}}, part_re[index*PART_W+:PART_W]};
      total_im = total_im + {{(ACC_W - PART_W) {part_im[index*PART_W+PART_W-1]}}, part_im[index*PART_W+:PART_W]};
    end
  end

  wire slope_last = stage_valid_q[4] && (stage_group_q[4] == LAST_BLOCK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= {ACC_W{1'b0}};
      acc_im_q <= {ACC_W{1'b0}};
      slope_re <= {OUT_W{1'b0}};
      slope_im <= {OUT_W{1'b0}};
    end else if (stage_valid_q[4]) begin
      acc_re_q <= total_re;
      acc_im_q <= total_im;
      if (slope_last) begin
        slope_re <= (total_re > OUT_MAX) ? OUT_MAX[OUT_W-1:0] : (total_re < OUT_MIN) ? OUT_MIN[OUT_W-1:0] : total_re[OUT_W-1:0];
        slope_im <= (total_im > OUT_MAX) ? OUT_MAX[OUT_W-1:0] : (total_im < OUT_MIN) ? OUT_MIN[OUT_W-1:0] : total_im[OUT_W-1:0];
      end
    end
  end

  // saturation anywhere in a dump, reported with its result
  reg slope_sat_q;
  wire slope_out_sat = (total_re > OUT_MAX) || (total_re < OUT_MIN) || (total_im > OUT_MAX) || (total_im < OUT_MIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_sat_q <= 1'b0;
      sat <= 1'b0;
    end else begin
      if (slope_last) begin
        slope_sat_q <= |bin_sat;
        sat <= slope_sat_q | |bin_sat | slope_out_sat;
      end else begin
        slope_sat_q <= slope_sat_q | |bin_sat | (stage_valid_q[0] & |det_sat) | (stage_valid_q[2] & |nb_sat);
      end
    end
  end

endmodule
