module kb_cpr #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,
    input wire seq_cpr_en,
    input wire [1:0] cfg_format,
    input wire [5:0] cfg_angles,
    input wire [5:0] cfg_bps_win,
    input wire [3:0] cfg_slip_m,
    input wire [15:0] cfg_pherr_bound,
    input wire fr_valid,
    input wire fr_sof,
    input wire fr_epoch,
    input wire [SYMS_PER_CLK*2*12-1:0] fr_x,
    input wire [SYMS_PER_CLK*2*12-1:0] fr_y,
    input wire [SYMS_PER_CLK*2-1:0] fr_tag,
    input wire [SYMS_PER_CLK*2-1:0] fr_ref_x,
    input wire [SYMS_PER_CLK*2-1:0] fr_ref_y,
    input wire [SYMS_PER_CLK*16-1:0] fr_nco_x,
    input wire [SYMS_PER_CLK*16-1:0] fr_nco_y,
    output wire cpr_valid,
    output wire cpr_sof,
    output wire cpr_epoch,
    output wire [SYMS_PER_CLK*2*12-1:0] cpr_x,
    output wire [SYMS_PER_CLK*2*12-1:0] cpr_y,
    output wire [SYMS_PER_CLK*2-1:0] cpr_tag,
    output wire [SYMS_PER_CLK*2-1:0] cpr_ref_x,
    output wire [SYMS_PER_CLK*2-1:0] cpr_ref_y,
    output wire cpr_dd_valid,
    output wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_x,
    output wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_y,
    output wire cpr_lock,
    output wire cpr_slip_x,
    output wire cpr_slip_y,
    output wire [4:0] cpr_pherr_num
);

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"

  localparam integer ANGLE_W = 6;
  localparam integer WIN_W = 6;
  localparam integer BPS_C_W = 9;
  localparam integer OUT_C_W = 12;
  localparam integer ROT_W = 10;
  localparam integer SCORE_W = 11;
  localparam integer SUM_W = 16;
  localparam integer POS_W = 16;
  localparam integer WORD_W = POS_W - LOG2_S;
  localparam integer GROUPS = S / 16;
  localparam integer SYMS_W = S * 2 * SYM_W;

  // front pipeline depth, which stalls with fr_valid
  localparam integer PREFIX_STAGES = (LOG2_S + 2) / 3;
  localparam integer WINDOW_STAGE = 9 + PREFIX_STAGES;
  localparam integer WIN_SELECT_STAGE = 7 + PREFIX_STAGES;
  localparam integer SLOT_STAGE = 12 + PREFIX_STAGES;
  localparam integer FRONT = SLOT_STAGE;

  // per-word fields: valid, sof, epoch, format, angles, window, slip_m, bound
  localparam integer CFG_W = 2 + ANGLE_W + WIN_W + 4 + 16;
  localparam integer WORD_INFO_W = 3 + CFG_W;
  localparam integer LANE_W = 4 * SYM_W + 3 * 2 + 2 * PH_W + 1;

  wire cpr_advance = fr_valid;

  // configuration latched on a new epoch
  reg cpr_cfg_seen;
  reg cpr_cfg_epoch;
  reg [CFG_W-1:0] cpr_cfg_q;
  wire [CFG_W-1:0] cpr_cfg_in = {cfg_pherr_bound, cfg_slip_m, cfg_bps_win, cfg_angles, cfg_format};
  wire cpr_cfg_change = fr_valid & (~cpr_cfg_seen | (fr_epoch != cpr_cfg_epoch));
  wire [CFG_W-1:0] cpr_cfg_now = cpr_cfg_change ? cpr_cfg_in : cpr_cfg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_cfg_seen <= 1'b0;
      cpr_cfg_epoch <= 1'b0;
      cpr_cfg_q <= {CFG_W{1'b0}};
    end else if (cpr_cfg_change) begin
      cpr_cfg_seen <= 1'b1;
      cpr_cfg_epoch <= fr_epoch;
      cpr_cfg_q <= cpr_cfg_in;
    end
  end

  // known symbols: pilots and every 16th training symbol
  wire [S-1:0] cpr_known_in;
  wire [S*LANE_W-1:0] cpr_lane_in;

  genvar i;
  generate
    for (i = 0; i < S; i = i + 1) begin : g_lane_in
      wire [TAG_W-1:0] tag = fr_tag[i*TAG_W+:TAG_W];
      assign cpr_known_in[i] = (tag == TAG_PILOT) | ((tag == TAG_TRAIN) & (i % 16 == 0));
      assign cpr_lane_in[i*LANE_W+:LANE_W] = {
        cpr_known_in[i],
        fr_nco_y[i*PH_W+:PH_W],
        fr_nco_x[i*PH_W+:PH_W],
        fr_ref_y[i*REF_W+:REF_W],
        fr_ref_x[i*REF_W+:REF_W],
        tag,
        fr_y[i*2*SYM_W+:2*SYM_W],
        fr_x[i*2*SYM_W+:2*SYM_W]
      };
    end
  endgenerate

  // word and lane delay lines through the front
  wire [WORD_INFO_W-1:0] cpr_word_in = {cpr_cfg_now, fr_epoch, fr_sof, fr_valid};

  genvar k;
  generate
    for (k = 1; k <= FRONT; k = k + 1) begin : g_front
      reg  [WORD_INFO_W-1:0] word_q;
      wire [WORD_INFO_W-1:0] word_d;
      if (k == 1) begin : g_first
        assign word_d = cpr_word_in;
      end else begin : g_later
        assign word_d = g_front[k-1].word_q;
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_q <= {WORD_INFO_W{1'b0}};
        end else if (cpr_advance) begin
          word_q <= word_d;
        end
      end
    end
  endgenerate

  // the search reads the symbols and tags of the first stage alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [S*LANE_W-1:0] cpr_first_lanes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [S*LANE_W-1:0] cpr_slot_lanes;

  generate
    for (i = 0; i < S; i = i + 1) begin : g_lane_delay
      kb_cpr_delay #(
          .WIDTH (LANE_W),
          .STAGES(FRONT)
      ) u_delay (
          .clk(clk),
          .advance(cpr_advance),
          .din(cpr_lane_in[i*LANE_W+:LANE_W]),
          .first(cpr_first_lanes[i*LANE_W+:LANE_W]),
          .last(cpr_slot_lanes[i*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // each stage uses a few of the per-word fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_INFO_W-1:0] cpr_first_word = g_front[1].word_q;
  wire [WORD_INFO_W-1:0] cpr_window_word = g_front[WINDOW_STAGE].word_q;
  wire [WORD_INFO_W-1:0] cpr_select_word = g_front[WIN_SELECT_STAGE].word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [S-1:0] cpr_first_known;

  generate
    for (i = 0; i < S; i = i + 1) begin : g_first_known
      assign cpr_first_known[i] = cpr_first_lanes[i*LANE_W+4*SYM_W+:TAG_W] != TAG_PAYLOAD;
    end
  endgenerate

  localparam integer FORMAT_LSB = 3;
  localparam integer ANGLES_LSB = 5;
  localparam integer WINDOW_LSB = ANGLES_LSB + ANGLE_W;
  localparam integer SLIP_M_LSB = WINDOW_LSB + WIN_W;
  localparam integer BOUND_LSB = SLIP_M_LSB + 4;

  // test angles for the word entering the search
  wire [15*BPS_C_W-1:0] cpr_bps_cos;
  wire [15*BPS_C_W-1:0] cpr_bps_sin;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32*OUT_C_W-1:0] cpr_first_cos;
  wire [32*OUT_C_W-1:0] cpr_first_sin;
  wire [32*PH_W-1:0] cpr_first_phase;
  wire [15*BPS_C_W-1:0] cpr_last_bps_cos;
  wire [15*BPS_C_W-1:0] cpr_last_bps_sin;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_cpr_angles #(
      .ANGLE_W(ANGLE_W),
      .BPS_C_W(BPS_C_W),
      .OUT_C_W(OUT_C_W),
      .PH_W(PH_W)
  ) u_angles_search (
      .angles (cpr_first_word[ANGLES_LSB+:ANGLE_W]),
      .bps_cos(cpr_bps_cos),
      .bps_sin(cpr_bps_sin),
      .out_cos(cpr_first_cos),
      .out_sin(cpr_first_sin),
      .phase  (cpr_first_phase)
  );

  // phase search per polarization
  wire [S*5-1:0] cpr_slot_x;
  wire [S*5-1:0] cpr_slot_y;
  wire [ANGLE_W-1:0] cpr_active_b = cpr_window_word[ANGLES_LSB+:ANGLE_W];
  wire [31:0] cpr_active;

  generate
    for (k = 0; k < 32; k = k + 1) begin : g_active
      if (k == 0) begin : g_edge
        assign cpr_active[k] = 1'b1;
      end else if (k == 16) begin : g_zero
        assign cpr_active[k] = ~cpr_active_b[0];
      end else if (k < 16) begin : g_neg
        assign cpr_active[k] = (16 - k) <= ((cpr_active_b - 1'b1) >> 1);
      end else begin : g_pos
        assign cpr_active[k] = (k - 16) <= ((cpr_active_b - 1'b1) >> 1);
      end
    end
  endgenerate

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pol
      wire [S*5-1:0] slot;

      wire [SYMS_W-1:0] sym;
      for (i = 0; i < S; i = i + 1) begin : g_sym
        assign sym[i*2*SYM_W+:2*SYM_W] = cpr_first_lanes[i*LANE_W+p*2*SYM_W+:2*SYM_W];
      end

      kb_cpr_search #(
          .LANES(S),
          .LOG2_LANES(LOG2_S),
          .SYM_W(SYM_W),
          .BPS_C_W(BPS_C_W),
          .ROT_W(ROT_W),
          .SCORE_W(SCORE_W),
          .SUM_W(SUM_W),
          .WIN_W(WIN_W)
      ) u_search (
          .clk(clk),
          .rst_n(rst_n),
          .advance(cpr_advance),
          .sym(sym),
          .known(cpr_first_known),
          .format(cpr_first_word[FORMAT_LSB+:2]),
          .bps_cos(cpr_bps_cos),
          .bps_sin(cpr_bps_sin),
          .win(cpr_select_word[WINDOW_LSB+:WIN_W]),
          .active(cpr_active),
          .slot(slot)
      );

      if (p == 0) begin : g_x
        assign cpr_slot_x = slot;
      end else begin : g_y
        assign cpr_slot_y = slot;
      end
    end
  endgenerate

  // unwrap and output coefficients
  wire [WORD_INFO_W-1:0] cpr_slot_word = g_front[SLOT_STAGE].word_q;
  wire [32*OUT_C_W-1:0] cpr_out_cos;
  wire [32*OUT_C_W-1:0] cpr_out_sin;
  wire [32*PH_W-1:0] cpr_out_phase;
  wire [S-1:0] cpr_slot_known;

  kb_cpr_angles #(
      .ANGLE_W(ANGLE_W),
      .BPS_C_W(BPS_C_W),
      .OUT_C_W(OUT_C_W),
      .PH_W(PH_W)
  ) u_angles_out (
      .angles (cpr_slot_word[ANGLES_LSB+:ANGLE_W]),
      .bps_cos(cpr_last_bps_cos),
      .bps_sin(cpr_last_bps_sin),
      .out_cos(cpr_out_cos),
      .out_sin(cpr_out_sin),
      .phase  (cpr_out_phase)
  );

  generate
    for (i = 0; i < S; i = i + 1) begin : g_slot_known
      assign cpr_slot_known[i] = cpr_slot_lanes[i*LANE_W+LANE_W-1];
    end
  endgenerate

  wire [2*S-1:0] cpr_u_quad_x;
  wire [2*S-1:0] cpr_u_quad_y;
  wire [GROUPS-1:0] cpr_u_known_valid_x;
  wire [GROUPS*LOG2_S-1:0] cpr_u_known_lane_x;
  wire [GROUPS*POS_W-1:0] cpr_u_known_pos_x;
  wire [GROUPS-1:0] cpr_u_up_valid_x;
  wire [GROUPS*POS_W-1:0] cpr_u_up_pos_x;
  wire [GROUPS-1:0] cpr_u_down_valid_x;
  wire [GROUPS*POS_W-1:0] cpr_u_down_pos_x;
  wire [GROUPS-1:0] cpr_u_known_valid_y;
  wire [GROUPS*LOG2_S-1:0] cpr_u_known_lane_y;
  wire [GROUPS*POS_W-1:0] cpr_u_known_pos_y;
  wire [GROUPS-1:0] cpr_u_up_valid_y;
  wire [GROUPS*POS_W-1:0] cpr_u_up_pos_y;
  wire [GROUPS-1:0] cpr_u_down_valid_y;
  wire [GROUPS*POS_W-1:0] cpr_u_down_pos_y;
  wire [WORD_W-1:0] cpr_u_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] cpr_u_word_y;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_cpr_unwrap #(
      .LANES(S),
      .LOG2_LANES(LOG2_S),
      .POS_W(POS_W),
      .ANGLE_W(ANGLE_W)
  ) u_unwrap_x (
      .clk(clk),
      .rst_n(rst_n),
      .advance(cpr_advance),
      .in_valid(cpr_slot_word[0]),
      .enable(seq_cpr_en),
      .angles(cpr_slot_word[ANGLES_LSB+:ANGLE_W]),
      .slot(cpr_slot_x),
      .known(cpr_slot_known),
      .word_index(cpr_u_word),
      .quadrant(cpr_u_quad_x),
      .known_valid(cpr_u_known_valid_x),
      .known_lane(cpr_u_known_lane_x),
      .known_pos(cpr_u_known_pos_x),
      .up_valid(cpr_u_up_valid_x),
      .up_pos(cpr_u_up_pos_x),
      .down_valid(cpr_u_down_valid_x),
      .down_pos(cpr_u_down_pos_x)
  );

  kb_cpr_unwrap #(
      .LANES(S),
      .LOG2_LANES(LOG2_S),
      .POS_W(POS_W),
      .ANGLE_W(ANGLE_W)
  ) u_unwrap_y (
      .clk(clk),
      .rst_n(rst_n),
      .advance(cpr_advance),
      .in_valid(cpr_slot_word[0]),
      .enable(seq_cpr_en),
      .angles(cpr_slot_word[ANGLES_LSB+:ANGLE_W]),
      .slot(cpr_slot_y),
      .known(cpr_slot_known),
      .word_index(cpr_u_word_y),
      .quadrant(cpr_u_quad_y),
      .known_valid(cpr_u_known_valid_y),
      .known_lane(cpr_u_known_lane_y),
      .known_pos(cpr_u_known_pos_y),
      .up_valid(cpr_u_up_valid_y),
      .up_pos(cpr_u_up_pos_y),
      .down_valid(cpr_u_down_valid_y),
      .down_pos(cpr_u_down_pos_y)
  );

  // winning coefficients and the phase to put back
  reg [S*LANE_W-1:0] cpr_u_lanes;
  reg [WORD_INFO_W-1:0] cpr_u_info;
  wire [S*2*OUT_C_W-1:0] cpr_u_coef_x;
  wire [S*2*OUT_C_W-1:0] cpr_u_coef_y;
  wire [S*PH_W-1:0] cpr_u_phase_x;
  wire [S*PH_W-1:0] cpr_u_phase_y;
  wire [S*PH_W-1:0] cpr_slot_nco_x;
  wire [S*PH_W-1:0] cpr_slot_nco_y;

  generate
    for (i = 0; i < S; i = i + 1) begin : g_nco
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LANE_W-1:0] lane = cpr_slot_lanes[i*LANE_W+:LANE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign cpr_slot_nco_x[i*PH_W+:PH_W] = lane[4*SYM_W+6+:PH_W];
      assign cpr_slot_nco_y[i*PH_W+:PH_W] = lane[4*SYM_W+6+PH_W+:PH_W];
    end
  endgenerate

  kb_cpr_coef #(
      .LANES  (S),
      .OUT_C_W(OUT_C_W),
      .PH_W   (PH_W)
  ) u_coef (
      .clk(clk),
      .advance(cpr_advance),
      .out_cos(cpr_out_cos),
      .out_sin(cpr_out_sin),
      .out_phase(cpr_out_phase),
      .slot_x(cpr_slot_x),
      .slot_y(cpr_slot_y),
      .nco_x(cpr_slot_nco_x),
      .nco_y(cpr_slot_nco_y),
      .coef_x(cpr_u_coef_x),
      .coef_y(cpr_u_coef_y),
      .phase_x(cpr_u_phase_x),
      .phase_y(cpr_u_phase_y)
  );

  always @(posedge clk) begin
    if (cpr_advance) begin
      cpr_u_lanes <= cpr_slot_lanes;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_u_info <= {WORD_INFO_W{1'b0}};
    end else if (cpr_advance) begin
      cpr_u_info <= cpr_slot_word;
    end
  end

  // from here on the pipeline runs every clock
  wire cpr_b0_valid = cpr_advance & cpr_u_info[0];
  reg [2:0] cpr_b_valid;
  reg [WORD_INFO_W-1:0] cpr_b1_info;
  reg [WORD_INFO_W-1:0] cpr_b2_info;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORD_INFO_W-1:0] cpr_b3_info;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [S*LANE_W-1:0] cpr_b1_lanes;
  reg [S*LANE_W-1:0] cpr_b2_lanes;
  reg [S*LANE_W-1:0] cpr_b3_lanes;
  reg [2*S-1:0] cpr_b1_quad_x;
  reg [2*S-1:0] cpr_b1_quad_y;
  reg [2*S-1:0] cpr_b2_quad_x;
  reg [2*S-1:0] cpr_b2_quad_y;
  reg [WORD_W-1:0] cpr_b1_word;
  reg [WORD_W-1:0] cpr_b2_word;
  reg [WORD_W-1:0] cpr_b3_word;
  localparam integer GROUP_INFO_W = 2 * (3 + LOG2_S + 3 * POS_W);
  wire [GROUPS*GROUP_INFO_W-1:0] cpr_u_groups;
  reg  [GROUPS*GROUP_INFO_W-1:0] cpr_b1_groups;
  reg  [GROUPS*GROUP_INFO_W-1:0] cpr_b2_groups;
  reg  [GROUPS*GROUP_INFO_W-1:0] cpr_b3_groups;

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_group_info
      assign cpr_u_groups[k*GROUP_INFO_W+:GROUP_INFO_W] = {
        cpr_u_known_valid_y[k],
        cpr_u_known_lane_y[k*LOG2_S+:LOG2_S],
        cpr_u_known_pos_y[k*POS_W+:POS_W],
        cpr_u_up_valid_y[k],
        cpr_u_up_pos_y[k*POS_W+:POS_W],
        cpr_u_down_valid_y[k],
        cpr_u_down_pos_y[k*POS_W+:POS_W],
        cpr_u_known_valid_x[k],
        cpr_u_known_lane_x[k*LOG2_S+:LOG2_S],
        cpr_u_known_pos_x[k*POS_W+:POS_W],
        cpr_u_up_valid_x[k],
        cpr_u_up_pos_x[k*POS_W+:POS_W],
        cpr_u_down_valid_x[k],
        cpr_u_down_pos_x[k*POS_W+:POS_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    cpr_b1_info   <= cpr_u_info;
    cpr_b2_info   <= cpr_b1_info;
    cpr_b3_info   <= cpr_b2_info;
    cpr_b1_lanes  <= cpr_u_lanes;
    cpr_b2_lanes  <= cpr_b1_lanes;
    cpr_b3_lanes  <= cpr_b2_lanes;
    cpr_b1_quad_x <= cpr_u_quad_x;
    cpr_b1_quad_y <= cpr_u_quad_y;
    cpr_b2_quad_x <= cpr_b1_quad_x;
    cpr_b2_quad_y <= cpr_b1_quad_y;
    cpr_b1_word   <= cpr_u_word;
    cpr_b2_word   <= cpr_b1_word;
    cpr_b3_word   <= cpr_b2_word;
    cpr_b1_groups <= cpr_u_groups;
    cpr_b2_groups <= cpr_b1_groups;
    cpr_b3_groups <= cpr_b2_groups;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_b_valid <= 3'd0;
    end else begin
      cpr_b_valid <= {cpr_b_valid[1:0], cpr_b0_valid};
    end
  end

  // derotation and the decision tap
  wire [SYMS_W-1:0] cpr_b3_x;
  wire [SYMS_W-1:0] cpr_b3_y;
  wire [SYMS_W-1:0] cpr_u_sym_x;
  wire [SYMS_W-1:0] cpr_u_sym_y;
  wire [S-1:0] cpr_b2_known;
  /* verilator lint_off UNUSEDSIGNAL */
  wire cpr_dd_valid_y;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (i = 0; i < S; i = i + 1) begin : g_derotate_in
      assign cpr_u_sym_x[i*2*SYM_W+:2*SYM_W] = cpr_u_lanes[i*LANE_W+:2*SYM_W];
      assign cpr_u_sym_y[i*2*SYM_W+:2*SYM_W] = cpr_u_lanes[i*LANE_W+2*SYM_W+:2*SYM_W];
      assign cpr_b2_known[i] = cpr_b2_lanes[i*LANE_W+4*SYM_W+:TAG_W] != TAG_PAYLOAD;
    end
  endgenerate

  kb_cpr_derotate #(
      .LANES(S),
      .SYM_W(SYM_W),
      .OUT_C_W(OUT_C_W),
      .PH_W(PH_W)
  ) u_derotate_x (
      .clk(clk),
      .rst_n(rst_n),
      .sym(cpr_u_sym_x),
      .coef(cpr_u_coef_x),
      .quadrant(cpr_b2_quad_x),
      .phase(cpr_u_phase_x),
      .known(cpr_b2_known),
      .format(cpr_b2_info[FORMAT_LSB+:2]),
      .dd_in_valid(cpr_b_valid[1]),
      .derotated(cpr_b3_x),
      .dd_valid(cpr_dd_valid),
      .dd(cpr_dd_x)
  );

  kb_cpr_derotate #(
      .LANES(S),
      .SYM_W(SYM_W),
      .OUT_C_W(OUT_C_W),
      .PH_W(PH_W)
  ) u_derotate_y (
      .clk(clk),
      .rst_n(rst_n),
      .sym(cpr_u_sym_y),
      .coef(cpr_u_coef_y),
      .quadrant(cpr_b2_quad_y),
      .phase(cpr_u_phase_y),
      .known(cpr_b2_known),
      .format(cpr_b2_info[FORMAT_LSB+:2]),
      .dd_in_valid(cpr_b_valid[1]),
      .derotated(cpr_b3_y),
      .dd_valid(cpr_dd_valid_y),
      .dd(cpr_dd_y)
  );

  // pilot anchoring and slip detection per polarization
  wire [S*2-1:0] cpr_b3_tag;
  wire [S*2-1:0] cpr_b3_ref_x;
  wire [S*2-1:0] cpr_b3_ref_y;
  wire [S*6-1:0] cpr_b3_side;

  generate
    for (i = 0; i < S; i = i + 1) begin : g_side
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LANE_W-1:0] lane = cpr_b3_lanes[i*LANE_W+:LANE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign cpr_b3_tag[2*i+:2]   = lane[4*SYM_W+:2];
      assign cpr_b3_ref_x[2*i+:2] = lane[4*SYM_W+2+:2];
      assign cpr_b3_ref_y[2*i+:2] = lane[4*SYM_W+4+:2];
      assign cpr_b3_side[6*i+:6]  = lane[4*SYM_W+:6];
    end
  endgenerate

  wire cpr_event_x_valid;
  wire [POS_W-1:0] cpr_event_x_start;
  wire [1:0] cpr_event_x_quadrant;
  wire cpr_event_y_valid;
  wire [POS_W-1:0] cpr_event_y_start;
  wire [1:0] cpr_event_y_quadrant;
  wire [3:0] cpr_pherr_x;
  wire [3:0] cpr_pherr_y;
  wire cpr_locked_x;
  wire cpr_locked_y;
  wire cpr_anchored_x;
  wire cpr_anchored_y;
  wire [3:0] cpr_b3_slip_m = cpr_b3_info[SLIP_M_LSB+:4];
  wire [15:0] cpr_b3_bound = cpr_b3_info[BOUND_LSB+:16];

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_anchor
      wire [GROUPS-1:0] known_valid;
      wire [GROUPS*LOG2_S-1:0] known_lane;
      wire [GROUPS*POS_W-1:0] known_pos;
      wire [GROUPS-1:0] up_valid;
      wire [GROUPS*POS_W-1:0] up_pos;
      wire [GROUPS-1:0] down_valid;
      wire [GROUPS*POS_W-1:0] down_pos;
      wire event_valid;
      wire [POS_W-1:0] event_start;
      wire [1:0] event_quadrant;
      wire slip;
      wire [3:0] pherr;
      wire locked;
      wire anchored;

      for (k = 0; k < GROUPS; k = k + 1) begin : g_unpack
        wire [GROUP_INFO_W/2-1:0] one = cpr_b3_groups[k*GROUP_INFO_W+p*GROUP_INFO_W/2+:GROUP_INFO_W/2];
        assign down_pos[k*POS_W+:POS_W] = one[0+:POS_W];
        assign down_valid[k] = one[POS_W];
        assign up_pos[k*POS_W+:POS_W] = one[POS_W+1+:POS_W];
        assign up_valid[k] = one[2*POS_W+1];
        assign known_pos[k*POS_W+:POS_W] = one[2*POS_W+2+:POS_W];
        assign known_lane[k*LOG2_S+:LOG2_S] = one[3*POS_W+2+:LOG2_S];
        assign known_valid[k] = one[3*POS_W+2+LOG2_S];
      end

      kb_cpr_anchor #(
          .LANES(S),
          .LOG2_LANES(LOG2_S),
          .SYM_W(SYM_W),
          .POS_W(POS_W),
          .PH_W(PH_W)
      ) u_anchor (
          .clk(clk),
          .rst_n(rst_n),
          .enable(seq_cpr_en),
          .in_valid(cpr_b_valid[2]),
          .sym((p == 0) ? cpr_b3_x : cpr_b3_y),
          .ref_bits((p == 0) ? cpr_b3_ref_x : cpr_b3_ref_y),
          .tag(cpr_b3_tag),
          .slip_m(cpr_b3_slip_m),
          .pherr_bound(cpr_b3_bound),
          .known_valid(known_valid),
          .known_lane(known_lane),
          .known_pos(known_pos),
          .up_valid(up_valid),
          .up_pos(up_pos),
          .down_valid(down_valid),
          .down_pos(down_pos),
          .event_valid(event_valid),
          .event_start(event_start),
          .event_quadrant(event_quadrant),
          .slip(slip),
          .pherr_num(pherr),
          .locked(locked),
          .anchored(anchored)
      );

      if (p == 0) begin : g_x
        assign cpr_event_x_valid = event_valid;
        assign cpr_event_x_start = event_start;
        assign cpr_event_x_quadrant = event_quadrant;
        assign cpr_slip_x = slip;
        assign cpr_pherr_x = pherr;
        assign cpr_locked_x = locked;
        assign cpr_anchored_x = anchored;
      end else begin : g_y
        assign cpr_event_y_valid = event_valid;
        assign cpr_event_y_start = event_start;
        assign cpr_event_y_quadrant = event_quadrant;
        assign cpr_slip_y = slip;
        assign cpr_pherr_y = pherr;
        assign cpr_locked_y = locked;
        assign cpr_anchored_y = anchored;
      end
    end
  endgenerate

  assign cpr_pherr_num = {1'b0, cpr_pherr_x} + {1'b0, cpr_pherr_y};
  assign cpr_lock = seq_cpr_en & cpr_locked_x & cpr_locked_y & cpr_anchored_x & cpr_anchored_y;

  // slip buffer and output
  wire [S*6-1:0] cpr_out_side;

  kb_cpr_slip_buf #(
      .LANES(S),
      .LOG2_LANES(LOG2_S),
      .SYM_W(SYM_W),
      .POS_W(POS_W),
      .SIDE_W(6)
  ) u_slip_buf (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_cpr_en),
      .in_valid(cpr_b_valid[2]),
      .in_sof(cpr_b3_info[1]),
      .in_epoch(cpr_b3_info[2]),
      .in_word(cpr_b3_word),
      .in_x(cpr_b3_x),
      .in_y(cpr_b3_y),
      .in_side(cpr_b3_side),
      .event_x_valid(cpr_event_x_valid),
      .event_x_start(cpr_event_x_start),
      .event_x_quadrant(cpr_event_x_quadrant),
      .event_y_valid(cpr_event_y_valid),
      .event_y_start(cpr_event_y_start),
      .event_y_quadrant(cpr_event_y_quadrant),
      .out_valid(cpr_valid),
      .out_sof(cpr_sof),
      .out_epoch(cpr_epoch),
      .out_x(cpr_x),
      .out_y(cpr_y),
      .out_side(cpr_out_side)
  );

  generate
    for (i = 0; i < S; i = i + 1) begin : g_side_out
      assign cpr_tag[2*i+:2]   = cpr_out_side[6*i+:2];
      assign cpr_ref_x[2*i+:2] = cpr_out_side[6*i+2+:2];
      assign cpr_ref_y[2*i+:2] = cpr_out_side[6*i+4+:2];
    end
  endgenerate

endmodule
