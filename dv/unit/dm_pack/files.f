rtl/common/kb_round_sat.v
rtl/common/kb_add_tree.v
rtl/units/dm/kb_dm_snr.v
rtl/units/dm/kb_dm_llr_lane.v
rtl/units/dm/kb_dm_llr.v
rtl/units/dm/kb_dm_pack.v
rtl/units/dm/kb_dm_pack_merge.v
rtl/units/dm/kb_dm.v
dv/checkers/kb_dm_pack_checker.sv
dv/checkers/kb_dm_llr_checker.sv
dv/unit/dm_pack/tb_dm_pack.sv
