rtl/common/kb_round_sat.v
rtl/common/kb_cordic.v
rtl/units/cd/kb_cd_coef.v
dv/checkers/kb_cd_chk.sv
dv/unit/cd_coef/tb_cd_coef.sv
