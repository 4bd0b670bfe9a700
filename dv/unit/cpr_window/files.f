rtl/units/cpr/kb_cpr_window_slot.v
rtl/units/cpr/kb_cpr_window.v
dv/unit/cpr_window/tb_cpr_window.sv
dv/unit/common/build_pair_verdict.sv
