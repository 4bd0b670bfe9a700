-f dv/unit/cpr_bps/files.f
dv/unit/cpr_slip/tb_cpr_slip.sv
