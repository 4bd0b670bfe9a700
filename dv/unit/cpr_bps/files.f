dv/unit/cpr_bps/cpr.vlt
rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/common/kb_cordic.v
rtl/units/fr/kb_fr_phasor.v
rtl/common/kb_ram_1r1w_model.v
rtl/common/kb_ram_1r1w.v
rtl/units/cpr/kb_cpr_angles.v
rtl/units/cpr/kb_cpr_coef.v
rtl/units/cpr/kb_cpr_score_cell.v
rtl/units/cpr/kb_cpr_score_lane.v
rtl/units/cpr/kb_cpr_score_pair.v
rtl/units/cpr/kb_cpr_score.v
rtl/units/cpr/kb_cpr_search.v
rtl/units/cpr/kb_cpr_window_slot.v
rtl/units/cpr/kb_cpr_window.v
rtl/units/cpr/kb_cpr_winner.v
rtl/units/cpr/kb_cpr_unwrap.v
rtl/units/cpr/kb_cpr_dd.v
rtl/units/cpr/kb_cpr_delay.v
rtl/units/cpr/kb_cpr_turn.v
rtl/units/cpr/kb_cpr_derotate.v
rtl/units/cpr/kb_cpr_anchor.v
rtl/units/cpr/kb_cpr_slip_buf.v
rtl/units/cpr/kb_cpr.v
dv/checkers/kb_cpr_slip_checker.sv
dv/checkers/kb_cpr_unwrap_chk.sv
dv/checkers/kb_ram_map_chk.sv
dv/unit/cpr_bps/cpr_bench.sv
dv/unit/cpr_bps/tb_cpr_bps.sv
