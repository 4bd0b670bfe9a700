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
  localparam integer DET_W = 28;
  // The determinant is rounded by 6 bits so that it does not saturate at 128 LSB rms input.
  localparam integer DET_SHIFT = 6;
  localparam integer NB_SHIFT = 24;
  localparam integer GROUP = NHALF / BLOCKS;
  // first reduction of the group, the rest is added with the running sum
  localparam integer FIRST = (GROUP >= 32) ? 8 : 4;
  localparam integer PARTS = GROUP / FIRST;
  localparam integer PART_W = OUT_W + 3;
  localparam integer ACC_W = OUT_W + LOG2_NHALF + 1;
  localparam signed [ACC_W-1:0] OUT_MAX = {{(ACC_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam signed [ACC_W-1:0] OUT_MIN = {{(ACC_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}};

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

  // 8-block sums and the held copy of each pair
  wire [4*GROUP*BIN_SUM_W-1:0] held_re;
  wire [4*GROUP*BIN_SUM_W-1:0] held_im;
  wire [3:0] bin_sat;

  genvar pair;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      kb_tr_slope_bank #(
          .COUNT (NHALF),
          .GROUP (GROUP),
          .PROD_W(PROD_W),
          .SUM_W (BIN_SUM_W)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .tone_valid(tone_valid),
          .dump(slope_dump),
          .shift(slope_run_q),
          .tone_re(tone_re[pair*NHALF*PROD_W+:NHALF*PROD_W]),
          .tone_im(tone_im[pair*NHALF*PROD_W+:NHALF*PROD_W]),
          .held_re(held_re[pair*GROUP*BIN_SUM_W+:GROUP*BIN_SUM_W]),
          .held_im(held_im[pair*GROUP*BIN_SUM_W+:GROUP*BIN_SUM_W]),
          .sat(bin_sat[pair])
      );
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

  // determinants of the group and their neighbour products
  // Each lane registers its lower neighbour from the value that the neighbour's own register
  // takes. The first lane takes the last determinant of the group before.
  // the last lane's next value and the other lanes' registers are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUP*DET_W-1:0] det_next_re;
  wire [GROUP*DET_W-1:0] det_next_im;
  wire [GROUP*DET_W-1:0] det_re;
  wire [GROUP*DET_W-1:0] det_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP*2-1:0] det_sat;
  wire [GROUP*OUT_W-1:0] nb_re;
  wire [GROUP*OUT_W-1:0] nb_im;
  wire [GROUP*2-1:0] nb_sat;

  genvar lane;
  generate
    for (lane = 0; lane < GROUP; lane = lane + 1) begin : g_lane
      wire [DET_W-1:0] prev_next_re;
      wire [DET_W-1:0] prev_next_im;
      // bin 0 has no lower neighbour
      wire first = (lane == 0) && (stage_group_q[1] == 3'd0);

      if (lane == 0) begin : g_first
        assign prev_next_re = det_re[(GROUP-1)*DET_W+:DET_W];
        assign prev_next_im = det_im[(GROUP-1)*DET_W+:DET_W];
      end else begin : g_inner
        assign prev_next_re = det_next_re[(lane-1)*DET_W+:DET_W];
        assign prev_next_im = det_next_im[(lane-1)*DET_W+:DET_W];
      end

      kb_tr_slope_lane #(
          .SUM_W(BIN_SUM_W),
          .DET_W(DET_W),
          .DET_SHIFT(DET_SHIFT),
          .OUT_W(OUT_W),
          .NB_SHIFT(NB_SHIFT)
      ) u_lane (
          .clk(clk),
          .xx_re(held_re[(0*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .xx_im(held_im[(0*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .xy_re(held_re[(1*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .xy_im(held_im[(1*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .yx_re(held_re[(2*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .yx_im(held_im[(2*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .yy_re(held_re[(3*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .yy_im(held_im[(3*GROUP+lane)*BIN_SUM_W+:BIN_SUM_W]),
          .prev_next_re(prev_next_re),
          .prev_next_im(prev_next_im),
          .first(first),
          .det_next_re(det_next_re[lane*DET_W+:DET_W]),
          .det_next_im(det_next_im[lane*DET_W+:DET_W]),
          .det_re(det_re[lane*DET_W+:DET_W]),
          .det_im(det_im[lane*DET_W+:DET_W]),
          .nb_re(nb_re[lane*OUT_W+:OUT_W]),
          .nb_im(nb_im[lane*OUT_W+:OUT_W]),
          .det_sat(det_sat[2*lane+:2]),
          .nb_sat(nb_sat[2*lane+:2])
      );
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
