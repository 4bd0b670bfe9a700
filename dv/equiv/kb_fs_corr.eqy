[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ -GLANE_W=@LOG2_LANES@ --top kb_fs_corr gold/rtl/common/kb_round_sat.v gold/rtl/common/kb_cmul.v gold/rtl/units/fs/kb_fs_corr.v
prep -top kb_fs_corr
flatten
memory
# every position shares the wide pipeline registers, which would put all positions in one partition
splitcells

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ -GLANE_W=@LOG2_LANES@ --top kb_fs_corr gate/rtl/common/kb_round_sat.v gate/rtl/common/kb_cmul.v gate/rtl/units/fs/kb_fs_corr_lane.v gate/rtl/units/fs/kb_fs_corr_chunk.v gate/rtl/units/fs/kb_fs_corr.v
prep -top kb_fs_corr
flatten
memory
splitcells

# the registers of each lane keep their names inside the lane instance
[match kb_fs_corr]
gold-match /g_diff\[(\d+)\]\.u_diff\.(cmul_s1_\w+)/ g_diff[\1].u_lane.u_diff.\2
gold-match /g_diff\[(\d+)\]\.(sq_re_s1|sq_im_s1)/ g_diff[\1].u_lane.\2
# the window only renames two registers, and a partition per bit costs minutes
gold-nomatch corr_window

# wide plain logic goes in one partition per signal
[collect kb_fs_corr]
join corr_d_s2
join corr_d_prev
join corr_metric_s8
join corr_metric_s9
join corr_hit_s9
join corr_lane_best
join corr_lane_best_s10
join final_tree
join corr_pow_tree
join lane_cand

# The metric of a position is reached through four pipeline registers of its block that have no
# match by name. The sat strategy is left out because it passes a partition with a former register
# unchecked.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

# a partition whose unmatched registers hold no k-inductive invariant goes to property directed reachability
[strategy pdr]
use sby
engine abc pdr
