module kb_fr #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,
    input wire seq_fr_en,
    input wire [4:0] cfg_fine_kp,
    input wire [4:0] cfg_fine_ki,
    input wire [3:0] cfg_coarse_avg,
    input wire [7:0] cfg_long_lag,
    input wire fs_valid,
    input wire fs_sof,
    input wire fs_epoch,
    input wire [SYMS_PER_CLK*2*12-1:0] fs_x,
    input wire [SYMS_PER_CLK*2*12-1:0] fs_y,
    input wire [SYMS_PER_CLK*2-1:0] fs_tag,
    input wire [SYMS_PER_CLK*2-1:0] fs_ref_x,
    input wire [SYMS_PER_CLK*2-1:0] fs_ref_y,
    input wire fs_conj_x,
    input wire fs_conj_y,
    output reg fr_valid,
    output reg fr_sof,
    output reg fr_epoch,
    output wire [SYMS_PER_CLK*2*12-1:0] fr_x,
    output wire [SYMS_PER_CLK*2*12-1:0] fr_y,
    output reg [SYMS_PER_CLK*2-1:0] fr_tag,
    output reg [SYMS_PER_CLK*2-1:0] fr_ref_x,
    output reg [SYMS_PER_CLK*2-1:0] fr_ref_y,
    output reg [SYMS_PER_CLK*16-1:0] fr_nco_x,
    output reg [SYMS_PER_CLK*16-1:0] fr_nco_y,
    output reg fr_lock,
    output reg signed [32-1:0] fr_freq
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = S * 2 * SYM_W;
  localparam integer SIDE_W = S * (TAG_W + 2 * REF_W) + 2;
  localparam integer DATA_LAT = 7;
  localparam integer SIDE_LAT = 9;
  localparam integer PHASOR_W = 14;
  localparam integer PHASOR_FRAC = 12;
  localparam integer Z_W = SYM_W + 1;
  localparam integer ANGLE_W = 24;
  localparam integer ERR_W = 24;
  localparam integer ERR_GAIN = 8;
  localparam integer TERM_W = ERR_W + ERR_GAIN;
  localparam integer SETTLE = 16;
  localparam integer LOCK_UPDATES = 64;

  integer k;
  genvar i;

  // configuration follows the epoch of the data
  reg fr_cfg_have;
  reg fr_cfg_epoch;
  reg [4:0] fr_cfg_kp;
  reg [4:0] fr_cfg_ki;
  reg [3:0] fr_cfg_avg;
  reg [7:0] fr_cfg_lag;
  reg fr_cfg_new;
  wire fr_cfg_take = fs_valid && (!fr_cfg_have || fs_epoch != fr_cfg_epoch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_cfg_have <= 1'b0;
      fr_cfg_epoch <= 1'b0;
      fr_cfg_kp <= 5'd4;
      fr_cfg_ki <= 5'd8;
      fr_cfg_avg <= 4'd1;
      fr_cfg_lag <= 8'd16;
      fr_cfg_new <= 1'b0;
    end else begin
      fr_cfg_new <= fr_cfg_take;
      if (fr_cfg_take) begin
        fr_cfg_have <= 1'b1;
        fr_cfg_epoch <= fs_epoch;
        fr_cfg_kp <= cfg_fine_kp;
        fr_cfg_ki <= cfg_fine_ki;
        fr_cfg_avg <= cfg_coarse_avg;
        fr_cfg_lag <= cfg_long_lag;
      end
    end
  end

  // polarization that carries the opposite offset
  reg fr_neg_x;
  reg fr_neg_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_neg_x <= 1'b0;
      fr_neg_y <= 1'b0;
    end else begin
      fr_neg_x <= fs_conj_x & ~fs_conj_y;
      fr_neg_y <= fs_conj_y & ~fs_conj_x;
    end
  end

  // data and side information wait for the phasors
  reg [DATA_LAT*WORD_W-1:0] fr_x_pipe;
  reg [DATA_LAT*WORD_W-1:0] fr_y_pipe;
  reg [SIDE_LAT*SIDE_W-1:0] fr_side_pipe;
  reg [SIDE_LAT-1:0] fr_valid_pipe;
  wire [SIDE_W-1:0] fr_side_in = {fs_epoch, fs_sof, fs_ref_y, fs_ref_x, fs_tag};

  always @(posedge clk) begin
    fr_x_pipe <= {fr_x_pipe[(DATA_LAT-1)*WORD_W-1:0], fs_x};
    fr_y_pipe <= {fr_y_pipe[(DATA_LAT-1)*WORD_W-1:0], fs_y};
    fr_side_pipe <= {fr_side_pipe[(SIDE_LAT-1)*SIDE_W-1:0], fr_side_in};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fr_valid_pipe <= {SIDE_LAT{1'b0}};
    else fr_valid_pipe <= {fr_valid_pipe[SIDE_LAT-2:0], fs_valid};
  end

  // parallel oscillator, phases for the word in the third stage
  reg signed [NCO_W-1:0] fr_freq_int;
  reg signed [NCO_W-1:0] fr_freq_prop;
  wire fr_clear;
  // the derotation uses the top PH_W bits of each lane phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [S*NCO_W-1:0] fr_lane_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_fr_nco #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .clear(fr_clear),
      .freq(fr_freq),
      .word_valid(fr_valid_pipe[2]),
      .lane_phase(fr_lane_phase)
  );

  // phasors and derotation
  reg [S*PH_W-1:0] fr_nco_x_first;
  reg [S*PH_W-1:0] fr_nco_y_first;
  reg [4*S*PH_W-1:0] fr_nco_x_pipe;
  reg [4*S*PH_W-1:0] fr_nco_y_pipe;
  wire [S*2*SYM_W-1:0] fr_rot_x;
  wire [S*2*SYM_W-1:0] fr_rot_y;

  generate
    for (i = 0; i < S; i = i + 1) begin : g_lane
      wire [PH_W-1:0] phase = fr_lane_phase[NCO_W*i+NCO_W-PH_W+:PH_W];
      wire [2*SYM_W-1:0] x_now = fr_x_pipe[(DATA_LAT-1)*WORD_W+2*SYM_W*i+:2*SYM_W];
      wire [2*SYM_W-1:0] y_now = fr_y_pipe[(DATA_LAT-1)*WORD_W+2*SYM_W*i+:2*SYM_W];

      kb_fr_derotate #(
          .SYM_W(SYM_W),
          .PHASOR_W(PHASOR_W),
          .PHASOR_FRAC(PHASOR_FRAC)
      ) u_derotate (
          .clk  (clk),
          .phase(phase),
          .neg_x(fr_neg_x),
          .neg_y(fr_neg_y),
          .in_x (x_now),
          .in_y (y_now),
          .out_x(fr_rot_x[2*SYM_W*i+:2*SYM_W]),
          .out_y(fr_rot_y[2*SYM_W*i+:2*SYM_W])
      );

      always @(posedge clk) begin
        fr_nco_x_first[PH_W*i+:PH_W] <= fr_neg_x ? -phase : phase;
        fr_nco_y_first[PH_W*i+:PH_W] <= fr_neg_y ? -phase : phase;
      end
    end
  endgenerate

  // flat vectors, so that synthesis keeps the phase pipeline in flops
  always @(posedge clk) begin
    fr_nco_x_pipe <= {fr_nco_x_pipe[0+:3*S*PH_W], fr_nco_x_first};
    fr_nco_y_pipe <= {fr_nco_y_pipe[0+:3*S*PH_W], fr_nco_y_first};
  end

  // outputs line up with the derotated symbols
  wire [SIDE_W-1:0] fr_side_out = fr_side_pipe[(SIDE_LAT-1)*SIDE_W+:SIDE_W];
  assign fr_x = fr_rot_x;
  assign fr_y = fr_rot_y;

  always @* begin
    fr_valid = fr_valid_pipe[SIDE_LAT-1];
    fr_tag   = fr_side_out[0+:S*TAG_W];
    fr_ref_x = fr_side_out[S*TAG_W+:S*REF_W];
    fr_ref_y = fr_side_out[S*(TAG_W+REF_W)+:S*REF_W];
    fr_sof   = fr_side_out[SIDE_W-2];
    fr_epoch = fr_side_out[SIDE_W-1];
    fr_nco_x = fr_nco_x_pipe[3*S*PH_W+:S*PH_W];
    fr_nco_y = fr_nco_y_pipe[3*S*PH_W+:S*PH_W];
  end

  // modulation removed from known symbols, z = r * conj(t) * sqrt(2)
  reg [S*2*Z_W-1:0] fr_z_x;
  reg [S*2*Z_W-1:0] fr_z_y;
  reg [S-1:0] fr_train_mask;
  reg [S-1:0] fr_pilot_mask;
  reg fr_z_valid;
  reg fr_z_sof;
  reg signed [Z_W-1:0] re;
  reg signed [Z_W-1:0] im;
  reg [S*2*Z_W-1:0] fr_strip_x;
  reg [S*2*Z_W-1:0] fr_strip_y;

  always @* begin
    for (k = 0; k < S; k = k + 1) begin
      re = {fr_x[2*SYM_W*k+SYM_W-1], fr_x[2*SYM_W*k+:SYM_W]};
      im = {fr_x[2*SYM_W*k+2*SYM_W-1], fr_x[2*SYM_W*k+SYM_W+:SYM_W]};
      fr_strip_x[2*Z_W*k+:Z_W] = (fr_ref_x[REF_W*k] ? -re : re) + (fr_ref_x[REF_W*k+1] ? -im : im);
      fr_strip_x[2*Z_W*k+Z_W+:Z_W] = (fr_ref_x[REF_W*k] ? -im : im) - (fr_ref_x[REF_W*k+1] ? -re : re);
      re = {fr_y[2*SYM_W*k+SYM_W-1], fr_y[2*SYM_W*k+:SYM_W]};
      im = {fr_y[2*SYM_W*k+2*SYM_W-1], fr_y[2*SYM_W*k+SYM_W+:SYM_W]};
      fr_strip_y[2*Z_W*k+:Z_W] = (fr_ref_y[REF_W*k] ? -re : re) + (fr_ref_y[REF_W*k+1] ? -im : im);
      fr_strip_y[2*Z_W*k+Z_W+:Z_W] = (fr_ref_y[REF_W*k] ? -im : im) - (fr_ref_y[REF_W*k+1] ? -re : re);
    end
  end

  always @(posedge clk) begin
    fr_z_x <= fr_strip_x;
    fr_z_y <= fr_strip_y;
    for (k = 0; k < S; k = k + 1) begin
      fr_train_mask[k] <= fr_tag[TAG_W*k+:TAG_W] == TAG_TRAIN;
      fr_pilot_mask[k] <= fr_tag[TAG_W*k+:TAG_W] == TAG_PILOT;
    end
    fr_z_sof <= fr_sof;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fr_z_valid <= 1'b0;
    else fr_z_valid <= fr_valid;
  end

  // training estimates at lag 1 and at the long lag
  reg fr_est_arm;
  reg [7:0] fr_est_lag;
  wire fr_est_done;
  wire signed [ANGLE_W-1:0] fr_est_angle;

  kb_fr_est #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .Z_W(Z_W),
      .ANGLE_W(ANGLE_W)
  ) u_est (
      .clk(clk),
      .rst_n(rst_n),
      .clear(fr_clear),
      .arm(fr_est_arm),
      .lag(fr_est_lag),
      .average(fr_cfg_avg),
      .neg_x(fr_neg_x),
      .neg_y(fr_neg_y),
      .in_valid(fr_z_valid),
      .in_sof(fr_z_sof),
      .in_train(fr_train_mask),
      .in_x(fr_z_x),
      .in_y(fr_z_y),
      .done(fr_est_done),
      .angle(fr_est_angle)
  );

  wire fr_recip_ready;
  wire [16:0] fr_recip;

  kb_fr_recip u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .start(fr_cfg_new),
      .divisor(fr_cfg_lag),
      .ready(fr_recip_ready),
      .recip(fr_recip)
  );

  // pilot phase differences
  wire fr_err_valid;
  wire signed [ERR_W-1:0] fr_err_im;
  wire signed [ERR_W-1:0] fr_err_re;

  kb_fr_fine #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .Z_W(Z_W),
      .ERR_W(ERR_W)
  ) u_fine (
      .clk(clk),
      .rst_n(rst_n),
      .clear(fr_clear),
      .neg_x(fr_neg_x),
      .neg_y(fr_neg_y),
      .in_valid(fr_z_valid),
      .in_pilot(fr_pilot_mask),
      .in_train(fr_train_mask),
      .in_x(fr_z_x),
      .in_y(fr_z_y),
      .err_valid(fr_err_valid),
      .err_im(fr_err_im),
      .err_re(fr_err_re)
  );

  // acquisition sequence and the fine loop
  localparam [2:0] FR_IDLE = 3'd0;
  localparam [2:0] FR_COARSE = 3'd1;
  localparam [2:0] FR_LONG_WAIT = 3'd2;
  localparam [2:0] FR_LONG = 3'd3;
  localparam [2:0] FR_FINE = 3'd4;
  localparam [2:0] FR_APPLY = 3'd5;

  reg [2:0] fr_state;
  reg [4:0] fr_settle;
  reg [7:0] fr_updates;
  reg signed [ERR_W+4:0] fr_avg_im;
  reg signed [ERR_W+4:0] fr_avg_re;
  assign fr_clear = ~seq_fr_en;

  wire signed [TERM_W-1:0] fr_term = {fr_err_im, {ERR_GAIN{1'b0}}};
  wire signed [TERM_W-1:0] fr_term_i = fr_term >>> fr_cfg_ki;
  wire signed [TERM_W-1:0] fr_term_p = fr_term >>> fr_cfg_kp;
  // the long-lag step keeps the bits that give 2^-32 turn
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NCO_W+ANGLE_W:0] fr_long_prod = fr_est_angle * $signed({1'b0, fr_recip});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [NCO_W-1:0] fr_coarse_step = {fr_est_angle, {(NCO_W - ANGLE_W) {1'b0}}};
  reg signed [NCO_W-1:0] fr_long_step;

  // the product is registered before it is added to the frequency word
  always @(posedge clk) fr_long_step <= fr_long_prod[NCO_W-1+16-(NCO_W-ANGLE_W):16-(NCO_W-ANGLE_W)];
  wire signed [ERR_W+4:0] fr_avg_abs_im = fr_avg_im[ERR_W+4] ? -fr_avg_im : fr_avg_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_state <= FR_IDLE;
      fr_settle <= 5'd0;
      fr_est_arm <= 1'b0;
      fr_est_lag <= 8'd1;
      fr_freq_int <= {NCO_W{1'b0}};
      fr_freq_prop <= {NCO_W{1'b0}};
      fr_freq <= {NCO_W{1'b0}};
      fr_updates <= 8'd0;
      fr_avg_im <= {(ERR_W + 5) {1'b0}};
      fr_avg_re <= {(ERR_W + 5) {1'b0}};
      fr_lock <= 1'b0;
    end else if (!seq_fr_en) begin
      fr_state <= FR_IDLE;
      fr_est_arm <= 1'b0;
      fr_freq_int <= {NCO_W{1'b0}};
      fr_freq_prop <= {NCO_W{1'b0}};
      fr_freq <= {NCO_W{1'b0}};
      fr_updates <= 8'd0;
      fr_lock <= 1'b0;
    end else begin
      fr_est_arm <= 1'b0;
      fr_freq <= fr_freq_int + fr_freq_prop;
      if (fr_settle != 5'd0) fr_settle <= fr_settle - 5'd1;
      case (fr_state)
        FR_IDLE: begin
          fr_est_lag <= 8'd1;
          fr_est_arm <= 1'b1;
          fr_state   <= FR_COARSE;
        end
        FR_COARSE: begin
          if (fr_est_done) begin
            fr_freq_int <= fr_freq_int + fr_coarse_step;
            fr_settle <= SETTLE[4:0];
            fr_state <= FR_LONG_WAIT;
          end
        end
        FR_LONG_WAIT: begin
          if (fr_settle == 5'd0 && fr_recip_ready) begin
            fr_est_lag <= fr_cfg_lag;
            fr_est_arm <= 1'b1;
            fr_state   <= FR_LONG;
          end
        end
        FR_LONG: begin
          if (fr_est_done) fr_state <= FR_APPLY;
        end
        FR_APPLY: begin
          fr_freq_int <= fr_freq_int + fr_long_step;
          fr_updates <= 8'd0;
          fr_avg_im <= {(ERR_W + 5) {1'b0}};
          fr_avg_re <= {(ERR_W + 5) {1'b0}};
          fr_state <= FR_FINE;
        end
        FR_FINE: begin
          if (fr_err_valid) begin
            fr_freq_int <= fr_freq_int + fr_term_i[NCO_W-1:0];
            fr_freq_prop <= fr_term_p[NCO_W-1:0];
            fr_avg_im <= fr_avg_im + ($signed(
                {{5{fr_err_im[ERR_W-1]}}, fr_err_im} - fr_avg_im
            ) >>> 4);
            fr_avg_re <= fr_avg_re + ($signed(
                {{5{fr_err_re[ERR_W-1]}}, fr_err_re} - fr_avg_re
            ) >>> 4);
            if (fr_updates != 8'hff) fr_updates <= fr_updates + 8'd1;
          end
          // locked once settled within 7 degrees, released beyond 26 degrees
          if (fr_updates >= LOCK_UPDATES[7:0] && fr_avg_re > 0 && fr_avg_abs_im <= (fr_avg_re >>> 3))
            fr_lock <= 1'b1;
          else if (fr_avg_abs_im > (fr_avg_re >>> 1)) fr_lock <= 1'b0;
        end
        default: fr_state <= FR_IDLE;
      endcase
    end
  end

endmodule
