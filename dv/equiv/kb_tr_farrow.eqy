[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_tr_farrow gold/rtl/common/kb_round_sat.v gold/rtl/units/ic/kb_ic_lagrange.v gold/rtl/units/tr/kb_tr_farrow.v
prep -top kb_tr_farrow
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_tr_farrow gate/rtl/common/kb_round_sat.v gate/rtl/units/ic/kb_ic_lagrange.v gate/rtl/units/ic/kb_ic_fir4.v gate/rtl/units/tr/kb_tr_farrow.v
prep -top kb_tr_farrow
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
