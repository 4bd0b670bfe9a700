-f dv/unit/ea_cma/files.f
dv/unit/ea_ctl/tb_ea_ctl.sv
