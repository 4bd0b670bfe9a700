rtl/common/kb_round_sat.v
dv/unit/round_sat/tb_round_sat.sv
