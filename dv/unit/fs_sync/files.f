--unroll-count 2
rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/units/fs/kb_fs_lfsr.v
rtl/units/fs/kb_fs_corr_lane.v
rtl/units/fs/kb_fs_corr_chunk.v
rtl/units/fs/kb_fs_corr.v
rtl/units/fs/kb_fs_track.v
rtl/units/fs/kb_fs_rot.v
rtl/units/fs/kb_fs_frame.v
rtl/units/fs/kb_fs_inv.v
rtl/units/fs/kb_fs.v
dv/checkers/kb_fs_checker.sv
dv/unit/fs_sync/tb_fs_sync.sv
