[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ --top kb_dm_llr gold/rtl/common/kb_round_sat.v gold/rtl/units/dm/kb_dm_llr.v
prep -top kb_dm_llr
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ --top kb_dm_llr gate/rtl/common/kb_round_sat.v gate/rtl/units/dm/kb_dm_llr.v
prep -top kb_dm_llr
flatten
memory

# Most partitions are plain logic between matched registers, so the fast solver goes first. It
# gives up on a wide product after a minute and leaves it to the word-level solver.
[strategy sat]
use sat
depth 5
timeout 60

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

# a partition whose unmatched registers hold no k-inductive invariant goes to property directed reachability
[strategy pdr]
use sby
engine abc pdr
