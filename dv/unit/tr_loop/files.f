+incdir+dv/unit/common
rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/units/ic/kb_ic_sum.v
rtl/units/ic/kb_ic_lagrange.v
rtl/units/ic/kb_ic_fir4.v
rtl/units/tr/kb_tr_farrow.v
rtl/units/tr/kb_tr_detector.v
rtl/units/tr/kb_tr_loop.v
rtl/units/tr/kb_tr_slope.v
rtl/units/tr/kb_tr_slope_bank.v
rtl/units/tr/kb_tr_slope_lane.v
rtl/units/tr/kb_tr.v
dv/checkers/kb_tr_chk.sv
dv/unit/tr_loop/tb_tr_loop.sv
