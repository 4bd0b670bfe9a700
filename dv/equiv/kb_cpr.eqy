# Every submodule that both versions have enters as a black box, so only the connections that
# moved into kb_cpr_search and the coefficient pick of kb_cpr_coef are compared. kb_cpr_angles and
# kb_cordic hold real constants and are read as port-only copies.
[gold]
read_slang --std 1364-2005 -Igold/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_cpr --blackboxed-module kb_cpr_anchor --blackboxed-module kb_cpr_dd --blackboxed-module kb_cpr_derotate --blackboxed-module kb_cpr_slip_buf --blackboxed-module kb_cpr_unwrap --blackboxed-module kb_cpr_winner --blackboxed-module kb_cpr_score --blackboxed-module kb_cpr_window --blackboxed-module kb_ram_1r1w --blackboxed-module kb_cmul --blackboxed-module kb_round_sat --blackboxed-module kb_fr_phasor --blackboxed-module kb_cpr_turn gold/rtl/common/kb_round_sat.v gold/rtl/common/kb_cmul.v gold/rtl/common/kb_ram_1r1w.v gold/rtl/common/kb_ram_1r1w_model.v gold/rtl/common/fakeregfile_32x46.v gold/rtl/common/fakeregfile_64x64.v gold/rtl/common/fakeregfile_128x64.v gold/rtl/units/fr/kb_fr_phasor.v gold/rtl/units/cpr/kb_cpr_anchor.v gold/rtl/units/cpr/kb_cpr_dd.v gold/rtl/units/cpr/kb_cpr_derotate.v gold/rtl/units/cpr/kb_cpr_slip_buf.v gold/rtl/units/cpr/kb_cpr_unwrap.v gold/rtl/units/cpr/kb_cpr_winner.v gold/rtl/units/cpr/kb_cpr_score_cell.v gold/rtl/units/cpr/kb_cpr_score_pair.v gold/rtl/units/cpr/kb_cpr_score_lane.v gold/rtl/units/cpr/kb_cpr_score.v gold/rtl/units/cpr/kb_cpr_window_slot.v gold/rtl/units/cpr/kb_cpr_window.v gold/rtl/units/cpr/kb_cpr_turn.v box/kb_cpr_angles_box.v box/kb_cordic_box.v gold/rtl/units/cpr/kb_cpr.v
prep -top kb_cpr
flatten
memory

[gate]
read_slang --std 1364-2005 -Igate/rtl/include -GSYMS_PER_CLK=@LANES@ --top kb_cpr --blackboxed-module kb_cpr_anchor --blackboxed-module kb_cpr_dd --blackboxed-module kb_cpr_derotate --blackboxed-module kb_cpr_slip_buf --blackboxed-module kb_cpr_unwrap --blackboxed-module kb_cpr_winner --blackboxed-module kb_cpr_score --blackboxed-module kb_cpr_window --blackboxed-module kb_ram_1r1w --blackboxed-module kb_cmul --blackboxed-module kb_round_sat --blackboxed-module kb_fr_phasor --blackboxed-module kb_cpr_turn gate/rtl/common/kb_round_sat.v gate/rtl/common/kb_cmul.v gate/rtl/common/kb_ram_1r1w.v gate/rtl/common/kb_ram_1r1w_model.v gate/rtl/common/fakeregfile_32x46.v gate/rtl/common/fakeregfile_64x64.v gate/rtl/common/fakeregfile_128x64.v gate/rtl/units/fr/kb_fr_phasor.v gate/rtl/units/cpr/kb_cpr_anchor.v gate/rtl/units/cpr/kb_cpr_dd.v gate/rtl/units/cpr/kb_cpr_derotate.v gate/rtl/units/cpr/kb_cpr_slip_buf.v gate/rtl/units/cpr/kb_cpr_unwrap.v gate/rtl/units/cpr/kb_cpr_winner.v gate/rtl/units/cpr/kb_cpr_score_cell.v gate/rtl/units/cpr/kb_cpr_score_pair.v gate/rtl/units/cpr/kb_cpr_score_lane.v gate/rtl/units/cpr/kb_cpr_score.v gate/rtl/units/cpr/kb_cpr_window_slot.v gate/rtl/units/cpr/kb_cpr_window.v gate/rtl/units/cpr/kb_cpr_turn.v box/kb_cpr_angles_box.v box/kb_cordic_box.v gate/rtl/units/cpr/kb_cpr_search.v gate/rtl/units/cpr/kb_cpr_coef.v gate/rtl/units/cpr/kb_cpr.v
prep -top kb_cpr
flatten
# the ports of the new module alias the nets that they connect
rename -hide w:g_pol*.u_search.* w:u_coef.*
memory

# the search instances of each polarization moved one level down
[match kb_cpr]
gold-match /g_pol\[(\d+)\]\.(u_score|u_window|g_winner\[\d+\]\.u_winner)/ g_pol[\1].u_search.\2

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
