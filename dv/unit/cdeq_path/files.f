-fno-inline
rtl/common/kb_cmul.v
rtl/common/kb_round_sat.v
rtl/common/kb_cordic.v
rtl/units/fft/kb_fft_twiddle.v
rtl/units/fft/kb_fft_butterfly.v
rtl/units/fft/kb_fft_core.v
rtl/units/fft/kb_fft.v
rtl/units/cd/kb_cd_block.v
rtl/units/cd/kb_cd_coef.v
rtl/units/cd/kb_cd_mult.v
rtl/units/cd/kb_cd.v
rtl/units/eq/kb_eq_bfly.v
rtl/units/eq/kb_eq_fold.v
rtl/units/eq/kb_eq_pair.v
rtl/units/eq/kb_eq_ifft.v
rtl/units/eq/kb_eq.v
dv/checkers/kb_cd_chk.sv
dv/checkers/kb_cdeq_pipe_chk.sv
dv/unit/cdeq_path/tb_cdeq_path.sv
