rtl/units/ctl/kb_ctl_scan.v
rtl/units/ctl/kb_ctl_seq.v
dv/checkers/kb_ctl_seq_chk.sv
dv/unit/ctl_sign/tb_ctl_sign.sv
