[tasks]
bmc

[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read -formal -D FORMAL -I. kb_ctl_regs.v
read -formal -D FORMAL -I. kb_ctl_apb_chk.sv ctl_apb.sv
prep -top ctl_apb
memory_map
techmap
opt -fast
# out-of-range selects of the register arrays leave x bits
setundef -anyseq

[files]
../../rtl/include/kb_build.vh
../../rtl/include/kb_enums.vh
../../rtl/include/kb_regs.vh
../../rtl/units/ctl/kb_ctl_regs.v
../checkers/kb_ctl_apb_chk.sv
ctl_apb.sv
