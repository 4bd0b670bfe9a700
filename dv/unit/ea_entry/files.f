-f dv/unit/ea_cma/files.f
dv/unit/ea_entry/tb_ea_entry.sv
