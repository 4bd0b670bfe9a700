rtl/units/fs/kb_fs_rot.v
dv/unit/fs_rot/tb_fs_rot.sv
dv/unit/common/build_pair_verdict.sv
