[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_fr_fine --blackboxed-module kb_cmul gold/rtl/common/kb_round_sat.v gold/rtl/common/kb_cmul.v gold/rtl/units/fr/kb_fr_fine.v
prep -top kb_fr_fine
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_fr_fine --blackboxed-module kb_cmul gate/rtl/common/kb_round_sat.v gate/rtl/common/kb_cmul.v gate/rtl/units/fr/kb_fr_fine.v
prep -top kb_fr_fine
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
