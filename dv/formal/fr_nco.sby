[tasks]
s8
s16

[options]
mode bmc
s8: depth 10
s16: depth 6

[engines]
smtbmc yices

[script]
read -formal -D FORMAL -I. kb_fr_nco.v
read -formal -D FORMAL kb_fr_nco_chk.sv fr_nco.sv
s8: chparam -set S 8 fr_nco
s16: chparam -set S 16 fr_nco
prep -top fr_nco

[files]
../../rtl/include/kb_build.vh
../../rtl/include/kb_widths.vh
../../rtl/units/fr/kb_fr_nco.v
../checkers/kb_fr_nco_chk.sv
fr_nco.sv
