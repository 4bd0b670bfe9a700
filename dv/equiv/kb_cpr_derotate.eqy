[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ --top kb_cpr_derotate --blackboxed-module kb_cmul --blackboxed-module kb_cpr_dd gold/rtl/common/kb_round_sat.v gold/rtl/common/kb_cmul.v gold/rtl/common/kb_cordic.v gold/rtl/units/cpr/kb_cpr_dd.v gold/rtl/units/cpr/kb_cpr_turn.v gold/rtl/units/cpr/kb_cpr_derotate.v
prep -top kb_cpr_derotate
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ --top kb_cpr_derotate --blackboxed-module kb_cmul --blackboxed-module kb_cpr_dd gate/rtl/common/kb_round_sat.v gate/rtl/common/kb_cmul.v gate/rtl/common/kb_cordic.v gate/rtl/units/cpr/kb_cpr_dd.v gate/rtl/units/cpr/kb_cpr_turn.v gate/rtl/units/cpr/kb_cpr_derotate.v
prep -top kb_cpr_derotate
flatten
# the nets of the new shared module alias the nets of the code it replaced, so their names are hidden to keep one match per net
rename -hide w:*u_turn*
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
