+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_cma/tb_ea_cma.sv
