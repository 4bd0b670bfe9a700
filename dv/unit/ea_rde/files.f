+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_rde/tb_ea_rde.sv
