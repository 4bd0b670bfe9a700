[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ --top kb_dm_pack gold/rtl/units/dm/kb_dm_pack.v
prep -top kb_dm_pack
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ --top kb_dm_pack gate/rtl/units/dm/kb_dm_pack_merge.v gate/rtl/units/dm/kb_dm_pack.v
prep -top kb_dm_pack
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
