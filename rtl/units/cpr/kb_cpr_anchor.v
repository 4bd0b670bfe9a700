module kb_cpr_anchor #(
    parameter integer LANES = 32,
    parameter integer LOG2_LANES = 5,
    parameter integer SYM_W = 12,
    parameter integer POS_W = 16,
    parameter integer PH_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire in_valid,
    input wire [LANES*2*SYM_W-1:0] sym,
    input wire [LANES*2-1:0] ref_bits,
    input wire [LANES*2-1:0] tag,
    input wire [3:0] slip_m,
    input wire [15:0] pherr_bound,
    input wire [LANES/16-1:0] known_valid,
    input wire [LANES/16*LOG2_LANES-1:0] known_lane,
    input wire [LANES/16*POS_W-1:0] known_pos,
    input wire [LANES/16-1:0] up_valid,
    input wire [LANES/16*POS_W-1:0] up_pos,
    input wire [LANES/16-1:0] down_valid,
    input wire [LANES/16*POS_W-1:0] down_pos,
    output reg event_valid,
    output reg [POS_W-1:0] event_start,
    output reg [1:0] event_quadrant,
    output reg slip,
    output reg [3:0] pherr_num,
    output reg locked,
    output reg anchored
);

  `include "kb_enums.vh"

  localparam integer GROUPS = LANES / 16;
  localparam integer W_W = SYM_W + 2;
  localparam integer DEPTH = 9;
  localparam integer SUM_W = W_W + 4;
  localparam integer COUNT_W = 4;
  localparam integer LOCK_PILOTS = 16;
  localparam integer LOCK_SUM_W = PH_W + 6;
  localparam integer FLAG_DEPTH = 16;
  localparam integer CFG_W = 4 + 16;

  // place of a known symbol: its position and the slip starts on either side
  localparam integer PLACE_W = 3 * POS_W + 2;
  localparam integer UP_VALID = POS_W;
  localparam integer UP_POS = POS_W + 1;
  localparam integer DOWN_VALID = 2 * POS_W + 1;
  localparam integer DOWN_POS = 2 * POS_W + 2;

  // known symbol of each group
  reg [GROUPS-1:0] anchor_m1_valid;
  reg [GROUPS-1:0] anchor_m1_pilot;
  reg [2*SYM_W-1:0] anchor_m1_sym[0:GROUPS-1];
  reg [1:0] anchor_m1_ref[0:GROUPS-1];
  reg [PLACE_W-1:0] anchor_m1_place[0:GROUPS-1];
  reg anchor_m1_word;
  reg [CFG_W-1:0] anchor_m1_cfg;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_select
      wire [LOG2_LANES-1:0] lane = known_lane[g*LOG2_LANES+:LOG2_LANES];
      always @(posedge clk) begin
        anchor_m1_sym[g] <= sym[lane*2*SYM_W+:2*SYM_W];
        anchor_m1_ref[g] <= ref_bits[lane*2+:2];
        anchor_m1_pilot[g] <= tag[lane*2+:2] == TAG_PILOT;
        anchor_m1_place[g] <= {
          down_pos[g*POS_W+:POS_W],
          down_valid[g],
          up_pos[g*POS_W+:POS_W],
          up_valid[g],
          known_pos[g*POS_W+:POS_W]
        };
      end
    end
  endgenerate

  always @(posedge clk) begin
    anchor_m1_cfg <= {pherr_bound, slip_m};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_m1_valid <= {GROUPS{1'b0}};
      anchor_m1_word  <= 1'b0;
    end else begin
      anchor_m1_valid <= in_valid ? known_valid : {GROUPS{1'b0}};
      anchor_m1_word  <= in_valid;
    end
  end

  // error against the known value, scaled by sqrt(2)
  reg [GROUPS-1:0] anchor_m2_valid;
  reg [GROUPS-1:0] anchor_m2_pilot;
  reg signed [W_W-1:0] anchor_m2_re[0:GROUPS-1];
  reg signed [W_W-1:0] anchor_m2_im[0:GROUPS-1];
  reg [PLACE_W-1:0] anchor_m2_place[0:GROUPS-1];
  reg anchor_m2_word;
  reg [CFG_W-1:0] anchor_m2_cfg;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_error
      wire signed [W_W-1:0] zr = {{2{anchor_m1_sym[g][SYM_W-1]}}, anchor_m1_sym[g][SYM_W-1:0]};
      wire signed [W_W-1:0] zi = {
        {2{anchor_m1_sym[g][2*SYM_W-1]}}, anchor_m1_sym[g][2*SYM_W-1:SYM_W]
      };
      wire signed [W_W-1:0] cr = anchor_m1_ref[g][0] ? -zr : zr;
      wire signed [W_W-1:0] ci = anchor_m1_ref[g][0] ? -zi : zi;
      wire signed [W_W-1:0] dr = anchor_m1_ref[g][1] ? -zr : zr;
      wire signed [W_W-1:0] di = anchor_m1_ref[g][1] ? -zi : zi;
      always @(posedge clk) begin
        anchor_m2_re[g] <= cr + di;
        anchor_m2_im[g] <= ci - dr;
        anchor_m2_pilot[g] <= anchor_m1_pilot[g];
        anchor_m2_place[g] <= anchor_m1_place[g];
      end
    end
  endgenerate

  always @(posedge clk) begin
    anchor_m2_cfg <= anchor_m1_cfg;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_m2_valid <= {GROUPS{1'b0}};
      anchor_m2_word  <= 1'b0;
    end else begin
      anchor_m2_valid <= anchor_m1_valid;
      anchor_m2_word  <= anchor_m1_word;
    end
  end

  // quadrant of a vector, ties toward the lower quadrant number
  function [1:0] quad;
    input signed [SUM_W-1:0] re;
    input signed [SUM_W-1:0] im;
    reg [SUM_W-1:0] abs_re;
    reg [SUM_W-1:0] abs_im;
    begin
      abs_re = re[SUM_W-1] ? -re : re;
      abs_im = im[SUM_W-1] ? -im : im;
      if (!re[SUM_W-1] && abs_re >= abs_im) quad = 2'd0;
      else if (!im[SUM_W-1] && im != 0 && abs_im >= abs_re) quad = 2'd1;
      else if (im[SUM_W-1] && abs_im >= abs_re) quad = 2'd3;
      else quad = 2'd2;
    end
  endfunction

  // anchor rotation and history of known symbols, newest first
  reg [1:0] anchor_quadrant;
  reg [COUNT_W-1:0] anchor_count;
  reg signed [W_W-1:0] anchor_hist_re[0:DEPTH-1];
  reg signed [W_W-1:0] anchor_hist_im[0:DEPTH-1];
  reg [1:0] anchor_hist_quad[0:DEPTH-1];
  reg [PLACE_W-1:0] anchor_hist_place[0:DEPTH-1];
  reg [3:0] anchor_m3_slip_m;
  reg [15:0] anchor_m3_bound;
  wire anchor_event;
  wire [3:0] anchor_m2_slip_m = anchor_m2_cfg[3:0];

  wire signed [W_W-1:0] anchor_rot_re[0:GROUPS-1];
  wire signed [W_W-1:0] anchor_rot_im[0:GROUPS-1];
  wire [1:0] anchor_rot_quad[0:GROUPS-1];
  wire [COUNT_W-1:0] anchor_rank[0:GROUPS];

  assign anchor_rank[GROUPS] = {COUNT_W{1'b0}};

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_rotate
      wire signed [W_W-1:0] re = anchor_m2_re[g];
      wire signed [W_W-1:0] im = anchor_m2_im[g];
      assign anchor_rot_re[g] = (anchor_quadrant == 2'd0) ? re : (anchor_quadrant == 2'd1) ? im :
          (anchor_quadrant == 2'd2) ? -re : -im;
      assign anchor_rot_im[g] = (anchor_quadrant == 2'd0) ? im : (anchor_quadrant == 2'd1) ? -re :
          (anchor_quadrant == 2'd2) ? -im : re;
      assign anchor_rot_quad[g] = quad(
          {
            {(SUM_W - W_W) {anchor_rot_re[g][W_W-1]}}, anchor_rot_re[g]
          },
          {
            {(SUM_W - W_W) {anchor_rot_im[g][W_W-1]}}, anchor_rot_im[g]
          }
      );
      assign anchor_rank[g] = anchor_rank[g+1] + {{(COUNT_W - 1) {1'b0}}, anchor_m2_valid[g]};
    end
  endgenerate

  wire [COUNT_W-1:0] anchor_new = anchor_rank[0];

  genvar d;
  generate
    for (d = 0; d < DEPTH; d = d + 1) begin : g_hist
      reg signed [W_W-1:0] pick_re;
      reg signed [W_W-1:0] pick_im;
      reg [1:0] pick_quad;
      reg [PLACE_W-1:0] pick_place;
      integer n;

      // the newest entries take the first places and the rest move down
      always @(*) begin
        pick_re = {W_W{1'b0}};
        pick_im = {W_W{1'b0}};
        pick_quad = 2'd0;
        pick_place = {PLACE_W{1'b0}};
        for (n = 0; n < DEPTH; n = n + 1) begin
          if ({28'd0, anchor_new} <= d && n + {28'd0, anchor_new} == d) begin
            pick_re = anchor_hist_re[n];
            pick_im = anchor_hist_im[n];
            pick_quad = anchor_hist_quad[n];
            pick_place = anchor_hist_place[n];
          end
        end
        for (n = 0; n < GROUPS; n = n + 1) begin
          if (anchor_m2_valid[n] && anchor_rank[n+1] == d) begin
            pick_re = anchor_rot_re[n];
            pick_im = anchor_rot_im[n];
            pick_quad = anchor_rot_quad[n];
            pick_place = anchor_m2_place[n];
          end
        end
      end

      always @(posedge clk) begin
        anchor_hist_re[d] <= pick_re;
        anchor_hist_im[d] <= pick_im;
        anchor_hist_quad[d] <= pick_quad;
        anchor_hist_place[d] <= pick_place;
      end
    end
  endgenerate

  wire [COUNT_W:0] anchor_count_sum = {1'b0, anchor_count} + {1'b0, anchor_new};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_count <= {COUNT_W{1'b0}};
    end else if (!enable || anchor_event) begin
      anchor_count <= {COUNT_W{1'b0}};
    end else if (anchor_count_sum > DEPTH[COUNT_W:0]) begin
      anchor_count <= DEPTH[COUNT_W-1:0];
    end else begin
      anchor_count <= anchor_count_sum[COUNT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (anchor_m2_word) begin
      anchor_m3_slip_m <= (anchor_m2_slip_m == 4'd0) ? 4'd1 : (anchor_m2_slip_m > 4'd8) ? 4'd8 :
          anchor_m2_slip_m;
      anchor_m3_bound <= anchor_m2_cfg[4+:16];
    end
  end

  // mean error over the last slip_m known symbols and where a slip would start
  reg signed [SUM_W-1:0] anchor_m4_re;
  reg signed [SUM_W-1:0] anchor_m4_im;
  reg anchor_m4_valid;
  reg [POS_W-1:0] anchor_m4_start[1:3];

  reg signed [SUM_W-1:0] anchor_sum_re;
  reg signed [SUM_W-1:0] anchor_sum_im;
  reg [POS_W-1:0] anchor_start[1:3];
  integer e;
  integer q;

  always @(*) begin
    anchor_sum_re = {SUM_W{1'b0}};
    anchor_sum_im = {SUM_W{1'b0}};
    for (e = 0; e < DEPTH - 1; e = e + 1) begin
      if (e < anchor_m3_slip_m) begin
        anchor_sum_re = anchor_sum_re + {{(SUM_W - W_W) {anchor_hist_re[e][W_W-1]}}, anchor_hist_re[e]};
        anchor_sum_im = anchor_sum_im + {{(SUM_W - W_W) {anchor_hist_im[e][W_W-1]}}, anchor_hist_im[e]};
      end
    end
    for (q = 1; q < 4; q = q + 1) begin
      anchor_start[q] = anchor_hist_place[0][POS_W-1:0];
      for (e = 0; e < DEPTH - 1; e = e + 1) begin
        if (e < anchor_m3_slip_m && anchor_hist_quad[e] == q[1:0]) begin
          if (q == 1 && anchor_hist_place[e][DOWN_VALID]) begin
            anchor_start[q] = anchor_hist_place[e][DOWN_POS+:POS_W];
          end else if (q == 3 && anchor_hist_place[e][UP_VALID]) begin
            anchor_start[q] = anchor_hist_place[e][UP_POS+:POS_W];
          end else begin
            anchor_start[q] = anchor_hist_place[e][POS_W-1:0];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    anchor_m4_re <= anchor_sum_re;
    anchor_m4_im <= anchor_sum_im;
    anchor_m4_start[1] <= anchor_start[1];
    anchor_m4_start[2] <= anchor_start[2];
    anchor_m4_start[3] <= anchor_start[3];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_m4_valid <= 1'b0;
    end else begin
      anchor_m4_valid <= enable & ~anchor_event & ({1'b0, anchor_count} >= {1'b0, anchor_m3_slip_m});
    end
  end

  // decision
  wire [1:0] anchor_k = quad(anchor_m4_re, anchor_m4_im);
  assign anchor_event = anchor_m4_valid & (anchor_k != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_quadrant <= 2'd0;
      anchored <= 1'b0;
      event_valid <= 1'b0;
      event_start <= {POS_W{1'b0}};
      event_quadrant <= 2'd0;
      slip <= 1'b0;
    end else if (!enable) begin
      anchor_quadrant <= 2'd0;
      anchored <= 1'b0;
      event_valid <= 1'b0;
      slip <= 1'b0;
    end else begin
      event_valid <= anchor_event;
      slip <= anchor_event & anchored;
      if (anchor_m4_valid) begin
        anchored <= 1'b1;
      end
      if (anchor_event) begin
        anchor_quadrant <= anchor_quadrant + anchor_k;
        event_start <= anchor_m4_start[anchor_k];
        event_quadrant <= anchor_k;
      end
    end
  end

  // phase error of each known symbol
  // every group shares the first group's valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUPS-1:0] anchor_err_valid_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PH_W-1:0] anchor_err_angle[0:GROUPS-1];

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_angle
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W_W-1:0] mag;
      wire [W_W-1:0] rest;
      /* verilator lint_on UNUSEDSIGNAL */
      kb_cordic #(
          .W(W_W),
          .PW(PH_W),
          .VECTORING(1)
      ) u_cordic (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(anchor_m2_word),
          .x_in(anchor_rot_re[g]),
          .y_in(anchor_rot_im[g]),
          .z_in({PH_W{1'b0}}),
          .out_valid(anchor_err_valid_out[g]),
          .x_out(mag),
          .y_out(rest),
          .z_out(anchor_err_angle[g])
      );
    end
  endgenerate

  // per-word flags that travel beside the angles
  reg [2*GROUPS-1:0] anchor_flag_mem[0:FLAG_DEPTH-1];
  reg [3:0] anchor_flag_wr;
  reg [3:0] anchor_flag_rd;
  wire [GROUPS-1:0] anchor_keep = (enable & ~anchor_event) ? anchor_m2_valid : {GROUPS{1'b0}};

  always @(posedge clk) begin
    if (anchor_m2_word) begin
      anchor_flag_mem[anchor_flag_wr] <= {anchor_m2_pilot, anchor_keep};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_flag_wr <= 4'd0;
      anchor_flag_rd <= 4'd0;
    end else begin
      if (anchor_m2_word) begin
        anchor_flag_wr <= anchor_flag_wr + 1'b1;
      end
      if (anchor_err_valid_out[0]) begin
        anchor_flag_rd <= anchor_flag_rd + 1'b1;
      end
    end
  end

  wire [2*GROUPS-1:0] anchor_flags = anchor_flag_mem[anchor_flag_rd];
  wire [GROUPS-1:0] anchor_err_known = anchor_err_valid_out[0] ? anchor_flags[GROUPS-1:0] : {GROUPS{1'b0}};
  wire [GROUPS-1:0] anchor_err_pilot = anchor_flags[2*GROUPS-1:GROUPS];

  // error magnitudes, bound check and lock blocks
  reg [PH_W:0] anchor_abs_sum;
  reg [COUNT_W:0] anchor_abs_count;
  reg [3:0] anchor_over;
  integer a;

  always @(*) begin
    anchor_abs_sum = {(PH_W + 1) {1'b0}};
    anchor_abs_count = {(COUNT_W + 1) {1'b0}};
    anchor_over = 4'd0;
    for (a = 0; a < GROUPS; a = a + 1) begin
      if (anchor_err_known[a]) begin
        anchor_abs_sum = anchor_abs_sum + (anchor_err_angle[a][PH_W-1] ? {1'b0, -anchor_err_angle[a]} :
            {1'b0, anchor_err_angle[a]});
        anchor_abs_count = anchor_abs_count + 1'b1;
        if (anchor_err_pilot[a] && (anchor_err_angle[a][PH_W-1] ? -anchor_err_angle[a] : anchor_err_angle[a]) >
            anchor_m3_bound) begin
          anchor_over = anchor_over + 4'd1;
        end
      end
    end
  end

  reg [LOCK_SUM_W-1:0] anchor_lock_sum;
  reg [COUNT_W+1:0] anchor_lock_count;
  reg [LOCK_SUM_W-1:0] anchor_block_sum;
  reg [COUNT_W+1:0] anchor_block_count;
  reg anchor_block_done;
  wire [LOCK_SUM_W-1:0] anchor_lock_next = anchor_lock_sum + {{(LOCK_SUM_W - PH_W - 1) {1'b0}}, anchor_abs_sum};
  wire [COUNT_W+1:0] anchor_count_next = anchor_lock_count + {1'b0, anchor_abs_count};
  wire [LOCK_SUM_W-1:0] anchor_block_limit = anchor_block_count * anchor_m3_bound;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_lock_sum <= {LOCK_SUM_W{1'b0}};
      anchor_lock_count <= {(COUNT_W + 2) {1'b0}};
      anchor_block_sum <= {LOCK_SUM_W{1'b0}};
      anchor_block_count <= {(COUNT_W + 2) {1'b0}};
      anchor_block_done <= 1'b0;
      locked <= 1'b0;
      pherr_num <= 4'd0;
    end else if (!enable) begin
      anchor_lock_sum <= {LOCK_SUM_W{1'b0}};
      anchor_lock_count <= {(COUNT_W + 2) {1'b0}};
      anchor_block_done <= 1'b0;
      locked <= 1'b0;
      pherr_num <= 4'd0;
    end else begin
      pherr_num <= anchor_over;
      anchor_block_done <= anchor_count_next >= LOCK_PILOTS[COUNT_W+1:0];
      if (anchor_count_next >= LOCK_PILOTS[COUNT_W+1:0]) begin
        anchor_block_sum <= anchor_lock_next;
        anchor_block_count <= anchor_count_next;
        anchor_lock_sum <= {LOCK_SUM_W{1'b0}};
        anchor_lock_count <= {(COUNT_W + 2) {1'b0}};
      end else begin
        anchor_lock_sum   <= anchor_lock_next;
        anchor_lock_count <= anchor_count_next;
      end
      if (anchor_block_done) begin
        locked <= anchored & (anchor_block_sum <= anchor_block_limit);
      end
    end
  end

endmodule
