rtl/units/fr/kb_fr_nco.v
dv/checkers/kb_fr_nco_chk.sv
dv/unit/fr_nco/tb_fr_nco.sv
