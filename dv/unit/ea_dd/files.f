+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_dd/tb_ea_dd.sv
