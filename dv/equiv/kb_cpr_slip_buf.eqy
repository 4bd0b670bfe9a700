[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ -GLOG2_LANES=@LOG2_LANES@ --top kb_cpr_slip_buf --blackboxed-module kb_ram_1r1w gold/rtl/common/kb_ram_1r1w.v gold/rtl/common/kb_ram_1r1w_model.v gold/rtl/common/fakeregfile_32x46.v gold/rtl/common/fakeregfile_64x64.v gold/rtl/common/fakeregfile_128x64.v gold/rtl/units/cpr/kb_cpr_turn.v gold/rtl/units/cpr/kb_cpr_slip_buf.v
prep -top kb_cpr_slip_buf
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ -GLOG2_LANES=@LOG2_LANES@ --top kb_cpr_slip_buf --blackboxed-module kb_ram_1r1w gate/rtl/common/kb_ram_1r1w.v gate/rtl/common/kb_ram_1r1w_model.v gate/rtl/common/fakeregfile_32x46.v gate/rtl/common/fakeregfile_64x64.v gate/rtl/common/fakeregfile_128x64.v gate/rtl/units/cpr/kb_cpr_turn.v gate/rtl/units/cpr/kb_cpr_slip_buf.v
prep -top kb_cpr_slip_buf
flatten
# the nets of the new shared module alias the nets of the code it replaced, so their names are hidden to keep one match per net
rename -hide w:*u_turn_*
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
