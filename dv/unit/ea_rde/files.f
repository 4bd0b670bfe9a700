-f dv/unit/ea_cma/files.f
dv/unit/ea_rde/tb_ea_rde.sv
