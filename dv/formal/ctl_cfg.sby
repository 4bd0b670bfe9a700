[tasks]
path

[options]
multiclock on
mode bmc
depth 28

[engines]
abc bmc3

[script]
read -formal -D FORMAL -I. kb_rst_sync.v kb_bit_sync.v kb_bundle_cdc.v kb_pulse_cdc.v
read -formal -D FORMAL -I. kb_ctl_regs.v kb_ctl_scan.v kb_ctl_cfg.v kb_ctl_seq.v kb_ctl_mon.v kb_ctl.v
read -formal -D FORMAL kb_ctl_cfg_path_chk.sv ctl_cfg.sv
prep -top ctl_cfg
memory_map
techmap
opt -fast
# out-of-range selects of the register arrays leave x bits
setundef -anyseq

[files]
../../rtl/include/kb_build.vh
../../rtl/include/kb_enums.vh
../../rtl/include/kb_regs.vh
../../rtl/include/kb_widths.vh
../../rtl/common/kb_rst_sync.v
../../rtl/common/kb_bit_sync.v
../../rtl/common/kb_bundle_cdc.v
../../rtl/common/kb_pulse_cdc.v
../../rtl/units/ctl/kb_ctl_regs.v
../../rtl/units/ctl/kb_ctl_scan.v
../../rtl/units/ctl/kb_ctl_cfg.v
../../rtl/units/ctl/kb_ctl_seq.v
../../rtl/units/ctl/kb_ctl_mon.v
../../rtl/units/ctl/kb_ctl.v
../checkers/kb_ctl_cfg_path_chk.sv
ctl_cfg.sv
