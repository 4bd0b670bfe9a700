rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/units/ic/kb_ic_sum.v
rtl/units/tr/kb_tr_detector.v
rtl/units/tr/kb_tr_slope.v
rtl/units/tr/kb_tr_slope_bank.v
rtl/units/tr/kb_tr_slope_lane.v
dv/checkers/kb_tr_slope_chk.sv
dv/unit/tr_slope/tb_tr_slope.sv
