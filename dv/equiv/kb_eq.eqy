# kb_eq_ifft is unchanged and enters as a black box, so the fold outputs are compared at its inputs.
[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_eq --blackboxed-module kb_eq_ifft gold/rtl/common/kb_round_sat.v gold/rtl/common/kb_cmul.v gold/rtl/units/fft/kb_fft_butterfly.v gold/rtl/units/fft/kb_fft_twiddle.v gold/rtl/units/fft/kb_fft_core.v gold/rtl/units/fft/kb_fft.v gold/rtl/units/eq/kb_eq_ifft.v gold/rtl/units/eq/kb_eq_bfly.v gold/rtl/units/eq/kb_eq_fold.v gold/rtl/units/eq/kb_eq.v
prep -top kb_eq
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_eq --blackboxed-module kb_eq_ifft gate/rtl/common/kb_round_sat.v gate/rtl/common/kb_cmul.v gate/rtl/units/fft/kb_fft_butterfly.v gate/rtl/units/fft/kb_fft_twiddle.v gate/rtl/units/fft/kb_fft_core.v gate/rtl/units/fft/kb_fft.v gate/rtl/units/eq/kb_eq_ifft.v gate/rtl/units/eq/kb_eq_bfly.v gate/rtl/units/eq/kb_eq_fold.v gate/rtl/units/eq/kb_eq_pair.v gate/rtl/units/eq/kb_eq.v
prep -top kb_eq
flatten
memory

# The products of bin k and of bin k + NFFT/2 now sit in pair k. The map of the upper half is written
# out for 32 lanes (128 bins), so at another lane count those products stay unmatched.
[match kb_eq]
gold-match /u_bfly\.g_bin\[(\d|[1-5]\d|6[0-3])\]\.(u_mul_\w+)\.(\w+)/ g_pair[\1].u_pair.u_low.\2.\3
gold-match /u_bfly\.g_bin\[64\]\.(u_mul_\w+)\.(\w+)/ g_pair[0].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[65\]\.(u_mul_\w+)\.(\w+)/ g_pair[1].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[66\]\.(u_mul_\w+)\.(\w+)/ g_pair[2].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[67\]\.(u_mul_\w+)\.(\w+)/ g_pair[3].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[68\]\.(u_mul_\w+)\.(\w+)/ g_pair[4].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[69\]\.(u_mul_\w+)\.(\w+)/ g_pair[5].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[70\]\.(u_mul_\w+)\.(\w+)/ g_pair[6].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[71\]\.(u_mul_\w+)\.(\w+)/ g_pair[7].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[72\]\.(u_mul_\w+)\.(\w+)/ g_pair[8].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[73\]\.(u_mul_\w+)\.(\w+)/ g_pair[9].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[74\]\.(u_mul_\w+)\.(\w+)/ g_pair[10].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[75\]\.(u_mul_\w+)\.(\w+)/ g_pair[11].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[76\]\.(u_mul_\w+)\.(\w+)/ g_pair[12].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[77\]\.(u_mul_\w+)\.(\w+)/ g_pair[13].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[78\]\.(u_mul_\w+)\.(\w+)/ g_pair[14].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[79\]\.(u_mul_\w+)\.(\w+)/ g_pair[15].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[80\]\.(u_mul_\w+)\.(\w+)/ g_pair[16].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[81\]\.(u_mul_\w+)\.(\w+)/ g_pair[17].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[82\]\.(u_mul_\w+)\.(\w+)/ g_pair[18].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[83\]\.(u_mul_\w+)\.(\w+)/ g_pair[19].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[84\]\.(u_mul_\w+)\.(\w+)/ g_pair[20].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[85\]\.(u_mul_\w+)\.(\w+)/ g_pair[21].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[86\]\.(u_mul_\w+)\.(\w+)/ g_pair[22].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[87\]\.(u_mul_\w+)\.(\w+)/ g_pair[23].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[88\]\.(u_mul_\w+)\.(\w+)/ g_pair[24].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[89\]\.(u_mul_\w+)\.(\w+)/ g_pair[25].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[90\]\.(u_mul_\w+)\.(\w+)/ g_pair[26].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[91\]\.(u_mul_\w+)\.(\w+)/ g_pair[27].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[92\]\.(u_mul_\w+)\.(\w+)/ g_pair[28].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[93\]\.(u_mul_\w+)\.(\w+)/ g_pair[29].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[94\]\.(u_mul_\w+)\.(\w+)/ g_pair[30].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[95\]\.(u_mul_\w+)\.(\w+)/ g_pair[31].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[96\]\.(u_mul_\w+)\.(\w+)/ g_pair[32].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[97\]\.(u_mul_\w+)\.(\w+)/ g_pair[33].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[98\]\.(u_mul_\w+)\.(\w+)/ g_pair[34].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[99\]\.(u_mul_\w+)\.(\w+)/ g_pair[35].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[100\]\.(u_mul_\w+)\.(\w+)/ g_pair[36].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[101\]\.(u_mul_\w+)\.(\w+)/ g_pair[37].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[102\]\.(u_mul_\w+)\.(\w+)/ g_pair[38].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[103\]\.(u_mul_\w+)\.(\w+)/ g_pair[39].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[104\]\.(u_mul_\w+)\.(\w+)/ g_pair[40].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[105\]\.(u_mul_\w+)\.(\w+)/ g_pair[41].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[106\]\.(u_mul_\w+)\.(\w+)/ g_pair[42].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[107\]\.(u_mul_\w+)\.(\w+)/ g_pair[43].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[108\]\.(u_mul_\w+)\.(\w+)/ g_pair[44].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[109\]\.(u_mul_\w+)\.(\w+)/ g_pair[45].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[110\]\.(u_mul_\w+)\.(\w+)/ g_pair[46].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[111\]\.(u_mul_\w+)\.(\w+)/ g_pair[47].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[112\]\.(u_mul_\w+)\.(\w+)/ g_pair[48].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[113\]\.(u_mul_\w+)\.(\w+)/ g_pair[49].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[114\]\.(u_mul_\w+)\.(\w+)/ g_pair[50].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[115\]\.(u_mul_\w+)\.(\w+)/ g_pair[51].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[116\]\.(u_mul_\w+)\.(\w+)/ g_pair[52].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[117\]\.(u_mul_\w+)\.(\w+)/ g_pair[53].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[118\]\.(u_mul_\w+)\.(\w+)/ g_pair[54].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[119\]\.(u_mul_\w+)\.(\w+)/ g_pair[55].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[120\]\.(u_mul_\w+)\.(\w+)/ g_pair[56].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[121\]\.(u_mul_\w+)\.(\w+)/ g_pair[57].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[122\]\.(u_mul_\w+)\.(\w+)/ g_pair[58].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[123\]\.(u_mul_\w+)\.(\w+)/ g_pair[59].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[124\]\.(u_mul_\w+)\.(\w+)/ g_pair[60].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[125\]\.(u_mul_\w+)\.(\w+)/ g_pair[61].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[126\]\.(u_mul_\w+)\.(\w+)/ g_pair[62].u_pair.u_high.\1.\2
gold-match /u_bfly\.g_bin\[127\]\.(u_mul_\w+)\.(\w+)/ g_pair[63].u_pair.u_high.\1.\2
gold-match u_bfly.eq_bf_valid_s1 eq_bf_valid_s1
gold-match u_bfly.eq_bf_valid_s2 eq_bf_valid_s2
gold-match u_bfly.out_sat eq_bf_sat
gold-match u_fold.eq_fold_valid_s1 eq_fold_valid_s1
gold-match u_fold.out_valid eq_fold_valid
gold-match u_fold.out_sat eq_fold_sat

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
