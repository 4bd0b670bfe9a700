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
