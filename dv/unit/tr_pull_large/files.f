-f dv/unit/tr_loop_large/files.f
