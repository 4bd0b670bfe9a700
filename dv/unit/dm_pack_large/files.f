rtl/units/dm/kb_dm_pack.v
rtl/units/dm/kb_dm_pack_merge.v
dv/checkers/kb_dm_pack_checker.sv
dv/unit/dm_pack_large/tb_dm_pack_large.sv
dv/unit/common/build_pair_verdict.sv
