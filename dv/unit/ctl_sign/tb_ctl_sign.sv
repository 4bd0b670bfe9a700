`timescale 1ns / 1ps
module tb_ctl_sign;
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_enums.vh"
  `include "kb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The wrong sign keeps 0.916 of the tone on the traffic link at 1,000 ps/nm in the closed-loop model,
  // and the window ratios of that model scatter by 0.107 at the reset CD_SETTLE of 8.
  localparam int DECISIONS = 1000;
  localparam real TONE_MEAN = 15000.0;
  localparam real NEG_RATIO = 0.916;
  localparam int READY_DELAY = 158;

  // tone noise as a first-order low-pass of 16 blocks with a standard deviation of 0.235 per sample
  localparam real NOISE_POLE = 15.0 / 16.0;
  localparam real NOISE_SD = 0.235;

  // Phase slope of the same link in the model: -0.031 rad at the programmed sign and 0.448 rad at the
  // negative one, each scattering by 0.03 rad over a trial window. One value comes every 8 blocks, so a
  // complex noise of 0.22 of the magnitude per part gives that scatter over the 55 values of a window.
  localparam real SLOPE_MAG = 1048576.0;
  localparam real SLOPE_POS = -0.031;
  localparam real SLOPE_NEG = 0.448;
  localparam real SLOPE_NOISE = 0.22;

  reg clk = 0;
  reg rst_n = 0;
  reg restart_req = 0;
  reg cd_ready = 0;
  reg [15:0] tr_tone = 0;
  reg signed [31:0] tr_slope_re = 0;
  reg signed [31:0] tr_slope_im = 0;

  wire [3:0] seq_state;
  wire seq_cd_neg;
  wire signed [17:0] seq_cd_psnm;

  always #1.302 clk = !clk;

  kb_ctl_seq #(
      .SYMS_PER_CLK(32)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .seq_enable(1'b1),
      .seq_cfg_loaded(1'b1),
      .seq_restart_req(restart_req),
      .cfg_track_rde(1'b0),
      .cfg_cd_scan(1'b0),
      .cfg_cd_psnm(18'sd1000),
      .cfg_tone_min(16'(F_TONE_MIN_RST)),
      .cfg_cd_settle(16'(F_CD_SETTLE_RST)),
      .cfg_switch_settle(16'(F_SWITCH_SETTLE_RST)),
      .cfg_to_cd(16'(F_TIMEOUT_RST)),
      .cfg_to_timing(16'(F_TIMEOUT_RST)),
      .cfg_to_cma(16'(F_TIMEOUT_RST)),
      .cfg_to_frame(16'(F_TIMEOUT_RST)),
      .cfg_to_freq(16'(F_TIMEOUT_RST)),
      .cfg_to_phase(16'(F_TIMEOUT_RST)),
      .cfg_to_switch(16'(F_TIMEOUT_RST)),
      .cfg_pherr_count(8'(F_PHERR_COUNT_RST)),
      .cfg_sing_count(8'(F_SING_COUNT_RST)),
      .cfg_pilot_k(9'(F_PILOT_K_RST)),
      .cfg_train_words(7'(F_TRAIN_WORDS_RST)),
      .cd_ready(cd_ready),
      .tr_tone(tr_tone),
      .tr_slope_re(tr_slope_re),
      .tr_slope_im(tr_slope_im),
      .tr_lock(1'b0),
      .ea_conv(1'b0),
      .ea_singular(1'b0),
      .ea_center_fault(1'b0),
      .fs_lock(1'b0),
      .fr_lock(1'b0),
      .cpr_lock(1'b0),
      .cpr_pherr_num(5'd0),
      .ic_underrun(1'b0),
      .seq_state(seq_state),
      .seq_run(),
      .seq_cd_neg(seq_cd_neg),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_center_fault(),
      .seq_tr_en(),
      .seq_ea_mode(),
      .seq_ea_seed(),
      .seq_fs_en(),
      .seq_fr_en(),
      .seq_cpr_en(),
      .seq_dm_en(),
      .seq_ev_lock(),
      .seq_ev_loss(),
      .seq_ev_timeout(),
      .seq_ev_underrun(),
      .seq_ev_cd_neg(),
      .seq_ev_restart(),
      .seq_ev_center()
  );

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // dispersion unit and tone, the new mean from the clock cd_ready rises
  reg last_neg = 0;
  reg signed [17:0] last_psnm = 0;
  int not_ready = READY_DELAY;
  real mean = TONE_MEAN;
  real noise = 0.0;
  real slope_angle = SLOPE_POS;
  int slope_phase = 0;

  always @(posedge clk) begin
    real tone;
    last_neg  <= seq_cd_neg;
    last_psnm <= seq_cd_psnm;
    if (seq_cd_neg != last_neg || seq_cd_psnm != last_psnm) not_ready = READY_DELAY;
    else if (not_ready > 0) not_ready--;
    cd_ready <= (not_ready == 0);
    if (not_ready == 1) begin
      mean = seq_cd_neg ? TONE_MEAN * NEG_RATIO : TONE_MEAN;
      slope_angle = seq_cd_neg ? SLOPE_NEG : SLOPE_POS;
    end

    noise = NOISE_POLE * noise + $sqrt(1.0 - NOISE_POLE * NOISE_POLE) * NOISE_SD * gauss();
    tone  = mean * (1.0 + noise);
    tr_tone <= (tone < 0.0) ? 16'd0 : (tone > 65535.0) ? 16'hFFFF : 16'($rtoi(tone));

    slope_phase = (slope_phase + 1) % 8;
    if (slope_phase == 0) begin
      tr_slope_re <= 32'($rtoi(SLOPE_MAG * ($cos(slope_angle) + SLOPE_NOISE * gauss())));
      tr_slope_im <= 32'($rtoi(SLOPE_MAG * ($sin(slope_angle) + SLOPE_NOISE * gauss())));
    end
  end

  // window sums as the sequencer forms them, for the ratio statistics
  int settle = 0;
  longint sum_now = 0;
  longint sum_pos = 0;
  real ratio_sum = 0.0;
  real ratio_sq = 0.0;
  int ratios = 0;

  always @(posedge clk) begin
    if (!cd_ready || !(seq_state == SEQ_CD_POS || seq_state == SEQ_CD_NEG)) begin
      settle  = 0;
      sum_now = 0;
    end else if (settle < 64 * F_CD_SETTLE_RST) begin
      if (settle >= 32 * F_CD_SETTLE_RST) sum_now += longint'(tr_tone);
      settle++;
      if (settle == 64 * F_CD_SETTLE_RST) begin
        if (seq_state == SEQ_CD_POS) begin
          sum_pos = sum_now;
        end else begin
          real ratio;
          ratio = real'(sum_now) / real'(sum_pos);
          ratio_sum += ratio;
          ratio_sq += ratio * ratio;
          ratios++;
        end
      end
    end
  end

  initial begin
    int  wrong = 0;
    int  timeout;
    real ratio_mean;
    repeat (4) @(posedge clk);
    rst_n <= 1;

    for (int d = 0; d < DECISIONS; d++) begin
      timeout = 0;
      while (seq_state != SEQ_TIMING && timeout < 100000) begin
        @(posedge clk);
        timeout++;
      end
      if (seq_state != SEQ_TIMING) begin
        $display("FAIL decision %0d: state %0d, no timing step", d, seq_state);
        $finish;
      end
      if (seq_cd_neg) begin
        wrong++;
        $display("decision %0d: negative sign taken", d);
      end

      // back to the trials, as an underrun or CTRL.RESTART does
      restart_req <= 1;
      @(posedge clk);
      restart_req <= 0;
      while (seq_state != SEQ_CD_POS) @(posedge clk);
    end

    ratio_mean = ratio_sum / ratios;
    $display("CD_SETTLE %0d: %0d decisions, %0d negative, window ratio mean %.3f sd %.3f", F_CD_SETTLE_RST, DECISIONS,
             wrong, ratio_mean, $sqrt(ratio_sq / ratios - ratio_mean * ratio_mean));
    if (wrong != 0) $display("FAIL the negative sign taken %0d times on an upright front end", wrong);
    else $display("PASS");
    $finish;
  end
endmodule
