+incdir+dv/unit/common
rtl/units/ea/kb_ea_coef_bin.v
rtl/units/ea/kb_ea_coef.v
rtl/units/ea/kb_ea_sing_det.v
rtl/units/ea/kb_ea_sing_norm.v
rtl/units/ea/kb_ea_sing.v
dv/unit/ea_sing/tb_ea_sing.sv
