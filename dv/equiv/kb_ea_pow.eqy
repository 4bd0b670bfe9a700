[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_ea_pow gold/rtl/common/kb_round_sat.v gold/rtl/units/ea/kb_ea_pow.v
prep -top kb_ea_pow
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_ea_pow gate/rtl/common/kb_round_sat.v gate/rtl/units/ea/kb_ea_pow_sq.v gate/rtl/units/ea/kb_ea_pow_tree.v gate/rtl/units/ea/kb_ea_pow.v
prep -top kb_ea_pow
flatten
memory

# the sum of each symbol and the tree levels keep their names inside the tree instance
[match kb_ea_pow]
gold-match ea_pow_mag_s2 u_tree.ea_pow_mag_s2
gold-match /g_level\[(\d+)\]\.sum_q/ u_tree.g_level[\1].sum_q
# the lane bus only renames the inputs, and a partition per bit costs minutes
gold-nomatch ea_pow_lanes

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
