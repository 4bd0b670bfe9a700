rtl/units/ea/kb_ea_pmd.v
dv/unit/ea_dgd/tb_ea_dgd.sv
