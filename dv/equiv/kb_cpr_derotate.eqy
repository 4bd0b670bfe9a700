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
