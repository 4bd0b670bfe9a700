--unroll-count 2
rtl/common/kb_round_sat.v
rtl/common/kb_cmul.v
rtl/common/kb_cordic.v
rtl/units/fr/kb_fr_nco.v
rtl/units/fr/kb_fr_phasor.v
rtl/units/fr/kb_fr_derotate.v
rtl/units/fr/kb_fr_recip.v
rtl/units/fr/kb_fr_est.v
rtl/units/fr/kb_fr_fine.v
rtl/units/fr/kb_fr.v
dv/checkers/kb_fr_checker.sv
dv/unit/fr_acq/tb_fr_acq.sv
