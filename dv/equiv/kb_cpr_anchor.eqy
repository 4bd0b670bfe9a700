# kb_cordic is unchanged, and it enters both versions as a port-only black box because the
# frontend cannot black-box a module with real-valued constants
[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ -GLOG2_LANES=@LOG2_LANES@ --top kb_cpr_anchor --blackboxed-module kb_round_sat gold/rtl/common/kb_round_sat.v box/kb_cordic_box.v gold/rtl/units/cpr/kb_cpr_anchor.v
prep -top kb_cpr_anchor
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ -GLOG2_LANES=@LOG2_LANES@ --top kb_cpr_anchor --blackboxed-module kb_round_sat gate/rtl/common/kb_round_sat.v box/kb_cordic_box.v gate/rtl/units/cpr/kb_cpr_anchor.v
prep -top kb_cpr_anchor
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
