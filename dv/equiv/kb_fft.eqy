# The transform is proved at 16 points, the smallest size that has the first stage pair and four
# quarter transforms, and not at the lane count, because its size does not follow the lanes.
[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GNPTS=16 --top kb_fft gold/rtl/common/kb_round_sat.v gold/rtl/common/kb_cmul.v gold/rtl/units/fft/kb_fft_butterfly.v gold/rtl/units/fft/kb_fft_twiddle.v gold/rtl/units/fft/kb_fft.v
prep -top kb_fft
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GNPTS=16 --top kb_fft gate/rtl/common/kb_round_sat.v gate/rtl/common/kb_cmul.v gate/rtl/units/fft/kb_fft_butterfly.v gate/rtl/units/fft/kb_fft_twiddle.v gate/rtl/units/fft/kb_fft_core.v gate/rtl/units/fft/kb_fft.v
prep -top kb_fft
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
