rtl/common/kb_round_sat.v
rtl/units/ic/kb_ic_lagrange.v
rtl/units/ic/kb_ic_fir4.v
rtl/units/tr/kb_tr_farrow.v
dv/unit/tr_farrow/tb_tr_farrow.sv
