rtl/common/kb_rst_sync.v
rtl/common/kb_bit_sync.v
rtl/common/kb_bundle_cdc.v
rtl/common/kb_pulse_cdc.v
rtl/units/ctl/kb_ctl_regs.v
rtl/units/ctl/kb_ctl_scan.v
rtl/units/ctl/kb_ctl_cfg.v
rtl/units/ctl/kb_ctl_seq.v
rtl/units/ctl/kb_ctl_mon.v
rtl/units/ctl/kb_ctl.v
dv/checkers/kb_cdc_chk.sv
dv/checkers/kb_apb_chk.sv
dv/checkers/kb_ctl_cfg_chk.sv
dv/checkers/kb_ctl_seq_chk.sv
dv/checkers/kb_ctl_apb_chk.sv
dv/checkers/kb_ctl_seq_step_chk.sv
dv/checkers/kb_bundle_cdc_chk.sv
dv/checkers/kb_pulse_cdc_chk.sv
dv/checkers/kb_ctl_cfg_path_chk.sv
dv/unit/ctl/tb_ctl.sv
