rtl/units/ctl/kb_ctl_scan.v
dv/unit/ctl_scan/scan_bench.sv
dv/unit/ctl_scan/tb_ctl_scan.sv
