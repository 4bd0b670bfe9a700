[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GLANES=@LANES@ -GLOG2_LANES=@LOG2_LANES@ --top kb_cpr_window gold/rtl/units/cpr/kb_cpr_window.v
prep -top kb_cpr_window
flatten
memory
# narrows the shift amounts of the former version from 32 bits to the bits that can be set
wreduce t:$mul t:$shr
opt_clean

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GLANES=@LANES@ -GLOG2_LANES=@LOG2_LANES@ --top kb_cpr_window gate/rtl/units/cpr/kb_cpr_window_slot.v gate/rtl/units/cpr/kb_cpr_window.v
prep -top kb_cpr_window
flatten
memory

# Matching every named net cuts the 16,384-bit lane vectors into about 276,000 one-bit partitions at
# 32 lanes, far more than the time limit allows. Only the ports, the clamped amounts and the registers
# are matched, and each is proved as one word-level partition.
[match *]
nodefault
gold-match advance
gold-match clk
gold-match rst_n
gold-match score
gold-match win
gold-match window
gold-match win_right_amount
gold-match win_left_amount
gold-match /g_level\[\d+\]\.g_reg\.sum_q/
gold-match win_carry
gold-match win_next
gold-match win_cur
gold-match win_prev
gold-match win_right_q
gold-match win_left_q
gold-match win_sum_q

[partition *]
merge window window
merge win_right_amount win_right_amount
merge win_left_amount win_left_amount
merge /(g_level\[\d+\]\.g_reg\.sum_q)/ \1
merge win_carry win_carry
merge win_next win_next
merge win_cur win_cur
merge win_prev win_prev
merge win_right_q win_right_q
merge win_left_q win_left_q
merge win_sum_q win_sum_q

# Every register is a match point, so each partition is combinational and one step decides it. The
# bit-level solver ran past a minute on one level of the lane prefix, so it is left out and bitwuzla goes first.
[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla

[strategy pdr]
use sby
engine abc pdr
