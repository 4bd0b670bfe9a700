rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
dv/unit/cmul/tb_cmul.sv
