[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ --top kb_fs_rot gold/rtl/units/fs/kb_fs_rot.v
prep -top kb_fs_rot
flatten
memory
# narrows the shift amount of the former version from 32 bits to the bits that can be set
wreduce t:$mul t:$shr
opt_clean

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ --top kb_fs_rot gate/rtl/units/fs/kb_fs_rot.v
prep -top kb_fs_rot
flatten
memory

# Each output bit would otherwise be a partition of its own holding the whole shift of the former
# version, so the output register is proved as one partition.
[partition *]
merge out_data out_data

# Every register is a match point, so each partition is combinational and one step decides it. The
# sat strategy is left out because it passes a partition with a former register unchecked.
[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla

[strategy pdr]
use sby
engine abc pdr
