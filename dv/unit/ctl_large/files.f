-f dv/unit/ctl/files.f
dv/unit/ctl_large/tb_ctl_large.sv
