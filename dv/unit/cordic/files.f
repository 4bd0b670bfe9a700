rtl/common/kb_round_sat.v
rtl/common/kb_cordic.v
dv/unit/cordic/tb_cordic.sv
