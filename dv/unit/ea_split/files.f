+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_split/tb_ea_split.sv
