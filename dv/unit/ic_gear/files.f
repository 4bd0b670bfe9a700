+incdir+dv/unit/common
rtl/common/kb_round_sat.v
rtl/units/ic/kb_ic_sum.v
rtl/units/ic/kb_ic_lagrange.v
rtl/units/ic/kb_ic_fir4.v
rtl/units/ic/kb_ic_deskew.v
rtl/units/ic/kb_ic_dc.v
rtl/units/ic/kb_ic_pol.v
rtl/units/ic/kb_ic_pol_sample.v
rtl/units/ic/kb_ic.v
dv/checkers/kb_ic_chk.sv
dv/unit/ic_gear/tb_ic_gear.sv
