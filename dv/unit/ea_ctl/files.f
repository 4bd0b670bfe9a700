+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_ctl/tb_ea_ctl.sv
