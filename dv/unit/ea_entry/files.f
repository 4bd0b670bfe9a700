+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_entry/tb_ea_entry.sv
