-f dv/unit/ea_cma/files.f
dv/unit/ea_dd/tb_ea_dd.sv
