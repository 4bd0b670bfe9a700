[tasks]
b8
b9
b32

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read -formal -D FORMAL kb_cpr_unwrap.v
read -formal -D FORMAL kb_cpr_unwrap_chk.sv cpr_unwrap.sv
b8: chparam -set ANGLES 8 cpr_unwrap
b9: chparam -set ANGLES 9 cpr_unwrap
b32: chparam -set ANGLES 32 cpr_unwrap
prep -top cpr_unwrap

[files]
../../rtl/units/cpr/kb_cpr_unwrap.v
../checkers/kb_cpr_unwrap_chk.sv
cpr_unwrap.sv
