rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/common/kb_ram_1r1w_model.v
rtl/common/kb_ram_1r1w.v
rtl/units/fft/kb_fft_butterfly.v
rtl/units/fft/kb_fft_twiddle.v
rtl/units/fft/kb_fft_core.v
rtl/units/fft/kb_fft.v
rtl/units/eq/kb_eq_bfly.v
rtl/units/eq/kb_eq_fold.v
rtl/units/eq/kb_eq_pair.v
rtl/units/eq/kb_eq_ifft.v
rtl/units/eq/kb_eq.v
rtl/units/ea/kb_ea_err.v
rtl/units/ea/kb_ea_dd.v
rtl/units/ea/kb_ea_etx.v
rtl/units/ea/kb_ea_xdly.v
rtl/units/ea/kb_ea_grad.v
rtl/units/ea/kb_ea_coef_bin.v
rtl/units/ea/kb_ea_coef.v
rtl/units/ea/kb_ea_cons.v
rtl/units/ea/kb_ea_center_tap.v
rtl/units/ea/kb_ea_center.v
rtl/units/ea/kb_ea_pmd.v
rtl/units/ea/kb_ea_sing_det.v
rtl/units/ea/kb_ea_sing_norm.v
rtl/units/ea/kb_ea_sing.v
rtl/units/ea/kb_ea_pow_sq.v
rtl/units/ea/kb_ea_pow_tree.v
rtl/units/ea/kb_ea_pow.v
rtl/units/ea/kb_ea.v
dv/checkers/kb_ea_checker.sv
