rtl/common/kb_add_tree.v
rtl/common/kb_bit_sync.v
rtl/common/kb_bundle_cdc.v
rtl/common/kb_cmul.v
rtl/common/kb_cordic.v
rtl/common/kb_pulse_cdc.v
rtl/common/kb_ram_1r1w.v
rtl/common/kb_ram_1r1w_model.v
rtl/common/kb_round_sat.v
rtl/common/kb_rst_sync.v
rtl/units/fft/kb_fft_core.v
rtl/units/fft/kb_fft.v
rtl/units/fft/kb_fft_butterfly.v
rtl/units/fft/kb_fft_twiddle.v
rtl/units/ctl/kb_ctl.v
rtl/units/ctl/kb_ctl_cfg.v
rtl/units/ctl/kb_ctl_mon.v
rtl/units/ctl/kb_ctl_regs.v
rtl/units/ctl/kb_ctl_scan.v
rtl/units/ctl/kb_ctl_seq.v
rtl/units/ic/kb_ic.v
rtl/units/ic/kb_ic_dc.v
rtl/units/ic/kb_ic_deskew.v
rtl/units/ic/kb_ic_fir4.v
rtl/units/ic/kb_ic_lagrange.v
rtl/units/ic/kb_ic_pol.v
rtl/units/ic/kb_ic_pol_sample.v
rtl/units/ic/kb_ic_sum.v
rtl/units/tr/kb_tr.v
rtl/units/tr/kb_tr_detector.v
rtl/units/tr/kb_tr_farrow.v
rtl/units/tr/kb_tr_loop.v
rtl/units/tr/kb_tr_slope.v
rtl/units/tr/kb_tr_slope_bank.v
rtl/units/tr/kb_tr_slope_lane.v
rtl/units/cd/kb_cd.v
rtl/units/cd/kb_cd_block.v
rtl/units/cd/kb_cd_coef.v
rtl/units/cd/kb_cd_mult.v
rtl/units/eq/kb_eq.v
rtl/units/eq/kb_eq_bfly.v
rtl/units/eq/kb_eq_fold.v
rtl/units/eq/kb_eq_pair.v
rtl/units/eq/kb_eq_ifft.v
rtl/units/ea/kb_ea.v
rtl/units/ea/kb_ea_center_tap.v
rtl/units/ea/kb_ea_center.v
rtl/units/ea/kb_ea_coef_bin.v
rtl/units/ea/kb_ea_coef.v
rtl/units/ea/kb_ea_cons.v
rtl/units/ea/kb_ea_dd.v
rtl/units/ea/kb_ea_pmd.v
rtl/units/ea/kb_ea_err.v
rtl/units/ea/kb_ea_etx.v
rtl/units/ea/kb_ea_grad.v
rtl/units/ea/kb_ea_pow_sq.v
rtl/units/ea/kb_ea_pow_tree.v
rtl/units/ea/kb_ea_pow.v
rtl/units/ea/kb_ea_sing_det.v
rtl/units/ea/kb_ea_sing_norm.v
rtl/units/ea/kb_ea_sing.v
rtl/units/ea/kb_ea_xdly.v
rtl/units/fs/kb_fs.v
rtl/units/fs/kb_fs_corr_lane.v
rtl/units/fs/kb_fs_corr_chunk.v
rtl/units/fs/kb_fs_corr.v
rtl/units/fs/kb_fs_frame.v
rtl/units/fs/kb_fs_inv.v
rtl/units/fs/kb_fs_lfsr.v
rtl/units/fs/kb_fs_rot.v
rtl/units/fs/kb_fs_track.v
rtl/units/fr/kb_fr.v
rtl/units/fr/kb_fr_est.v
rtl/units/fr/kb_fr_fine.v
rtl/units/fr/kb_fr_nco.v
rtl/units/fr/kb_fr_phasor.v
rtl/units/fr/kb_fr_derotate.v
rtl/units/fr/kb_fr_recip.v
rtl/units/cpr/kb_cpr.v
rtl/units/cpr/kb_cpr_anchor.v
rtl/units/cpr/kb_cpr_angles.v
rtl/units/cpr/kb_cpr_coef.v
rtl/units/cpr/kb_cpr_dd.v
rtl/units/cpr/kb_cpr_delay.v
rtl/units/cpr/kb_cpr_derotate.v
rtl/units/cpr/kb_cpr_score_cell.v
rtl/units/cpr/kb_cpr_score_lane.v
rtl/units/cpr/kb_cpr_score_pair.v
rtl/units/cpr/kb_cpr_score.v
rtl/units/cpr/kb_cpr_search.v
rtl/units/cpr/kb_cpr_slip_buf.v
rtl/units/cpr/kb_cpr_turn.v
rtl/units/cpr/kb_cpr_unwrap.v
rtl/units/cpr/kb_cpr_window_slot.v
rtl/units/cpr/kb_cpr_window.v
rtl/units/cpr/kb_cpr_winner.v
rtl/units/dm/kb_dm.v
rtl/units/dm/kb_dm_llr_lane.v
rtl/units/dm/kb_dm_llr.v
rtl/units/dm/kb_dm_pack.v
rtl/units/dm/kb_dm_pack_merge.v
rtl/units/dm/kb_dm_snr.v
rtl/top/kb_rx.v
