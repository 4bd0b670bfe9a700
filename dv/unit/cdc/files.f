rtl/common/kb_rst_sync.v
rtl/common/kb_bit_sync.v
rtl/common/kb_bundle_cdc.v
rtl/common/kb_pulse_cdc.v
dv/checkers/kb_cdc_chk.sv
dv/checkers/kb_bundle_cdc_chk.sv
dv/checkers/kb_pulse_cdc_chk.sv
dv/unit/cdc/tb_cdc.sv
