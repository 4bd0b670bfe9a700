rtl/common/kb_round_sat.v
rtl/units/ea/kb_ea_pow_sq.v
rtl/units/ea/kb_ea_pow_tree.v
rtl/units/ea/kb_ea_pow.v
dv/unit/ea_pow/tb_ea_pow.sv
