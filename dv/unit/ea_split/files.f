-f dv/unit/ea_cma/files.f
dv/unit/ea_split/tb_ea_split.sv
