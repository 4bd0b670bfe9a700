[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_ea_coef gold/rtl/units/ea/kb_ea_coef.v
prep -top kb_ea_coef
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_ea_coef gate/rtl/units/ea/kb_ea_coef.v
prep -top kb_ea_coef
flatten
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
