[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ --top kb_dm_llr gold/rtl/common/kb_round_sat.v gold/rtl/units/dm/kb_dm_llr.v
prep -top kb_dm_llr
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ --top kb_dm_llr gate/rtl/common/kb_round_sat.v gate/rtl/units/dm/kb_dm_llr_lane.v gate/rtl/units/dm/kb_dm_llr.v
prep -top kb_dm_llr
flatten
memory

# Each partition goes to k-induction of depth 5 with bitwuzla, then to property directed reachability.
# The sat strategy is left out. Its undefined initial state and defined formal values cannot both hold
# once the former version has a register in the partition, so it passes such a partition unchecked.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

[strategy pdr]
use sby
engine abc pdr
