module ctl_cfg (
    input wire pclk,
    input wire clk,
    input wire presetn_req,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire [1:0] which,
    input wire [31:0] pwdata,
    input wire ic_underrun,
    input wire ic_sat,
    input wire cd_ready,
    input wire cd_sat,
    input wire [15:0] tr_tone,
    input wire tr_lock,
    input wire tr_farrow_sat,
    input wire signed [15:0] tr_farrow_mu,
    input wire [23:0] tr_synth_word,
    input wire eq_sat,
    input wire ea_conv,
    input wire ea_singular,
    input wire ea_center_fault,
    input wire [15:0] ea_dgd,
    input wire ea_sat,
    input wire fs_lock,
    input wire fs_train_word,
    input wire fs_swap,
    input wire fs_conj_x,
    input wire fs_conj_y,
    input wire fr_lock,
    input wire signed [31:0] fr_freq,
    input wire cpr_lock,
    input wire cpr_slip_x,
    input wire cpr_slip_y,
    input wire [ 4:0] cpr_pherr_num,
    input wire [15:0] dm_snr,
    input wire [ 7:0] dm_pilot_bits,
    input wire [ 7:0] dm_pilot_errs
);

  // writes only, to TONE, FFT_SCALE1 or CTRL
  wire pwrite = 1'b1;
  wire [3:0] pstrb = 4'hF;
  wire [2:0] pprot = 3'd0;
  wire [11:0] paddr = which == 2'd0 ? 12'h134 : which == 2'd1 ? 12'h154 : 12'h008;

  // presetn is released on pclk, rst_n at any time
  reg presetn;
  always @(posedge pclk or negedge presetn_req) begin
    if (!presetn_req) presetn <= 1'b0;
    else presetn <= 1'b1;
  end

  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  wire core_rst_n;
  wire ctl_epoch;
  wire [1:0] cfg_format;
  wire [8:0] cfg_pilot_k;
  wire [11:0] cfg_sf_words;
  wire [6:0] cfg_train_words;
  wire [3:0] cfg_fs_miss;
  wire [3:0] cfg_fs_hits;
  wire [7:0] cfg_fs_thresh;
  wire [15:0] cfg_skew_int;
  wire [31:0] cfg_skew_frac;
  wire [3:0] cfg_dc_shift;
  wire [3:0] cfg_agc_shift;
  wire [3:0] cfg_gs_shift;
  wire [4:0] cfg_tr_kp;
  wire [4:0] cfg_tr_ki;
  wire [4:0] cfg_syn_kp;
  wire [4:0] cfg_syn_ki;
  wire [5:0] cfg_eq_taps;
  wire [4:0] cfg_mu;
  wire [4:0] cfg_nu;
  wire [4:0] cfg_mu_dd;
  wire [7:0] cfg_cons_period;
  wire [15:0] cfg_cma_conv;
  wire [4:0] cfg_fine_kp;
  wire [4:0] cfg_fine_ki;
  wire [3:0] cfg_coarse_avg;
  wire [7:0] cfg_long_lag;
  wire [5:0] cfg_angles;
  wire [5:0] cfg_bps_win;
  wire [3:0] cfg_slip_m;
  wire [15:0] cfg_pherr_bound;
  wire [15:0] cfg_tone_min;
  wire [8:0] cfg_fft_fwd;
  wire [8:0] cfg_fft_inv;
  wire [8:0] cfg_fft_err;
  wire [8:0] cfg_fft_cons;
  wire [7:0] cfg_sing_thresh;
  wire [5:0] cfg_center_win;
  wire seq_run;
  wire seq_cd_neg;
  wire signed [17:0] seq_cd_psnm;
  wire seq_tr_en;
  wire [ 1:0] seq_ea_mode;
  wire seq_ea_seed;
  wire seq_fs_en;
  wire seq_fr_en;
  wire seq_cpr_en;
  wire seq_dm_en;

  kb_ctl #(
      .SYMS_PER_CLK(32)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .ic_underrun(ic_underrun),
      .ic_sat(ic_sat),
      .cd_ready(cd_ready),
      .cd_sat(cd_sat),
      .tr_tone(tr_tone),
      .tr_lock(tr_lock),
      .tr_farrow_sat(tr_farrow_sat),
      .tr_farrow_mu(tr_farrow_mu),
      .tr_synth_word(tr_synth_word),
      .eq_sat(eq_sat),
      .ea_conv(ea_conv),
      .ea_singular(ea_singular),
      .ea_center_fault(ea_center_fault),
      .ea_dgd(ea_dgd),
      .ea_sat(ea_sat),
      .fs_lock(fs_lock),
      .fs_train_word(fs_train_word),
      .fs_swap(fs_swap),
      .fs_conj_x(fs_conj_x),
      .fs_conj_y(fs_conj_y),
      .fr_lock(fr_lock),
      .fr_freq(fr_freq),
      .cpr_lock(cpr_lock),
      .cpr_slip_x(cpr_slip_x),
      .cpr_slip_y(cpr_slip_y),
      .cpr_pherr_num(cpr_pherr_num),
      .dm_snr(dm_snr),
      .dm_pilot_bits(dm_pilot_bits),
      .dm_pilot_errs(dm_pilot_errs),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .core_rst_n(core_rst_n),
      .ctl_epoch(ctl_epoch),
      .cfg_format(cfg_format),
      .cfg_pilot_k(cfg_pilot_k),
      .cfg_sf_words(cfg_sf_words),
      .cfg_train_words(cfg_train_words),
      .cfg_fs_miss(cfg_fs_miss),
      .cfg_fs_hits(cfg_fs_hits),
      .cfg_fs_thresh(cfg_fs_thresh),
      .cfg_skew_int(cfg_skew_int),
      .cfg_skew_frac(cfg_skew_frac),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_agc_shift(cfg_agc_shift),
      .cfg_gs_shift(cfg_gs_shift),
      .cfg_tr_kp(cfg_tr_kp),
      .cfg_tr_ki(cfg_tr_ki),
      .cfg_syn_kp(cfg_syn_kp),
      .cfg_syn_ki(cfg_syn_ki),
      .cfg_eq_taps(cfg_eq_taps),
      .cfg_mu(cfg_mu),
      .cfg_nu(cfg_nu),
      .cfg_mu_dd(cfg_mu_dd),
      .cfg_cons_period(cfg_cons_period),
      .cfg_cma_conv(cfg_cma_conv),
      .cfg_fine_kp(cfg_fine_kp),
      .cfg_fine_ki(cfg_fine_ki),
      .cfg_coarse_avg(cfg_coarse_avg),
      .cfg_long_lag(cfg_long_lag),
      .cfg_angles(cfg_angles),
      .cfg_bps_win(cfg_bps_win),
      .cfg_slip_m(cfg_slip_m),
      .cfg_pherr_bound(cfg_pherr_bound),
      .cfg_tone_min(cfg_tone_min),
      .cfg_fft_fwd(cfg_fft_fwd),
      .cfg_fft_inv(cfg_fft_inv),
      .cfg_fft_err(cfg_fft_err),
      .cfg_fft_cons(cfg_fft_cons),
      .cfg_sing_thresh(cfg_sing_thresh),
      .cfg_center_win(cfg_center_win),
      .seq_run(seq_run),
      .seq_cd_neg(seq_cd_neg),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_tr_en(seq_tr_en),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(seq_ea_seed),
      .seq_fs_en(seq_fs_en),
      .seq_fr_en(seq_fr_en),
      .seq_cpr_en(seq_cpr_en),
      .seq_dm_en(seq_dm_en)
  );

  kb_ctl_cfg_path_chk u_chk (
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .pslverr(pslverr),
      .clk(clk),
      .core_rst_n(core_rst_n),
      .ctl_epoch(ctl_epoch),
      .cfg_tone_min(cfg_tone_min),
      .cfg_fft_err(cfg_fft_err),
      .cfg_fft_cons(cfg_fft_cons)
  );

  // requester rules of APB4, and a CTRL write carries COMMIT alone
  reg psel_q, penable_q, pready_q;
  reg [1:0] which_q;
  reg [31:0] pwdata_q;
  reg started = 1'b0;
  always @(posedge pclk) begin
    started <= 1'b1;
    psel_q <= psel;
    penable_q <= penable;
    pready_q <= pready;
    which_q <= which;
    pwdata_q <= pwdata;
  end

  wire in_transfer = started && psel_q && !(penable_q && pready_q);
  always @* begin
    if (!started) assume (!presetn_req && !rst_n && !psel);
    if (penable) assume (psel);
    assume (which != 2'd3);
    if (which == 2'd2) assume (pwdata == 32'h0000_0004);
    if (in_transfer) assume (psel && penable && which == which_q && pwdata == pwdata_q);
    if (started && !in_transfer && psel) assume (!penable);
  end

endmodule
