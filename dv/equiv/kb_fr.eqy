[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_fr --blackboxed-module kb_fr_est --blackboxed-module kb_fr_fine --blackboxed-module kb_fr_nco --blackboxed-module kb_fr_recip gold/rtl/common/kb_round_sat.v gold/rtl/common/kb_cmul.v gold/rtl/units/fr/kb_fr_est.v gold/rtl/units/fr/kb_fr_fine.v gold/rtl/units/fr/kb_fr_nco.v gold/rtl/units/fr/kb_fr_recip.v gold/rtl/units/fr/kb_fr_phasor.v box/kb_cordic_box.v gold/rtl/units/fr/kb_fr.v
prep -top kb_fr
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_fr --blackboxed-module kb_fr_est --blackboxed-module kb_fr_fine --blackboxed-module kb_fr_nco --blackboxed-module kb_fr_recip gate/rtl/common/kb_round_sat.v gate/rtl/common/kb_cmul.v gate/rtl/units/fr/kb_fr_est.v gate/rtl/units/fr/kb_fr_fine.v gate/rtl/units/fr/kb_fr_nco.v gate/rtl/units/fr/kb_fr_recip.v gate/rtl/units/fr/kb_fr_phasor.v box/kb_cordic_box.v gate/rtl/units/fr/kb_fr_derotate.v gate/rtl/units/fr/kb_fr.v
prep -top kb_fr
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
