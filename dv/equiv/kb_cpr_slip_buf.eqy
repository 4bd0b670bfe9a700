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
