+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_dd/tb_ea_dd.sv
dv/unit/ea_qam/tb_ea_qam.sv
