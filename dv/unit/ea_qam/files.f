-f dv/unit/ea_cma/files.f
dv/unit/ea_dd/tb_ea_dd.sv
dv/unit/ea_qam/tb_ea_qam.sv
