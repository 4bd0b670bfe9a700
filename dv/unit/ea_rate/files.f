rtl/units/ea/kb_ea_coef_bin.v
rtl/units/ea/kb_ea_coef.v
dv/unit/ea_rate/tb_ea_rate.sv
