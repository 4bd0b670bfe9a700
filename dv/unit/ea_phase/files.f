-f dv/unit/ea_cma/files.f
dv/unit/ea_phase/tb_ea_phase.sv
