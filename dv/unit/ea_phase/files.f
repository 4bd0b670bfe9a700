+incdir+dv/unit/common
-f dv/unit/common/ea_rtl.f
dv/unit/ea_cma/tb_ea_cma.sv
dv/unit/ea_phase/tb_ea_phase.sv
