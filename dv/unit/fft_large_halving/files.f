+incdir+dv/unit/common
rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/units/fft/kb_fft_butterfly.v
rtl/units/fft/kb_fft_twiddle.v
rtl/units/fft/kb_fft_core.v
rtl/units/fft/kb_fft.v
dv/checkers/kb_fft_checker.sv
dv/unit/fft/fft_driver.sv
dv/unit/fft_large/tb_fft_large.sv
