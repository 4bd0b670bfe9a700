module kb_fr_fine #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer Z_W = 13,
    parameter integer ERR_W = 24
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire neg_x,
    input wire neg_y,
    input wire in_valid,
    input wire [SYMS_PER_CLK-1:0] in_pilot,
    input wire [SYMS_PER_CLK-1:0] in_train,
    input wire [SYMS_PER_CLK*2*Z_W-1:0] in_x,
    input wire [SYMS_PER_CLK*2*Z_W-1:0] in_y,
    output reg err_valid,
    output reg signed [ERR_W-1:0] err_im,
    output reg signed [ERR_W-1:0] err_re
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAX_PILOTS = S / 16;
  localparam integer SLOT_W = 4;
  localparam integer P_W = 18;
  localparam integer P_SHIFT = 4;

  integer k;
  integer m;
  genvar i;

  // pilots are at least 16 lanes apart, so each block of 16 lanes holds at most one
  localparam integer NBLK = S / 16;
  reg [NBLK-1:0] fine_blk_any;
  reg [NBLK*2*Z_W-1:0] fine_blk_x;
  reg [NBLK*2*Z_W-1:0] fine_blk_y;
  reg [NBLK-1:0] fine_blk_any_s1;
  reg [NBLK*2*Z_W-1:0] fine_blk_x_s1;
  reg [NBLK*2*Z_W-1:0] fine_blk_y_s1;
  reg fine_valid_s1;
  reg fine_train_s1;

  always @* begin
    fine_blk_x = {NBLK * 2 * Z_W{1'b0}};
    fine_blk_y = {NBLK * 2 * Z_W{1'b0}};
    for (m = 0; m < NBLK; m = m + 1) begin
      fine_blk_any[m] = |in_pilot[16*m+:16];
      for (k = 16 * m; k < 16 * m + 16; k = k + 1) begin
        if (in_pilot[k]) begin
          fine_blk_x[2*Z_W*m+:2*Z_W] = fine_blk_x[2*Z_W*m+:2*Z_W] | in_x[2*Z_W*k+:2*Z_W];
          fine_blk_y[2*Z_W*m+:2*Z_W] = fine_blk_y[2*Z_W*m+:2*Z_W] | in_y[2*Z_W*k+:2*Z_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    fine_blk_any_s1 <= fine_blk_any;
    fine_blk_x_s1   <= fine_blk_x;
    fine_blk_y_s1   <= fine_blk_y;
  end

  // pilots gathered into slots in lane order
  reg [MAX_PILOTS*2*Z_W-1:0] fine_gather_x;
  reg [MAX_PILOTS*2*Z_W-1:0] fine_gather_y;
  reg [MAX_PILOTS*2*Z_W-1:0] fine_gather_x_s2;
  reg [MAX_PILOTS*2*Z_W-1:0] fine_gather_y_s2;
  reg [SLOT_W-1:0] fine_count;
  reg [SLOT_W-1:0] fine_count_s2;
  reg fine_valid_s2;
  reg fine_train_s2;

  always @* begin
    fine_gather_x = {MAX_PILOTS * 2 * Z_W{1'b0}};
    fine_gather_y = {MAX_PILOTS * 2 * Z_W{1'b0}};
    fine_count = {SLOT_W{1'b0}};
    for (k = 0; k < NBLK; k = k + 1) begin
      if (fine_blk_any_s1[k]) begin
        for (m = 0; m < MAX_PILOTS; m = m + 1) begin
          if (fine_count == m[SLOT_W-1:0]) begin
            fine_gather_x[2*Z_W*m+:2*Z_W] = fine_blk_x_s1[2*Z_W*k+:2*Z_W];
            fine_gather_y[2*Z_W*m+:2*Z_W] = fine_blk_y_s1[2*Z_W*k+:2*Z_W];
          end
        end
        fine_count = fine_count + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    fine_gather_x_s2 <= fine_gather_x;
    fine_gather_y_s2 <= fine_gather_y;
    fine_count_s2 <= fine_count;
  end

  // each pilot against the one before it, which may sit in an earlier word
  reg [2*Z_W-1:0] fine_last_x;
  reg [2*Z_W-1:0] fine_last_y;
  reg fine_last_ok;
  wire [SLOT_W-1:0] fine_last_slot = fine_count_s2 - {{(SLOT_W - 1) {1'b0}}, 1'b1};
  reg [MAX_PILOTS*2*Z_W-1:0] fine_prev_x;
  reg [MAX_PILOTS*2*Z_W-1:0] fine_prev_y;
  // the last slot has no later pilot to pair with
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(MAX_PILOTS+1)*2*Z_W-1:0] fine_chain_x = {fine_gather_x_s2, fine_last_x};
  wire [(MAX_PILOTS+1)*2*Z_W-1:0] fine_chain_y = {fine_gather_y_s2, fine_last_y};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MAX_PILOTS-1:0] fine_pair;
  reg [MAX_PILOTS-1:0] fine_pair_s3;
  reg [MAX_PILOTS-1:0] fine_pair_s4;

  always @* begin
    fine_prev_x = fine_chain_x[0+:MAX_PILOTS*2*Z_W];
    fine_prev_y = fine_chain_y[0+:MAX_PILOTS*2*Z_W];
    for (m = 0; m < MAX_PILOTS; m = m + 1) begin
      fine_pair[m] = fine_valid_s2 && (m[SLOT_W-1:0] < fine_count_s2) && (m != 0 || fine_last_ok);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_last_ok <= 1'b0;
      fine_last_x  <= {2 * Z_W{1'b0}};
      fine_last_y  <= {2 * Z_W{1'b0}};
    end else if (clear) begin
      fine_last_ok <= 1'b0;
    end else if (fine_valid_s2) begin
      if (fine_train_s2) begin
        fine_last_ok <= 1'b0;
      end else if (fine_count_s2 != {SLOT_W{1'b0}}) begin
        fine_last_ok <= 1'b1;
        fine_last_x  <= fine_gather_x_s2[2*Z_W*fine_last_slot+:2*Z_W];
        fine_last_y  <= fine_gather_y_s2[2*Z_W*fine_last_slot+:2*Z_W];
      end
    end
  end

  wire [MAX_PILOTS*2*P_W-1:0] fine_prod_x;
  wire [MAX_PILOTS*2*P_W-1:0] fine_prod_y;

  generate
    for (i = 0; i < MAX_PILOTS; i = i + 1) begin : g_pair
      wire [2*Z_W-1:0] cur_x = fine_gather_x_s2[2*Z_W*i+:2*Z_W];
      wire [2*Z_W-1:0] cur_y = fine_gather_y_s2[2*Z_W*i+:2*Z_W];
      wire [2*Z_W-1:0] old_x = fine_prev_x[2*Z_W*i+:2*Z_W];
      wire [2*Z_W-1:0] old_y = fine_prev_y[2*Z_W*i+:2*Z_W];
      // unit-power pilots keep the products far from saturation
      /* verilator lint_off UNUSEDSIGNAL */
      wire sat_x;
      wire sat_y;
      /* verilator lint_on UNUSEDSIGNAL */

      kb_cmul #(
          .A_W  (Z_W),
          .B_W  (Z_W + 1),
          .P_W  (P_W),
          .SHIFT(P_SHIFT)
      ) u_pair_x (
          .clk (clk),
          .a_re(cur_x[0+:Z_W]),
          .a_im(cur_x[Z_W+:Z_W]),
          .b_re({old_x[Z_W-1], old_x[0+:Z_W]}),
          .b_im(-{old_x[2*Z_W-1], old_x[Z_W+:Z_W]}),
          .p_re(fine_prod_x[2*P_W*i+:P_W]),
          .p_im(fine_prod_x[2*P_W*i+P_W+:P_W]),
          .sat (sat_x)
      );

      kb_cmul #(
          .A_W  (Z_W),
          .B_W  (Z_W + 1),
          .P_W  (P_W),
          .SHIFT(P_SHIFT)
      ) u_pair_y (
          .clk (clk),
          .a_re(cur_y[0+:Z_W]),
          .a_im(cur_y[Z_W+:Z_W]),
          .b_re({old_y[Z_W-1], old_y[0+:Z_W]}),
          .b_im(-{old_y[2*Z_W-1], old_y[Z_W+:Z_W]}),
          .p_re(fine_prod_y[2*P_W*i+:P_W]),
          .p_im(fine_prod_y[2*P_W*i+P_W+:P_W]),
          .sat (sat_y)
      );
    end
  endgenerate

  // sum over pairs and polarizations, the inverted polarization with its sign turned
  localparam integer NTERM = 2 * MAX_PILOTS;
  reg signed [ERR_W-1:0] im_tree[0:NTERM-1];
  reg signed [ERR_W-1:0] re_tree[0:NTERM-1];
  reg signed [ERR_W-1:0] fine_sum_im;
  reg signed [ERR_W-1:0] fine_sum_re;
  reg [P_W-1:0] part_x;
  reg [P_W-1:0] part_y;
  integer half;

  always @* begin
    for (m = 0; m < MAX_PILOTS; m = m + 1) begin
      part_x = fine_pair_s4[m] ? fine_prod_x[2*P_W*m+:P_W] : {P_W{1'b0}};
      part_y = fine_pair_s4[m] ? fine_prod_y[2*P_W*m+:P_W] : {P_W{1'b0}};
      re_tree[2*m] = {{(ERR_W - P_W) {part_x[P_W-1]}}, part_x};
      re_tree[2*m+1] = {{(ERR_W - P_W) {part_y[P_W-1]}}, part_y};
      part_x = fine_pair_s4[m] ? fine_prod_x[2*P_W*m+P_W+:P_W] : {P_W{1'b0}};
      part_y = fine_pair_s4[m] ? fine_prod_y[2*P_W*m+P_W+:P_W] : {P_W{1'b0}};
      im_tree[2*m] = neg_x ? -{{(ERR_W - P_W) {part_x[P_W-1]}}, part_x} : {{(ERR_W - P_W) {part_x[P_W-1]}}, part_x};
      im_tree[2*m+1] = neg_y ? -{{(ERR_W - P_W) {part_y[P_W-1]}}, part_y} : {{(ERR_W - P_W) {part_y[P_W-1]}}, part_y};
    end
    for (half = NTERM / 2; half >= 1; half = half / 2) begin
      for (m = 0; m < half; m = m + 1) begin
        re_tree[m] = re_tree[2*m] + re_tree[2*m+1];
        im_tree[m] = im_tree[2*m] + im_tree[2*m+1];
      end
    end
    fine_sum_re = re_tree[0];
    fine_sum_im = im_tree[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_valid_s1 <= 1'b0;
      fine_valid_s2 <= 1'b0;
      fine_train_s1 <= 1'b0;
      fine_train_s2 <= 1'b0;
      fine_pair_s3 <= {MAX_PILOTS{1'b0}};
      fine_pair_s4 <= {MAX_PILOTS{1'b0}};
      err_valid <= 1'b0;
      err_im <= {ERR_W{1'b0}};
      err_re <= {ERR_W{1'b0}};
    end else begin
      fine_valid_s1 <= in_valid & ~clear;
      fine_valid_s2 <= fine_valid_s1 & ~clear;
      fine_train_s1 <= |in_train;
      fine_train_s2 <= fine_train_s1;
      fine_pair_s3 <= fine_pair;
      fine_pair_s4 <= fine_pair_s3;
      err_valid <= (|fine_pair_s4) & ~clear;
      err_im <= fine_sum_im;
      err_re <= fine_sum_re;
    end
  end

endmodule
