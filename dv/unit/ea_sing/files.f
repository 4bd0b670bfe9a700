+incdir+dv/unit/common
rtl/units/ea/kb_ea_coef.v
rtl/units/ea/kb_ea_sing.v
dv/unit/ea_sing/tb_ea_sing.sv
