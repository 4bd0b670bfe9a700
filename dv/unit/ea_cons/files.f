+incdir+dv/unit/common
rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/units/fft/kb_fft_butterfly.v
rtl/units/fft/kb_fft_twiddle.v
rtl/units/fft/kb_fft_core.v
rtl/units/fft/kb_fft.v
rtl/units/ea/kb_ea_coef_bin.v
rtl/units/ea/kb_ea_coef.v
rtl/units/ea/kb_ea_cons.v
dv/unit/ea_cons/tb_ea_cons.sv
