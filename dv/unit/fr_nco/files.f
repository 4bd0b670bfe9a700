rtl/units/fr/kb_fr_nco.v
dv/unit/fr_nco/tb_fr_nco.sv
