rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/units/ea/kb_ea_err.v
dv/unit/ea_err/tb_ea_err.sv
