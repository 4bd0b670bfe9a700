module ctl_seq #(
    parameter [15:0] CD_UNITS = 16'd3
) (
    input wire clk,
    input wire rst_n,
    input wire seq_enable,
    input wire seq_cfg_loaded,
    input wire seq_restart_req,
    input wire cfg_track_rde,
    input wire signed [17:0] cfg_cd_psnm,
    input wire [15:0] cfg_tone_min,
    input wire [7:0] cfg_pherr_count,
    input wire [7:0] cfg_sing_count,
    input wire [8:0] cfg_pilot_k,
    input wire [6:0] cfg_train_words,
    input wire cd_ready,
    input wire [15:0] tr_tone,
    input wire signed [31:0] tr_slope_re,
    input wire signed [31:0] tr_slope_im,
    input wire tr_lock,
    input wire ea_conv,
    input wire ea_singular,
    input wire ea_center_fault,
    input wire fs_lock,
    input wire fr_lock,
    input wire cpr_lock,
    input wire [4:0] cpr_pherr_num,
    input wire ic_underrun
);

  // The settle times are one unit and the scan is off. The dispersion step
  // has three units, enough for both trials, and every later step one unit
  // except CMA with two, so that a step reading another step's field is
  // seen.
  wire cfg_cd_scan = 1'b0;
  wire [15:0] cfg_cd_settle = 16'd1;
  wire [15:0] cfg_switch_settle = 16'd1;
  wire [15:0] cfg_to_cd = CD_UNITS;
  wire [15:0] cfg_to_timing = 16'd1;
  wire [15:0] cfg_to_cma = 16'd2;
  wire [15:0] cfg_to_frame = 16'd1;
  wire [15:0] cfg_to_freq = 16'd1;
  wire [15:0] cfg_to_phase = 16'd1;
  wire [15:0] cfg_to_switch = 16'd1;

  wire [3:0] seq_state;
  wire seq_run;
  wire seq_cd_neg;
  wire signed [17:0] seq_cd_psnm;
  wire seq_center_fault;
  wire seq_tr_en;
  wire [1:0] seq_ea_mode;
  wire seq_ea_seed;
  wire seq_fs_en;
  wire seq_fr_en;
  wire seq_cpr_en;
  wire seq_dm_en;
  wire seq_ev_lock;
  wire seq_ev_loss;
  wire seq_ev_timeout;
  wire seq_ev_underrun;
  wire seq_ev_cd_neg;
  wire seq_ev_restart;
  wire seq_ev_center;

  kb_ctl_seq #(
      .SYMS_PER_CLK(32)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .seq_enable(seq_enable),
      .seq_cfg_loaded(seq_cfg_loaded),
      .seq_restart_req(seq_restart_req),
      .cfg_track_rde(cfg_track_rde),
      .cfg_cd_scan(cfg_cd_scan),
      .cfg_cd_psnm(cfg_cd_psnm),
      .cfg_tone_min(cfg_tone_min),
      .cfg_cd_settle(cfg_cd_settle),
      .cfg_switch_settle(cfg_switch_settle),
      .cfg_to_cd(cfg_to_cd),
      .cfg_to_timing(cfg_to_timing),
      .cfg_to_cma(cfg_to_cma),
      .cfg_to_frame(cfg_to_frame),
      .cfg_to_freq(cfg_to_freq),
      .cfg_to_phase(cfg_to_phase),
      .cfg_to_switch(cfg_to_switch),
      .cfg_pherr_count(cfg_pherr_count),
      .cfg_sing_count(cfg_sing_count),
      .cfg_pilot_k(cfg_pilot_k),
      .cfg_train_words(cfg_train_words),
      .cd_ready(cd_ready),
      .tr_tone(tr_tone),
      .tr_slope_re(tr_slope_re),
      .tr_slope_im(tr_slope_im),
      .tr_lock(tr_lock),
      .ea_conv(ea_conv),
      .ea_singular(ea_singular),
      .ea_center_fault(ea_center_fault),
      .fs_lock(fs_lock),
      .fr_lock(fr_lock),
      .cpr_lock(cpr_lock),
      .cpr_pherr_num(cpr_pherr_num),
      .ic_underrun(ic_underrun),
      .seq_state(seq_state),
      .seq_run(seq_run),
      .seq_cd_neg(seq_cd_neg),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_center_fault(seq_center_fault),
      .seq_tr_en(seq_tr_en),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(seq_ea_seed),
      .seq_fs_en(seq_fs_en),
      .seq_fr_en(seq_fr_en),
      .seq_cpr_en(seq_cpr_en),
      .seq_dm_en(seq_dm_en),
      .seq_ev_lock(seq_ev_lock),
      .seq_ev_loss(seq_ev_loss),
      .seq_ev_timeout(seq_ev_timeout),
      .seq_ev_underrun(seq_ev_underrun),
      .seq_ev_cd_neg(seq_ev_cd_neg),
      .seq_ev_restart(seq_ev_restart),
      .seq_ev_center(seq_ev_center)
  );

  kb_ctl_seq_step_chk u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .seq_enable(seq_enable),
      .seq_cfg_loaded(seq_cfg_loaded),
      .cfg_cd_scan(cfg_cd_scan),
      .cfg_to_cd(cfg_to_cd),
      .cfg_to_timing(cfg_to_timing),
      .cfg_to_cma(cfg_to_cma),
      .cfg_to_frame(cfg_to_frame),
      .cfg_to_freq(cfg_to_freq),
      .cfg_to_phase(cfg_to_phase),
      .cfg_to_switch(cfg_to_switch),
      .fs_lock(fs_lock),
      .tr_lock(tr_lock),
      .seq_state(seq_state),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_ev_timeout(seq_ev_timeout),
      .seq_ev_restart(seq_ev_restart)
  );

  // register ranges, and single-clock unit events
  always @* begin
    assume (cfg_cd_psnm >= -18'sd12000 && cfg_cd_psnm <= 18'sd12000);
    assume (cfg_pherr_count != 8'd0 && cfg_sing_count != 8'd0);
    assume (cfg_pilot_k >= 9'd16 && cfg_pilot_k <= 9'd256);
    assume (cfg_train_words >= 7'd2 && cfg_train_words <= 7'd64);
  end

  initial assume (!rst_n);

endmodule
