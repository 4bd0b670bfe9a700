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
