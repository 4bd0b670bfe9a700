-f dv/unit/tr_loop/files.f
dv/unit/tr_loop_large/tb_tr_loop_large.sv
